// Test settings

class cq_tb_config;
  string       test = "smoke";
  int unsigned rounds = 0;
  string       code_file = "";
  string       code2_file = "";
  string       stim_file = "";
  string       expect_file = "";
  int unsigned ff_stall_percent = 0;
  int unsigned jitter = 48;
  int unsigned watchdog_cycles = 40000;
  int unsigned verbose = 0;
  bit asap = 0;
  int unsigned error_percent = 0;
  int unsigned resets = 3;
  int unsigned beat_gap = 2;
  bit [31:0]   norm_override;
  bit [31:0]   strength_override;
  bit [31:0]   prior_override;
  bit          has_norm = 0;
  bit          has_strength = 0;
  bit          has_prior = 0;
  bit          short_first_layer = 0;
  bit          toggle_enable = 0;
  bit          poll_registers = 0;
  bit          ff_bursts = 0;
  int          drop_h0_block = -1;
  int unsigned event_permille = 80;

  // Soft rounds and the soft prior table
  int unsigned soft_percent = 0;
  string       bin_mode = "uniform";
  int unsigned low_bin_percent = 50;
  int unsigned readout_sigma_permille = 350;
  bit          bin_spare_bits = 0;
  string       soft_table = "";
  int          meas_shift = -1;

  // Post-processor settings of the loaded tables and the share of rounds it must act on
  bit [31:0]   post_cfg = 0;
  bit          has_post = 0;
  int unsigned post_share_percent = 0;
  bit          post_final = 0;

  // Checks at the block's ports only, set at compile time
  bit          port_level = 0;

  // Result bus and host
  bit          ring_checks = 0;
  int unsigned bus_ready_percent = 70;
  int unsigned response_delay = 24;
  int unsigned host_period = 2000;
  int unsigned bus_error_permille = 15;

  // Read plusargs
  function void parse();
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("code=%s", code_file));
    void'($value$plusargs("code2=%s", code2_file));
    void'($value$plusargs("stim=%s", stim_file));
    void'($value$plusargs("expect=%s", expect_file));
    void'($value$plusargs("ff_stall=%d", ff_stall_percent));
    void'($value$plusargs("jitter=%d", jitter));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($value$plusargs("verbose=%d", verbose));
    asap = $test$plusargs("asap");
    void'($value$plusargs("error_percent=%d", error_percent));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("beat_gap=%d", beat_gap));
    has_norm = $value$plusargs("norm=%h", norm_override);
    has_strength = $value$plusargs("strength=%h", strength_override);
    has_prior = $value$plusargs("prior=%h", prior_override);
    short_first_layer = $test$plusargs("short_first_layer");
    toggle_enable = $test$plusargs("toggle_enable");
    poll_registers = $test$plusargs("poll_registers");
    ff_bursts = $test$plusargs("ff_bursts");
    void'($value$plusargs("drop_h0_block=%d", drop_h0_block));

    // Result bus and host
    ring_checks = $test$plusargs("ring_checks");
    void'($value$plusargs("bus_ready=%d", bus_ready_percent));
    void'($value$plusargs("response_delay=%d", response_delay));
    void'($value$plusargs("host_period=%d", host_period));
    void'($value$plusargs("bus_errors=%d", bus_error_permille));
    void'($value$plusargs("event_permille=%d", event_permille));

    // Soft rounds
    void'($value$plusargs("soft_percent=%d", soft_percent));
    void'($value$plusargs("bins=%s", bin_mode));
    void'($value$plusargs("low_bins=%d", low_bin_percent));
    void'($value$plusargs("readout_sigma=%d", readout_sigma_permille));
    bin_spare_bits = $test$plusargs("bin_spare_bits");
    void'($value$plusargs("soft_table=%s", soft_table));
    void'($value$plusargs("meas_shift=%d", meas_shift));

    // Post-processor
    has_post = $value$plusargs("post_cfg=%h", post_cfg);
    void'($value$plusargs("post_share=%d", post_share_percent));
    post_final = $test$plusargs("post_final");
  endfunction

  // Apply per-test defaults where no plusarg was given
  function void defaults(string code, int unsigned round_count, int unsigned stall);
    if (code_file == "") code_file = code;
    if (rounds == 0) rounds = round_count;
    if (!$test$plusargs("ff_stall=")) ff_stall_percent = stall;
  endfunction
endclass
