// Testbench environment and scoreboard

class cq_stat;
  string name;
  longint limit;
  longint count = 0;
  longint total = 0;
  longint worst = 0;
  longint over = 0;

  function new(string name, longint limit);
    this.name = name;
    this.limit = limit;
  endfunction

  function void add(longint value);
    count++;
    total += value;
    if (value > worst) worst = value;
    if (limit > 0 && value > limit) over++;
  endfunction

  function string text();
    if (count == 0) return $sformatf("%s: no samples", name);
    return $sformatf("%s: %0d samples, mean %0d, worst %0d cycles, limit %0d, %0d over", name, count,
                     total / count, worst, limit, over);
  endfunction
endclass

// One committed round of an independent implementation
class cq_expected_round;
  bit first_round;
  bit final_round;
  bit [VARS-1:0] faults[NUM_SIDES];
  bit [CHECKS-1:0] residual[NUM_SIDES];
  bit [NUM_OBS-1:0] flips[NUM_SIDES];
  bit [NUM_OBS-1:0] frame[NUM_SIDES];
  bit seen = 0;
endclass

class cq_env;
  cq_tb_config cfg;
  cq_ref_model model;
  virtual cq_probe_if probe;
  virtual cq_axis_if axis_vif;
  virtual cq_apb_if apb_vif;
  virtual cq_ff_if ff_vif;
  virtual cq_axi_if axi_vif;
  cq_apb_driver apb;
  cq_axis_driver axis;
  cq_ff_monitor ff;
  cq_result_monitor result;
  cq_axi_memory axi;
  cq_ring_host host;
  cq_round_gen gen;

  longint cycle = 0;
  longint last_progress = 0;
  bit watchdog_on = 0;
  int unsigned errors = 0;
  int unsigned cycles_since_release = 0;

  // Tables as the block should hold them
  cq_code_table active;
  cq_code_table shadow;
  cq_code_table pending_table;
  bit enable = 0;
  bit fault_records = 0;
  bit swap_outstanding = 0;
  longint last_swap_applied = -100000;

  // Outputs seen and not yet matched
  cq_ff_payload_t rtl_ff[$];
  cq_commit_t rtl_commit[$];
  cq_record_t rtl_record[$];
  int unsigned ff_matched = 0;
  int unsigned commit_matched = 0;
  int unsigned record_matched = 0;
  int unsigned ring_matched = 0;
  int unsigned mismatches = 0;

  // Independent checks
  cq_round round_by_key[bit [31:0]];
  bit [31:0] accept_order[$];
  bit closed[int];
  int history_experiment = -1;
  bit [SEQ_W-1:0] history_seq[COUPLING];
  bit history_valid[COUPLING];
  bit [VARS-1:0] history_faults[COUPLING][NUM_SIDES];
  bit [NUM_OBS-1:0] frame_of_experiment[int][NUM_SIDES];
  cq_ff_payload_t ff_from_commit[$];
  cq_record_t records_from_commit[$];
  bit record_flags_checked[$];
  int unsigned rounds_of_experiment[int];
  int unsigned aborts_seen = 0;
  int unsigned commits_valid = 0;
  bit check_zero_faults = 0;
  cq_expected_round expected_rounds[bit [31:0]];
  bit expected_loaded = 0;

  // Last round that the model committed in each experiment
  cq_commit_t model_last_round[int];

  // Measurements
  cq_stat acceptance;
  cq_stat latency;
  cq_stat final_latency;
  bit enforce_acceptance = 1;
  bit enforce_latency = 1;
  bit enforce_slot = 1;

  // Post-processor jobs, their outcomes and the sides that the model expects it to count
  cq_stat post_added;
  cq_stat post_engine;
  cq_stat plain_delay[2];
  int unsigned post_cases[string];
  cq_post_job_t post_job_held[NUM_SIDES];
  longint post_job_cycle[NUM_SIDES];
  longint post_job_drain_z[NUM_SIDES];
  bit post_job_open[NUM_SIDES];
  cq_post_outcome_t post_outcomes[NUM_SIDES][$];
  longint post_outcome_job[NUM_SIDES][$];
  longint post_outcome_drain_z[NUM_SIDES][$];
  longint drain_z_cycles[$];
  longint drain_x_cycles[$];
  int unsigned expected_post_sides = 0;
  int unsigned expected_unsolved_sides = 0;
  int unsigned post_rounds = 0;
  int unsigned post_rounds_both = 0;
  int unsigned final_rounds = 0;
  int unsigned final_rounds_post = 0;
  int unsigned post_added_skipped = 0;

  function new(cq_tb_config cfg, virtual cq_probe_if probe, virtual cq_axis_if axis_vif,
               virtual cq_apb_if apb_vif, virtual cq_ff_if ff_vif, virtual cq_axi_if axi_vif);
    this.cfg = cfg;
    this.probe = probe;
    this.axis_vif = axis_vif;
    this.apb_vif = apb_vif;
    this.ff_vif = ff_vif;
    this.axi_vif = axi_vif;
    model = new();
    apb = new(apb_vif, this);
    axis = new(axis_vif, this);
    ff = new(ff_vif, this);
    result = new(probe, this);
    axi = new(axi_vif, this);
    host = new(this, axi);
    axi.ready_percent = cfg.bus_ready_percent;
    axi.response_delay = cfg.response_delay;
    host.period = cfg.host_period;
    gen = new();
    active = new("reset");
    shadow = new("reset");
    acceptance = new("round acceptance", 480);
    latency = new("last beat to feed-forward", 12 * 480 + 320);
    final_latency = new("final round with idle input, last beat to feed-forward", 0);
    post_added = new("post-processor, last walk of a round to its commit", POST_ADDED_LIMIT);
    post_engine = new("post-processor, job to result", POST_RESULT_LIMIT);
    plain_delay[0] = new("round without post-processing on a bank with it off, last capture to commit", 0);
    plain_delay[1] = new("round without post-processing on a bank with it on, last capture to commit", 0);
  endfunction

  // Report a failure
  function void fail(string message);
    errors++;
    if (errors <= 30) $display("[tb] ERROR %0d: %s", cycle, message);
    else if (errors == 31) $display("[tb] further errors are counted only");
  endfunction

  function void progress();
    last_progress = cycle;
  endfunction

  // Start the background processes
  task start();
    axis.idle();
    apb.idle();
    ff_vif.ready = 0;
    fork
      count_cycles();
      watchdog();
      check_reset_outputs();
      axis.run();
      ff.drive();
      ff.watch();
      axi.drive();
      axi.watch();
      host.run();
    join_none
    if (!cfg.port_level) begin
      // Start the post-processor watch from inside the shift watch's process, so that the
      // top process spawns as many processes as before and its random stream stays the same
      fork
        result.watch();
        watch_clear();
        begin
          fork
            watch_post();
          join_none
          watch_shift();
        end
      join_none
    end
  endtask

  // Stop a check that needs a net inside the block, which the port-level mode cannot see
  function void need_internal(string what);
    if (!cfg.port_level) return;
    fail($sformatf("%s reads a net inside the block, which the port-level mode does not", what));
  endfunction

  task count_cycles();
    forever begin
      @(posedge probe.clk);
      cycle++;
    end
  endtask

  task watchdog();
    forever begin
      @(posedge probe.clk);
      if (watchdog_on && cycle - last_progress > cfg.watchdog_cycles) begin
        fail($sformatf("watchdog: nothing progressed for %0d cycles", cfg.watchdog_cycles));
        report_outstanding();
        finish();
      end
    end
  endtask

  // Ports must accept nothing in reset and for two cycles after it
  task check_reset_outputs();
    forever begin
      @(posedge probe.clk);
      if (!probe.rst_n) cycles_since_release = 0;
      else if (cycles_since_release < 1000) cycles_since_release++;
      if (!probe.rst_n || cycles_since_release <= 2) begin
        if (axis_vif.tready !== 1'b0) fail("s_axis_tready is not low in reset");
        if (apb_vif.pready !== 1'b0) fail("apb_pready is not low in reset");
        if (ff_vif.valid !== 1'b0) fail("ff_valid is not low in reset");
        if (axi_vif.awvalid !== 1'b0 || axi_vif.wvalid !== 1'b0 || axi_vif.bready !== 1'b0) begin
          fail("AXI awvalid, wvalid or bready is not low in reset");
        end
      end
    end
  endtask

  // Clear every expectation, as rst_n does
  function void on_reset();
    model.reset();
    axis.flush();
    gen.reset_state();
    rtl_ff.delete();
    rtl_commit.delete();
    rtl_record.delete();
    round_by_key.delete();
    accept_order.delete();
    closed.delete();
    frame_of_experiment.delete();
    ff_from_commit.delete();
    records_from_commit.delete();
    record_flags_checked.delete();
    rounds_of_experiment.delete();
    model_last_round.delete();
    history_experiment = -1;
    aborts_seen = 0;
    rounds_accepted_sent = 0;
    rounds_dropped_sent = 0;
    active = new("reset");
    shadow = new("reset");
    pending_table = null;
    swap_outstanding = 0;
    last_swap_applied = -100000;
    enable = 0;
    fault_records = 0;
    drop_post_jobs();
    expected_post_sides = 0;
    expected_unsolved_sides = 0;
  endfunction

  // Stream callbacks
  function void on_round_start(cq_round r);
    if (cfg.verbose > 1) $display("[tb] %0d: send %s", cycle, r.describe());
  endfunction

  function void on_beat(cq_round r, int index, bit [AXIS_W-1:0] data, bit last);
    model.push_beat(data, last);
    progress();
    if (index != r.beats.size() - 1) return;
    r.accept_cycle = cycle;
    if (r.kind == ROUND_GOOD) begin
      acceptance.add(cycle - r.present_cycle);
      if (enforce_acceptance && cycle - r.present_cycle > 480) begin
        fail($sformatf("%s accepted %0d cycles after its first beat", r.describe(), cycle - r.present_cycle));
      end
    end
    if (r.accepted) rounds_accepted_sent++;
    if (r.dropped) rounds_dropped_sent++;
    if (r.soft_round) begin
      if (r.accepted) soft_accepted++;
      else soft_refused++;
    end
    if (r.accepted) begin
      if (r.first_round) begin
        if (pending_table != null) begin
          shadow = active;
          active = pending_table;
          pending_table = null;
        end
      end
      r.code = active;
      round_by_key[{16'(r.experiment), r.seq}] = r;
      accept_order.push_back({16'(r.experiment), r.seq});
    end
    compare();
  endfunction

  int unsigned soft_accepted = 0;
  int unsigned soft_refused = 0;
  int unsigned rounds_accepted_sent = 0;
  int unsigned rounds_dropped_sent = 0;

  // Register callbacks
  time last_apb_time = 0;

  function void on_apb(bit write, bit [15:0] addr, bit [31:0] wdata, bit [31:0] rdata, bit error);
    last_apb_time = $time;
    if (write) begin
      progress();
      if (is_ring_setting(addr)) check_ring_setting(addr, wdata, error);
      if (!error || !is_ring_setting(addr)) model.apb_write(addr, wdata);
      if (!error) on_ring_write(addr, wdata);
      if (!error) void'(shadow.put(addr, wdata));
      if (addr == REG_CTRL && !error) begin
        enable = wdata[0];
        fault_records = wdata[1];
      end
    end else begin
      bit known;
      bit [31:0] expected = model.apb_read_expect(addr, known);
      if (known && expected !== rdata) begin
        fail($sformatf("APB read %h = %h, model expects %h", addr, rdata, expected));
      end
    end
  endfunction

  // Ring, host and soft clear
  bit host_enabled = 1;
  int unsigned dma_errors = 0;
  bit clear_requested = 0;
  bit clear_seen_active = 0;
  time clear_request_time = 0;
  int unsigned clears = 0;
  longint clear_end_cycle = -1;
  event clear_done;
  longint shift_cycles[$];

  // The whole ring check applies in ring tests, and elsewhere once a record has reached the DMA
  function bit ring_live();
    return cfg.ring_checks || axi.bursts_ever != 0 || axi.records_ever != 0;
  endfunction

  static function bit is_ring_setting(bit [15:0] addr);
    return addr == REG_RING_BASE_LO || addr == REG_RING_BASE_HI || addr == REG_RING_SIZE;
  endfunction

  function void on_ring_write(bit [15:0] addr, bit [31:0] data);
    if (is_ring_setting(addr)) axi.on_ring_setting(addr, data);
    if (addr == REG_RING_HEAD) axi.on_head_write(data);
    if (addr == REG_ERR_STATUS && data[ERR_DMA_RESPONSE]) axi.on_error_clear();
    if (addr == REG_CTRL && data[3] && !clear_requested) begin
      need_internal("following a soft clear");
      clear_requested = 1;
      clear_request_time = $time;
      $display("[tb] %0d: soft clear requested, %0d W beats and %0d responses owed, ff_valid %b", cycle,
               axi.beats_owed(), axi.responses_owed(), ff_vif.valid);
    end
  endfunction

  // A ring settings write is taken only with the ring idle and a size from 2 to 20
  int unsigned settings_taken_with_record = 0;

  function void check_ring_setting(bit [15:0] addr, bit [31:0] data, bit error);
    int idle = axi.ring_idle_at_write();
    bit valid = addr != REG_RING_SIZE || (data[4:0] >= RING_SIZE_MIN && data[4:0] <= RING_SIZE_MAX);
    if (!valid || idle == 0) begin
      if (!error) fail($sformatf("ring settings write %h = %h taken with the ring busy or the size out of range",
                                 addr, data));
    end else if (idle == 1 && error) begin
      fail($sformatf("ring settings write %h = %h refused with the ring idle", addr, data));
    end
    if (!error && axi.last_cross_time == $time) settings_taken_with_record++;
  endfunction

  function void on_dma_error();
    dma_errors++;
  endfunction

  function bit clear_running();
    return clear_requested && $time > clear_request_time;
  endfunction

  // Follow the clear to its end, with tready low and no burst issued on the way
  task watch_clear();
    forever begin
      @(negedge probe.clk);
      if (!probe.rst_n) begin
        clear_requested = 0;
        clear_seen_active = 0;
        continue;
      end
      if (!clear_requested) continue;
      if (probe.clear_active === 1'b1) clear_seen_active = 1;
      else if (clear_seen_active) begin
        clear_requested = 0;
        clear_seen_active = 0;
        clear_end_cycle = cycle;
        on_clear_end();
        ->clear_done;
        continue;
      end
      if ($time > clear_request_time + 1 && axis_vif.tready !== 1'b0) fail("s_axis_tready is high during a soft clear");
    end
  endtask

  // Forget the cleared experiment, keeping only the transfer that ff_valid presents
  function void on_clear_end();
    int unsigned ff_kept;
    model.idle_flush();
    compare();
    if (rtl_commit.size() != 0 || rtl_ff.size() != 0 || rtl_record.size() != 0) begin
      fail("block outputs before the soft clear that the model cannot match");
      report_outstanding();
    end
    ff_kept = (ff_vif.valid === 1'b1) ? 1 : 0;
    $display("[tb] %0d: the clear drops %0d held records, and %0d records and %0d commits that the model formed ahead",
             cycle, axi.buffered.size(), model.record_expected.size(), model.commit_expected.size());
    model.soft_clear(ff_kept);
    while (ff_from_commit.size() > ff_kept) void'(ff_from_commit.pop_back());
    records_from_commit.delete();
    record_flags_checked.delete();
    accept_order.delete();
    history_experiment = -1;
    if (aborts_seen < gen.aborted.size()) aborts_seen = gen.aborted.size();
    gen.open = 0;
    axi.on_clear_end();
    clears++;
    $display("[tb] %0d: soft clear ended, %0d feed-forward transfer kept, %0d buffered records cleared so far",
             cycle, ff_kept, axi.cleared_records);
  endfunction

  longint flush_cycle = -1;
  longint last_commit_cycle = -1;

  task watch_shift();
    forever begin
      @(posedge probe.clk);
      if (probe.rst_n && probe.clear_flush === 1'b1) flush_cycle = cycle;
      if (probe.rst_n && probe.commit_valid === 1'b1 && probe.commit_ready === 1'b1) last_commit_cycle = cycle;
      if (probe.rst_n && probe.shift_valid === 1'b1) begin
        shift_cycles.push_back(cycle);
        if (shift_cycles.size() > 64) void'(shift_cycles.pop_front());
      end
    end
  endtask

  // Ring counters and the records still unread
  task check_ring();
    bit [31:0] written, dropped;
    if (!ring_live()) begin
      $display("[tb] no record reached the DMA, ring not checked");
      return;
    end
    if (!axi.settled()) begin
      host.poll();
      if (!axi.settled()) begin
        fail($sformatf("ring not settled at the end: %0d bursts in flight, %0d records buffered, %0d unread",
                       axi.flight.size(), axi.buffered.size(), axi.exposed.size()));
      end
    end
    read(16'(REG_COUNTER_BASE + 4 * 8), written);
    read(16'(REG_COUNTER_BASE + 4 * 9), dropped);
    $display("[tb] records written %0d (expected %0d), dropped %0d (expected %0d), cleared %0d, read by the host %0d",
             written, axi.expected_written, dropped, axi.expected_dropped, axi.cleared_records, host.records_read);
    if (written != axi.expected_written) fail($sformatf("records written counter %0d, expected %0d", written,
                                                        axi.expected_written));
    if (dropped != axi.expected_dropped) fail($sformatf("records dropped counter %0d, expected %0d", dropped,
                                                        axi.expected_dropped));
    $display("[tb] ring: %0d bursts, %0d split at 4 KiB, %0d at the ring end, %0d at the host's head, %0d error responses",
             axi.bursts, axi.split_bursts, axi.wraps, axi.full_ring_waits, axi.error_responses);
  endtask

  // Output callbacks
  function void on_commit(cq_commit_t c);
    progress();
    rtl_commit.push_back(c);
    check_commit(c);
    compare();
  endfunction

  function void on_ff(cq_ff_payload_t p, longint present_cycle);
    bit [31:0] key = {p.experiment, p.seq};
    progress();
    rtl_ff.push_back(p);
    if (!p.aborted && round_by_key.exists(key)) begin
      cq_round r = round_by_key[key];
      latency.add(present_cycle - r.accept_cycle);
      if (enforce_latency && present_cycle - r.accept_cycle > 12 * 480 + 320) begin
        fail($sformatf("flips of %s appeared %0d cycles after its last beat", r.describe(),
                       present_cycle - r.accept_cycle));
      end
      r.ff_cycle = present_cycle;
    end
    if (cfg.port_level) begin
      check_order_at_port(p);
    end else if (ff_from_commit.size() == 0) begin
      fail($sformatf("feed-forward transfer exp %0d seq %0d with no commit before it", p.experiment, p.seq));
    end else begin
      cq_ff_payload_t expected = ff_from_commit.pop_front();
      if (p.aborted) expected.final_round = p.final_round;
      if (p !== expected) begin
        fail($sformatf("feed-forward %s does not follow its commit, expected %s", ff_text(p), ff_text(expected)));
      end
    end
    compare();
  endfunction

  // The ring is checked against the model's record where the model has it
  function void on_record(cq_record_t record);
    cq_record_t reference = record;
    progress();
    rtl_record.push_back(record);
    if (cfg.port_level) begin
      compare();
      return;
    end
    if (model.record_expected.size() >= rtl_record.size()) reference = model.record_expected[rtl_record.size()-1];
    axi.on_record_port(reference, probe.record_last);
    check_record_from_commit(record);
    compare();
  endfunction

  // Read committed rounds expected by an independent implementation
  function bit load_expected(string path);
    int handle;
    string line;
    bit [15:0] experiment, seq;
    int count = 0;
    need_internal("comparing with independent results");
    handle = $fopen(path, "r");
    if (handle == 0) begin
      fail($sformatf("cannot open expected results %s", path));
      return 0;
    end
    while (!$feof(handle)) begin
      cq_expected_round e = new();
      line = "";
      void'($fgets(line, handle));
      if (line.len() < 4 || line.substr(0, 0) == "#") continue;
      if ($sscanf(line, "%h %h %h %h %h %h %h %h %h %h %h %h", experiment, seq, e.first_round, e.final_round,
                  e.faults[SIDE_X], e.faults[SIDE_Z], e.residual[SIDE_X], e.residual[SIDE_Z], e.flips[SIDE_X],
                  e.flips[SIDE_Z], e.frame[SIDE_X], e.frame[SIDE_Z]) != 12) begin
        continue;
      end
      expected_rounds[{experiment, seq}] = e;
      count++;
    end
    $fclose(handle);
    expected_loaded = 1;
    $display("[tb] loaded %0d expected rounds from %s", count, path);
    return count > 0;
  endfunction

  // Compare a commit and its transfer with the independent results
  function void check_expected(cq_commit_t c, cq_ff_payload_t flips_and_frame);
    bit [31:0] key = {c.experiment, c.seq};
    cq_expected_round e;
    if (!expected_loaded) return;
    if (!expected_rounds.exists(key)) begin
      fail($sformatf("exp %0d seq %0d committed, not in the expected results", c.experiment, c.seq));
      return;
    end
    e = expected_rounds[key];
    e.seen = 1;
    for (int s = 0; s < NUM_SIDES; s++) begin
      if (c.faults[s] !== e.faults[s] || c.residual[s] !== e.residual[s] ||
          flips_and_frame.flips[s] !== e.flips[s] || flips_and_frame.frame[s] !== e.frame[s]) begin
        fail($sformatf("exp %0d seq %0d side %0d differs from the independent results:\n  faults %h residual %h flips %h frame %h\n  expected %h residual %h flips %h frame %h",
                       c.experiment, c.seq, s, c.faults[s], c.residual[s], flips_and_frame.flips[s],
                       flips_and_frame.frame[s], e.faults[s], e.residual[s], e.flips[s], e.frame[s]));
      end
    end
    if (c.first_round != e.first_round || c.final_round != e.final_round) begin
      fail($sformatf("exp %0d seq %0d flags differ from the independent results", c.experiment, c.seq));
    end
  endfunction

  // Take a committed round off the accepted order, with the rounds of aborted experiments before it
  function bit take_in_order(bit [31:0] key, output cq_round r);
    int experiment = key[31:16];
    r = null;
    if (!round_by_key.exists(key)) begin
      fail($sformatf("commit of exp %0d seq %0d, which was never accepted", key[31:16], key[15:0]));
      return 0;
    end
    r = round_by_key[key];
    while (accept_order.size() != 0 && accept_order[0] != key) begin
      bit [31:0] skipped = accept_order.pop_front();
      int skipped_experiment = skipped[31:16];
      if (!gen.aborted.exists(skipped_experiment)) begin
        fail($sformatf("exp %0d seq %0d was skipped by the commits", skipped[31:16], skipped[15:0]));
      end
      closed[skipped_experiment] = 1;
    end
    if (accept_order.size() == 0) begin
      fail($sformatf("exp %0d seq %0d committed twice", key[31:16], key[15:0]));
      return 0;
    end
    void'(accept_order.pop_front());
    if (closed.exists(experiment)) begin
      fail($sformatf("exp %0d seq %0d committed after a round of its aborted experiment was dropped", key[31:16],
                     key[15:0]));
    end
    return 1;
  endfunction

  // Commit order from the feed-forward transfers, one for each commit, in the port-level mode
  function void check_order_at_port(cq_ff_payload_t p);
    cq_round r;
    if (p.aborted) begin
      aborts_seen++;
      return;
    end
    commits_valid++;
    if (!take_in_order({p.experiment, p.seq}, r)) return;
    if (p.final_round != r.final_round) begin
      fail($sformatf("feed-forward final flag of %s is %0d", r.describe(), p.final_round));
    end
  endfunction

  // Residual invariant, commit order and flips, from the block's own commits
  function void check_commit(cq_commit_t c);
    cq_ff_payload_t expected_ff = '0;
    expected_ff.experiment = c.experiment;
    expected_ff.seq = c.seq;
    if (c.abort_marker) begin
      aborts_seen++;
      expected_ff.aborted = 1;
      if (frame_of_experiment.exists(c.experiment)) begin
        expected_ff.frame[SIDE_X] = frame_of_experiment[c.experiment][SIDE_X];
        expected_ff.frame[SIDE_Z] = frame_of_experiment[c.experiment][SIDE_Z];
      end
      ff_from_commit.push_back(expected_ff);
      expect_closing_record(RECORD_ERROR, c, expected_ff);
      return;
    end
    if (!c.round_valid) begin
      fail($sformatf("commit of exp %0d seq %0d that is neither a round nor a marker", c.experiment, c.seq));
      return;
    end
    commits_valid++;
    begin
      bit [31:0] key = {c.experiment, c.seq};
      cq_round r;
      cq_code_table code;

      // Check commit order
      if (!take_in_order(key, r)) return;
      if (c.first_round != r.first_round || c.final_round != r.final_round) begin
        fail($sformatf("commit flags of %s are first %0d final %0d", r.describe(), c.first_round, c.final_round));
      end

      // Check the residual invariant
      code = r.code;
      if (c.first_round || history_experiment != c.experiment) begin
        foreach (history_valid[k]) history_valid[k] = 0;
        history_experiment = c.experiment;
      end
      for (int s = 0; s < NUM_SIDES; s++) begin
        bit [CHECKS-1:0] rebuilt = c.residual[s] ^ code.apply(s, 0, c.faults[s]);
        for (int k = 1; k <= COUPLING; k++) begin
          if (history_valid[k-1] && history_seq[k-1] == c.seq - SEQ_W'(k)) begin
            rebuilt ^= code.apply(s, k, history_faults[k-1][s]);
          end
        end
        if (rebuilt !== r.events[s]) begin
          fail($sformatf("residual invariant fails for %s side %0d: events %h, rebuilt %h", r.describe(), s,
                         r.events[s], rebuilt));
        end
        if (c.final_round && c.faults[s][VARS-1:DATA_VARS] != 0) begin
          fail($sformatf("measurement faults committed in final %s side %0d", r.describe(), s));
        end
        if (check_zero_faults && (c.faults[s] != 0 || c.residual[s] != 0)) begin
          fail($sformatf("zero syndrome stream: %s side %0d commits faults or residual", r.describe(), s));
        end
      end
      for (int k = COUPLING - 1; k > 0; k--) begin
        history_seq[k] = history_seq[k-1];
        history_valid[k] = history_valid[k-1];
        history_faults[k] = history_faults[k-1];
      end
      history_seq[0] = c.seq;
      history_valid[0] = 1;
      history_faults[0][SIDE_X] = c.faults[SIDE_X];
      history_faults[0][SIDE_Z] = c.faults[SIDE_Z];

      // Expect the flips and frame
      if (c.first_round || !frame_of_experiment.exists(c.experiment)) begin
        frame_of_experiment[c.experiment][SIDE_X] = '0;
        frame_of_experiment[c.experiment][SIDE_Z] = '0;
      end
      for (int s = 0; s < NUM_SIDES; s++) begin
        expected_ff.flips[s] = code.observe(s, c.faults[s]);
        frame_of_experiment[c.experiment][s] ^= expected_ff.flips[s];
        expected_ff.frame[s] = frame_of_experiment[c.experiment][s];
      end
      expected_ff.final_round = c.final_round;
      ff_from_commit.push_back(expected_ff);
      check_expected(c, expected_ff);
      expect_round_records(c, expected_ff);
    end
  endfunction

  // Records that the commits call for, formed here from the commit port
  function void expect_round_records(cq_commit_t c, cq_ff_payload_t flips_and_frame);
    cq_record_t record = '0;
    if (c.first_round || !rounds_of_experiment.exists(c.experiment)) rounds_of_experiment[c.experiment] = 0;
    rounds_of_experiment[c.experiment]++;
    record.header.record_type = RECORD_ROUND;
    record.header.first_round = c.first_round;
    record.header.final_round = c.final_round;
    record.header.experiment = c.experiment;
    record.header.seq = c.seq;
    record.header.post_processed = c.post_processed;
    record.header.unsolved = c.unsolved;
    record.body[79:0] = c.residual[SIDE_X];
    record.body[159:80] = c.residual[SIDE_Z];
    record.body[175:160] = flips_and_frame.flips[SIDE_X];
    record.body[191:176] = flips_and_frame.flips[SIDE_Z];
    push_record(record, 1);
    if (fault_records) begin
      for (int part = 0; part < 3; part++) begin
        record.header.record_type = RECORD_FAULT;
        record.header.part = 4'(part);
        record.body = '0;
        if (part < 2) record.body[DATA_VARS-1:0] = c.faults[part][DATA_VARS-1:0];
        else begin
          record.body[79:0] = c.faults[SIDE_X][VARS-1:DATA_VARS];
          record.body[159:80] = c.faults[SIDE_Z][VARS-1:DATA_VARS];
        end
        push_record(record, 1);
      end
    end
    if (c.final_round) expect_closing_record(RECORD_END, c, flips_and_frame);
  endfunction

  // End and error records; their header flags are left to the model
  function void expect_closing_record(cq_record_type_e kind, cq_commit_t c, cq_ff_payload_t flips_and_frame);
    cq_record_t record = '0;
    record.header.record_type = kind;
    record.header.experiment = c.experiment;
    record.header.seq = c.seq;
    record.header.cause = (kind == RECORD_ERROR) ? c.cause : CAUSE_NONE;
    record.body[15:0] = flips_and_frame.frame[SIDE_X];
    record.body[31:16] = flips_and_frame.frame[SIDE_Z];
    record.body[47:32] = rounds_of_experiment.exists(c.experiment) ? 16'(rounds_of_experiment[c.experiment]) : 16'd0;
    push_record(record, 0);
  endfunction

  function void push_record(cq_record_t record, bit flags_checked);
    records_from_commit.push_back(record);
    record_flags_checked.push_back(flags_checked);
  endfunction

  function void check_record_from_commit(cq_record_t record);
    cq_record_t expected;
    bit flags_checked;
    if (records_from_commit.size() == 0) begin
      fail($sformatf("record %s with no commit before it", record_text(record)));
      return;
    end
    expected = records_from_commit.pop_front();
    flags_checked = record_flags_checked.pop_front();
    if (!flags_checked) begin
      expected.header.first_round = record.header.first_round;
      expected.header.final_round = record.header.final_round;
      expected.header.aborted = record.header.aborted;
    end
    if (record !== expected) begin
      fail($sformatf("record %s does not follow its commit, expected %s", record_text(record), record_text(expected)));
    end
  endfunction

  // Bit-exact comparison with the model queues
  function void compare();
    // Drop the model's commits in the port-level mode, which sees their transfers and records only
    if (cfg.port_level) model.commit_expected.delete();
    while (rtl_commit.size() != 0 && model.commit_expected.size() != 0) begin
      cq_commit_t seen = rtl_commit.pop_front();
      cq_commit_t expected = model.commit_expected.pop_front();
      expected_post_sides += $countones(expected.post_processed);
      expected_unsolved_sides += $countones(expected.unsolved);
      if (expected.round_valid) model_last_round[int'(expected.experiment)] = expected;
      if (seen !== expected) begin
        mismatches++;
        fail($sformatf("commit %0d differs from the model:\n%s", commit_matched, commit_diff(seen, expected)));
      end else if (cfg.verbose > 2) begin
        $display("[tb] commit %0d exp %0d seq %0d faults %h %h residual %h %h", commit_matched, seen.experiment,
                 seen.seq, seen.faults[SIDE_X], seen.faults[SIDE_Z], seen.residual[SIDE_X], seen.residual[SIDE_Z]);
      end
      commit_matched++;
    end
    while (rtl_ff.size() != 0 && model.ff_expected.size() != 0) begin
      cq_ff_payload_t seen = rtl_ff.pop_front();
      cq_ff_payload_t expected = model.ff_expected.pop_front();
      if (seen !== expected) begin
        mismatches++;
        fail($sformatf("feed-forward %0d differs from the model: seen %s, expected %s", ff_matched, ff_text(seen),
                       ff_text(expected)));
      end
      ff_matched++;
    end
    while (rtl_record.size() != 0 && model.record_expected.size() != 0) begin
      cq_record_t seen = rtl_record.pop_front();
      cq_record_t expected = model.record_expected.pop_front();
      if (seen !== expected) begin
        mismatches++;
        fail($sformatf("record %0d differs from the model: seen %s, expected %s", record_matched,
                       record_text(seen), record_text(expected)));
      end
      record_matched++;
    end
  endfunction

  function bit all_matched();
    return rtl_commit.size() == 0 && model.commit_expected.size() == 0 && rtl_ff.size() == 0 &&
        model.ff_expected.size() == 0 && rtl_record.size() == 0 && model.record_expected.size() == 0;
  endfunction

  // Every accepted round committed or aborted, and every abort seen
  function bit all_committed();
    foreach (accept_order[i]) if (!gen.aborted.exists(int'(accept_order[i][31:16]))) return 0;
    return ff_from_commit.size() == 0 && records_from_commit.size() == 0 && aborts_seen >= gen.aborted.size();
  endfunction

  static function string ff_text(cq_ff_payload_t p);
    return $sformatf("{exp %0d seq %0d flips %h/%h frame %h/%h final %0d abort %0d}", p.experiment, p.seq,
                     p.flips[SIDE_X], p.flips[SIDE_Z], p.frame[SIDE_X], p.frame[SIDE_Z], p.final_round, p.aborted);
  endfunction

  static function string record_text(cq_record_t r);
    return $sformatf("{type %0d part %0d exp %0d seq %0d cause %0d flags %b post %b unsolved %b body %h}",
                     r.header.record_type, r.header.part, r.header.experiment, r.header.seq, r.header.cause,
                     {r.header.first_round, r.header.final_round, r.header.aborted}, r.header.post_processed,
                     r.header.unsolved, r.body);
  endfunction

  static function string commit_diff(cq_commit_t seen, cq_commit_t expected);
    string text;
    text = $sformatf("  seen     exp %0d seq %0d valid %0d marker %0d cause %0d first %0d final %0d post %b unsolved %b\n",
                     seen.experiment, seen.seq, seen.round_valid, seen.abort_marker, seen.cause, seen.first_round,
                     seen.final_round, seen.post_processed, seen.unsolved);
    text = {text, $sformatf("  expected exp %0d seq %0d valid %0d marker %0d cause %0d first %0d final %0d post %b unsolved %b",
                            expected.experiment, expected.seq, expected.round_valid, expected.abort_marker,
                            expected.cause, expected.first_round, expected.final_round, expected.post_processed,
                            expected.unsolved)};
    for (int s = 0; s < NUM_SIDES; s++) begin
      if (seen.faults[s] !== expected.faults[s]) begin
        text = {text, $sformatf("\n  side %0d faults seen %h\n  side %0d faults exp  %h", s, seen.faults[s], s,
                                expected.faults[s])};
      end
      if (seen.residual[s] !== expected.residual[s]) begin
        text = {text, $sformatf("\n  side %0d residual seen %h\n  side %0d residual exp  %h", s,
                                seen.residual[s], s, expected.residual[s])};
      end
    end
    return text;
  endfunction

  function void report_outstanding();
    $display("[tb] outstanding: block commits %0d, ff %0d, records %0d; model commits %0d, ff %0d, records %0d",
             rtl_commit.size(), rtl_ff.size(), rtl_record.size(), model.commit_expected.size(),
             model.ff_expected.size(), model.record_expected.size());
    $display("[tb] driver queue %0d busy %0d, tready %b, ff_valid %b, commit_valid %b", axis.pending.size(),
             axis.busy, axis_vif.tready, ff_vif.valid, probe.commit_valid);
    $display("[tb] rounds accepted %0d and dropped %0d by the stream's rules, %0d and %0d by the model",
             rounds_accepted_sent, rounds_dropped_sent, model.rounds_accepted, model.rounds_dropped);
  endfunction

  // Post-processor

  function void drop_post_jobs();
    for (int s = 0; s < NUM_SIDES; s++) begin
      post_job_open[s] = 0;
      post_outcomes[s].delete();
      post_outcome_job[s].delete();
      post_outcome_drain_z[s].delete();
    end
    drain_z_cycles.delete();
    drain_x_cycles.delete();
  endfunction

  // Keep the recent drain pulses, which the walk ends are bounded from
  function void note_drains();
    if (probe.drain_z === 1'b1) drain_z_cycles.push_back(cycle);
    if (probe.drain_x === 1'b1) drain_x_cycles.push_back(cycle);
    while (drain_z_cycles.size() > 16) void'(drain_z_cycles.pop_front());
    while (drain_x_cycles.size() > 16) void'(drain_x_cycles.pop_front());
  endfunction

  function longint last_drain_z();
    return (drain_z_cycles.size() == 0) ? -1 : drain_z_cycles[$];
  endfunction

  // First X drain pulse at or after a cycle, or -1
  function longint drain_x_from(longint start);
    foreach (drain_x_cycles[i]) if (drain_x_cycles[i] >= start) return drain_x_cycles[i];
    return -1;
  endfunction

  // Earliest cycle in which the last fault walk of a round can have ended. A side's job starts
  // in the cycle after its walk, and the X walk is the later one: its rows follow those of the
  // Z walk, and its capture follows its drain pulse. Every term is a lower bound, so the added
  // latency taken from it is never under the real one.
  function longint last_walk_bound(longint job_cycle[NUM_SIDES], longint drain_z[NUM_SIDES]);
    longint bound = -1;
    longint drain_x;
    if (job_cycle[SIDE_X] >= 0) return job_cycle[SIDE_X] - 1;
    if (job_cycle[SIDE_Z] < 0) return -1;
    bound = job_cycle[SIDE_Z] - 1 + BLOCK_ROWS;
    drain_x = (drain_z[SIDE_Z] >= 0) ? drain_x_from(drain_z[SIDE_Z]) : -1;
    if (drain_x >= 0 && drain_x + BLOCK_ROWS + 4 > bound) bound = drain_x + BLOCK_ROWS + 4;
    return bound;
  endfunction

  function void count_case(string name);
    if (!post_cases.exists(name)) post_cases[name] = 0;
    post_cases[name]++;
  endfunction

  function int unsigned case_count(string name);
    return post_cases.exists(name) ? post_cases[name] : 0;
  endfunction

  // Follow the engine's jobs and results, and the commits that carry them
  task watch_post();
    longint last_drain = -1;
    longint offer_cycle = -1;
    longint last_handshake = -1;
    bit offered = 0;
    forever begin
      @(posedge probe.clk);
      if (probe.rst_n !== 1'b1 || probe.clear_flush === 1'b1) begin
        drop_post_jobs();
        offered = 0;
        continue;
      end
      if (probe.drain_z === 1'b1 || probe.drain_x === 1'b1) last_drain = cycle;
      note_drains();
      if (probe.commit_valid === 1'b1 && !offered) begin
        offered = 1;
        offer_cycle = cycle;
      end

      // Check each result against the elimination of its job
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (probe.post_result[s].valid === 1'b1) on_post_result(s);
        if (probe.post_job[s].valid === 1'b1) begin
          if (post_job_open[s]) fail($sformatf("post-processor job on side %0d while its last one runs", s));
          post_job_held[s] = probe.post_job[s];
          post_job_cycle[s] = cycle;
          post_job_drain_z[s] = last_drain_z();
          post_job_open[s] = 1;
        end
      end

      // Count the correction hold, and a memory-2 Z drain behind a Z correction still owed
      if (probe.post_hold !== '0 && probe.post_hold !== 'x) count_case("owed_hold");
      if (MEM2_Z_AFTER_A && probe.memory3 === 1'b0 && probe.drain_z === 1'b1 &&
          probe.correction_owed[SIDE_Z] === 1'b1) begin
        count_case("z_capture_behind_correction");
      end

      // Count a job that starts while the other side's job runs
      if ((probe.post_job[SIDE_X].valid === 1'b1 || probe.post_job[SIDE_Z].valid === 1'b1) &&
          post_job_open[SIDE_X] && post_job_open[SIDE_Z]) begin
        count_case("both_sides");
      end

      if (probe.commit_valid === 1'b1 && probe.commit_ready === 1'b1) begin
        on_post_commit(probe.commit_data, offer_cycle, last_drain, last_handshake);
        offered = 0;
        last_handshake = cycle;
      end
    end
  endtask

  function void on_post_result(int side);
    cq_post_result_t seen = probe.post_result[side];
    cq_post_job_t job = post_job_held[side];
    cq_post_outcome_t outcome;
    if (!post_job_open[side]) begin
      fail($sformatf("post-processor result on side %0d with no job", side));
      return;
    end
    post_job_open[side] = 0;
    post_engine.add(cycle - post_job_cycle[side]);
    if (cycle - post_job_cycle[side] > POST_RESULT_LIMIT) begin
      fail($sformatf("post-processor result on side %0d came %0d cycles after its job", side,
                     cycle - post_job_cycle[side]));
    end
    outcome = eliminate(columns_of_rows(probe.active_row[side]), job.residual, job.level, job.final_round);
    if (seen.solved !== outcome.solved || seen.correction !== outcome.correction) begin
      mismatches++;
      fail($sformatf("post-processor side %0d: residual %h final %0d gives %s, the engine %s correction %h", side,
                     job.residual, job.final_round, outcome_text(outcome), seen.solved ? "solved" : "unsolved",
                     seen.correction));
    end
    if (cfg.verbose > 1) $display("[tb] %0d: post-processor side %0d %s", cycle, side, outcome_text(outcome));

    // Count the cases that the test plan names
    count_case(outcome.solved ? "solved" : "unsolved");
    if (outcome.solved && outcome.correction[VARS-1:DATA_VARS] != '0) count_case("solved_measurement");
    if (outcome.solved && outcome.correction[VARS-1:DATA_VARS] == '0) count_case("solved_data");
    if (outcome.skipped != 0) count_case("dependent");
    if (outcome.tie) count_case("tie");
    if (outcome.mixed_levels) count_case("mixed_levels");
    if (outcome.limit_reached) count_case("limit");
    if (outcome.limit_changes) count_case("limit_changes");
    if (!outcome.solved && job.final_round) count_case("unsolved_final");
    if (outcome.candidates == 0) count_case("no_candidate");
    post_outcomes[side].push_back(outcome);
    post_outcome_job[side].push_back(post_job_cycle[side]);
    post_outcome_drain_z[side].push_back(post_job_drain_z[side]);
  endfunction

  // Flags, residual and added latency of a commit against the outcomes of its jobs
  function void on_post_commit(cq_commit_t c, longint offer_cycle, longint last_drain, longint last_handshake);
    longint latest_job = -1;
    longint job_cycle[NUM_SIDES] = '{-1, -1};
    longint job_drain_z[NUM_SIDES] = '{-1, -1};
    longint walk_end;
    if (!c.round_valid) begin
      if (c.post_processed != '0 || c.unsolved != '0) fail("post-processor flags on an abort marker");
      return;
    end
    for (int s = 0; s < NUM_SIDES; s++) begin
      cq_post_outcome_t outcome;
      if (c.unsolved[s] && !c.post_processed[s]) fail($sformatf("exp %0d seq %0d side %0d unsolved but not post-processed",
                                                                 c.experiment, c.seq, s));
      if (!c.post_processed[s]) continue;
      if (post_outcomes[s].size() == 0) begin
        fail($sformatf("exp %0d seq %0d side %0d post-processed with no job result", c.experiment, c.seq, s));
        continue;
      end
      outcome = post_outcomes[s].pop_front();
      job_cycle[s] = post_outcome_job[s].pop_front();
      job_drain_z[s] = post_outcome_drain_z[s].pop_front();
      if (job_cycle[s] > latest_job) latest_job = job_cycle[s];
      if (c.unsolved[s] !== !outcome.solved) begin
        fail($sformatf("exp %0d seq %0d side %0d unsolved flag %0d, its job %s", c.experiment, c.seq, s, c.unsolved[s],
                       outcome.solved ? "solved" : "unsolved"));
      end
      if (outcome.solved && c.residual[s] != '0) begin
        fail($sformatf("exp %0d seq %0d side %0d solved with residual %h", c.experiment, c.seq, s, c.residual[s]));
      end
    end
    if (c.post_processed != '0) begin
      post_rounds++;
      if (c.post_processed == '1) post_rounds_both++;
    end
    if (c.final_round) begin
      final_rounds++;
      if (c.post_processed != '0) final_rounds_post++;
    end

    // Measure the added latency from the end of the last walk, and the delay of a round without
    // a job. A commit offered only once the one before it was taken does not show its own latency.
    walk_end = last_walk_bound(job_cycle, job_drain_z);
    if (latest_job >= 0 && last_handshake >= latest_job) begin
      post_added_skipped++;
    end else if (latest_job >= 0 && offer_cycle >= walk_end) begin
      post_added.add(offer_cycle - walk_end);
      if (offer_cycle - walk_end > POST_ADDED_LIMIT) begin
        fail($sformatf("exp %0d seq %0d offered %0d cycles after its last walk ended, by cycle %0d (jobs X %0d Z %0d)",
                       c.experiment, c.seq, offer_cycle - walk_end, walk_end, job_cycle[SIDE_X],
                       job_cycle[SIDE_Z]));
      end
    end else if (latest_job >= 0) begin
      fail($sformatf("exp %0d seq %0d offered in cycle %0d, before its last walk can have ended in cycle %0d",
                     c.experiment, c.seq, offer_cycle, walk_end));
    end else if (c.post_processed == '0 && last_drain >= 0 && offer_cycle >= last_drain && last_handshake < last_drain) begin
      plain_delay[probe.post_enable === 1'b1].add(offer_cycle - last_drain);
    end
  endfunction

  task check_post_counters();
    bit [31:0] value;
    read(16'(REG_COUNTER_BASE + 4 * 11), value);
    $display("[tb] counter post-processed sides = %0d (model %0d)", value, expected_post_sides);
    if (value != expected_post_sides) fail($sformatf("counter post-processed sides = %0d, model %0d", value,
                                                     expected_post_sides));
    read(16'(REG_COUNTER_BASE + 4 * 12), value);
    $display("[tb] counter unsolved sides = %0d (model %0d)", value, expected_unsolved_sides);
    if (value != expected_unsolved_sides) fail($sformatf("counter unsolved sides = %0d, model %0d", value,
                                                         expected_unsolved_sides));
  endtask

  // Post-processor figures, and the share of rounds that the test asked it to act on
  function void report_post();
    string text = "";
    if (post_engine.count != 0 || post_rounds != 0) begin
      foreach (post_cases[name]) text = {text, $sformatf(" %s %0d", name, post_cases[name])};
      $display("[tb] post-processor cases:%s", text);
      $display("[tb] post-processor: %0d of %0d rounds post-processed, %0d on both sides, %0d of %0d final rounds",
               post_rounds, commits_valid, post_rounds_both, final_rounds_post, final_rounds);
      $display("[tb] %s", post_engine.text());
      $display("[tb] %s, %0d rounds offered behind an earlier commit not counted", post_added.text(),
               post_added_skipped);
    end
    for (int n = 0; n < 2; n++) if (plain_delay[n].count != 0) $display("[tb] %s", plain_delay[n].text());
    if (cfg.post_share_percent != 0 && post_rounds_both * 100 < cfg.post_share_percent * commits_valid) begin
      fail($sformatf("%0d of %0d rounds post-processed on both sides, under the %0d %% that the test needs",
                     post_rounds_both, commits_valid, cfg.post_share_percent));
    end
    if (cfg.post_final && final_rounds_post != final_rounds) begin
      fail($sformatf("%0d of %0d final rounds post-processed, the test needs every one", final_rounds_post,
                     final_rounds));
    end
  endfunction

  // Register sequences
  task write(bit [15:0] addr, bit [31:0] data, bit expect_error = 0, bit at_once = 0);
    apb.write(addr, data, expect_error, at_once);
  endtask

  task read(bit [15:0] addr, output bit [31:0] data);
    apb.read(addr, data);
  endtask

  // Form a CTRL word from its fields
  static function bit [31:0] ctrl_word(bit enable_bit, bit fault_bit, bit swap_bit = 0, bit clear_bit = 0);
    return {28'd0, clear_bit, swap_bit, fault_bit, enable_bit};
  endfunction

  task set_ctrl(bit enable_bit, bit fault_bit, bit at_once = 0);
    write(REG_CTRL, ctrl_word(enable_bit, fault_bit), 0, at_once);
  endtask

  // Start a soft clear, keeping the enable and fault record bits
  task request_clear(bit at_once = 0);
    write(REG_CTRL, ctrl_word(enable, fault_records, 0, 1), 0, at_once);
  endtask

  // Write a swap request, keeping the enable and fault record bits
  task write_swap_request();
    write(REG_CTRL, ctrl_word(enable, fault_records, 1));
  endtask

  // Keep the model from letting queued rounds in, for a round that the block holds at the head
  // for a reason the model does not follow (backpressure or a running slot). The model sees
  // the hold as CTRL.enable cleared, so the release must come before the next CTRL write.
  function void hold_model_entries(bit hold);
    model.ctrl_enable = hold ? 1'b0 : enable;
  endfunction

  // Wait until no swap is pending, because the shadow bank refuses writes until then
  task wait_swap_applied();
    bit [31:0] status;
    longint start = cycle;
    if (!swap_outstanding) return;
    forever begin
      read(REG_STATUS, status);
      if (!status[0] && !status[3]) break;
      if (cycle - start > 200000) begin
        fail("a pending swap is never applied");
        break;
      end
      repeat (50) @(posedge probe.clk);
    end
    swap_outstanding = 0;
    last_swap_applied = cycle;
    $display("[tb] %0d: pending swap applied, waited %0d cycles", cycle, cycle - start);
  endtask

  task load_table(cq_code_table code);
    bit [15:0] addrs[$];
    bit [31:0] datas[$];
    wait_swap_applied();
    code.writes(addrs, datas);
    $display("[tb] %0d: load table %s into the shadow bank (%0d writes)", cycle, code.name, addrs.size());
    foreach (addrs[i]) write(addrs[i], datas[i]);
  endtask

  // Unmapped addresses, read-only registers and the ID
  localparam bit [15:0] UnmappedAddresses[4] = '{16'h002C, 16'h0058, 16'h00FC, 16'h0300};

  task check_register_map();
    bit [31:0] value;
    bit [31:0] ctrl_before;
    bit [31:0] rdata;
    bit error;
    read(REG_ID, value);
    if (value !== CQ_ID_VALUE) fail($sformatf("ID reads %h", value));
    foreach (UnmappedAddresses[i]) begin
      apb.access(0, UnmappedAddresses[i], 0, rdata, error);
      if (!error || rdata !== 0) begin
        fail($sformatf("read of unmapped %h gives pslverr %0d data %h", UnmappedAddresses[i], error, rdata));
      end
      apb.access(1, UnmappedAddresses[i], 32'hFFFF_FFFF, rdata, error);
      if (!error) fail($sformatf("write of unmapped %h gives no pslverr", UnmappedAddresses[i]));
    end
    read(REG_CTRL, ctrl_before);

    // The error response of a write to a read-only register is left open, only its effect is checked
    apb.access(1, REG_ID, 32'h1234_5678, rdata, error);
    read(REG_ID, value);
    if (value !== CQ_ID_VALUE) fail($sformatf("ID reads %h after a write", value));
    read(REG_CTRL, value);
    if (value !== ctrl_before) fail("CTRL changed by a write elsewhere");
    $display("[tb] %0d: register map checked", cycle);
  endtask

  // Read the shadow bank back and compare it with the image
  task verify_table(cq_code_table code);
    bit [15:0] addrs[$];
    bit [31:0] datas[$];
    bit [31:0] value;
    int unsigned wrong = 0;
    code.writes(addrs, datas);
    foreach (addrs[i]) begin
      read(addrs[i], value);
      if (value !== datas[i]) begin
        wrong++;
        if (wrong <= 5) fail($sformatf("shadow bank %h reads %h, written %h", addrs[i], value, datas[i]));
      end
    end
    $display("[tb] %0d: shadow bank read back, %0d of %0d words differ", cycle, wrong, addrs.size());
  endtask

  // Request a swap and wait for the check; returns 1 when the bank was accepted
  // A request binds to the first round that reaches the head of the round queue, which the
  // model cannot see. Wait until rounds queued behind an earlier swap have entered, so that
  // no first round is queued at the request and the binding follows the stream order.
  task request_swap(bit expect_ok, output bit accepted);
    bit [31:0] status, err;
    int unsigned polls = 0;
    wait_swap_applied();
    while (cycle < last_swap_applied + longint'(ROUND_FIFO_DEPTH * FLUSH_INTERVAL + 200)) @(posedge probe.clk);
    write_swap_request();
    accepted = 0;
    forever begin
      read(REG_STATUS, status);
      polls++;
      if (cfg.verbose > 0) $display("[tb] %0d: STATUS %h", cycle, status);

      // The check walks the whole bank, so the first read after the request must see it busy
      if (polls == 1 && !status[3]) fail("STATUS.table check busy is 0 right after the swap request");
      if (!status[3]) begin
        if (status[0]) begin
          accepted = 1;
          break;
        end
        read(REG_ERR_STATUS, err);
        if (err[ERR_TABLE_REFUSED]) break;
        if (polls > 20) begin
          accepted = 1;
          break;
        end
      end
      if (polls > 2000) begin
        fail("table check never finishes");
        break;
      end
    end
    if (accepted) begin
      pending_table = shadow.copy(shadow.name);
      swap_outstanding = 1;
    end
    $display("[tb] %0d: swap request %s after %0d polls", cycle, accepted ? "accepted" : "refused", polls);
    if (accepted != expect_ok) begin
      fail($sformatf("swap request %s, expected %s", accepted ? "accepted" : "refused",
                     expect_ok ? "accepted" : "refused"));
    end
  endtask

  task setup_ring();
    write(REG_RING_BASE_LO, axi.setup_base[31:0]);
    write(REG_RING_BASE_HI, {24'd0, axi.setup_base[39:32]});
    write(REG_RING_SIZE, axi.setup_log2);
    write(REG_RING_HEAD, 0);
  endtask

  // Reset, load a code, swap it in and enable the chain
  task bring_up(cq_code_table code, bit fault_bit);
    bit accepted;
    bit [31:0] id;
    read(REG_ID, id);
    if (id !== CQ_ID_VALUE) fail($sformatf("ID reads %h", id));
    setup_ring();
    gen.code = code;
    load_table(code);
    verify_table(code);
    request_swap(1, accepted);
    set_ctrl(1, fault_bit);
  endtask

  // Queue rounds for the driver
  function void send_all();
    while (gen.out.size() != 0) axis.pending.push_back(gen.out.pop_front());
  endfunction

  task send_and_wait();
    send_all();
    watchdog_on = 1;
    axis.wait_done();
  endtask

  // Wait until the window is empty and every output has been matched
  task drain();
    longint quiet_start;
    send_and_wait();
    model.idle_flush();
    compare();
    watchdog_on = 1;
    progress();
    while (!all_matched() || !all_committed() || (ring_live() && !axi.settled())) begin
      @(posedge probe.clk);
      compare();
      if (ring_live() && cycle % 500 == 0 && axi.exposed.size() != 0) host.poll();
      if (cfg.verbose > 1 && cycle % 2000 == 0) show_registers();
    end
    quiet_start = cycle;
    while (cycle - quiet_start < 600) begin
      @(posedge probe.clk);
      if (!all_matched()) begin
        fail("output seen after the model had none left");
        report_outstanding();
        break;
      end
    end
    watchdog_on = 0;
    $display("[tb] %0d: drained, %0d commits, %0d feed-forward transfers, %0d records matched", cycle,
             commit_matched, ff_matched, record_matched);
  endtask

  // Counters against the model
  task check_counters();
    bit [31:0] value;
    int unsigned expected[4];
    string names[4] = '{"rounds accepted", "rounds committed", "experiments ended", "experiments aborted"};
    expected[0] = model.rounds_accepted;
    expected[1] = model.rounds_committed;
    expected[2] = model.experiments_ended;
    expected[3] = model.experiments_aborted;
    for (int n = 0; n < 4; n++) begin
      read(16'(REG_COUNTER_BASE + 4 * n), value);
      $display("[tb] counter %s = %0d (model %0d)", names[n], value, expected[n]);
      if (value != expected[n]) fail($sformatf("counter %s = %0d, model %0d", names[n], value, expected[n]));
    end
    for (int n = 4; n < 10; n++) read(16'(REG_COUNTER_BASE + 4 * n), value);
    check_post_counters();
    read(REG_ERR_STATUS, value);
    $display("[tb] ERR_STATUS %h", value);
    read(REG_IRQ_STATUS, value);
    read(16'(REG_COUNTER_BASE + 4 * 10), value);
    $display("[tb] largest slot time %0d cycles (limit 320)", value);
    if (value > 320) begin
      if (enforce_slot) fail($sformatf("largest slot time %0d cycles exceeds 320", value));
      else $display("[tb] largest slot time over 320 cycles, reported only for this table order");
    end
    if (value == 0 && commits_valid != 0) fail("largest slot time counter reads 0");
  endtask

  // Print status and counters while waiting
  task show_registers();
    bit [31:0] value;
    string text;
    read(REG_STATUS, value);
    text = $sformatf("STATUS %h counters", value);
    for (int n = 0; n <= 10; n++) begin
      read(16'(REG_COUNTER_BASE + 4 * n), value);
      text = {text, $sformatf(" %0d", value)};
    end
    $display("[tb] %0d: %s", cycle, text);
  endtask

  // End of test checks and the verdict
  task finish_checks();
    foreach (expected_rounds[key]) begin
      if (!expected_rounds[key].seen) begin
        fail($sformatf("expected exp %0d seq %0d was never committed", key[31:16], key[15:0]));
        break;
      end
    end
    foreach (accept_order[i]) begin
      if (!gen.aborted.exists(int'(accept_order[i][31:16]))) begin
        fail($sformatf("exp %0d seq %0d was accepted and never committed", accept_order[i][31:16],
                       accept_order[i][15:0]));
        break;
      end
    end
    check_counters();
    check_ring();
    model.check_invariants();

    // The ingest rules as the generator applies them must agree with the model
    if (rounds_accepted_sent != model.rounds_accepted || rounds_dropped_sent != model.rounds_dropped) begin
      fail($sformatf("the stream's rules give %0d rounds accepted and %0d dropped, the model %0d and %0d",
                     rounds_accepted_sent, rounds_dropped_sent, model.rounds_accepted, model.rounds_dropped));
    end
    $display("[tb] %s", acceptance.text());
    $display("[tb] %s", latency.text());
    if (final_latency.count != 0) $display("[tb] %s", final_latency.text());
    report_post();
    $display("[tb] %0d rounds sent, %0d commits (%0d rounds, %0d aborts), %0d ring records", axis.sent,
             commit_matched, commits_valid, aborts_seen, ring_matched);
    if (soft_accepted + soft_refused != 0) begin
      $display("[tb] soft rounds: %0d accepted, %0d malformed or dropped, bins 0 to 7 drawn:%s, %0d readout flips",
               soft_accepted, soft_refused, gen.histogram_text(), gen.readout_flips);
    end
  endtask

  // The exit status follows the verdict in every simulator
  function void finish();
    axi.check_clear_edge_bursts();
    if (errors == 0 && mismatches == 0) begin
      $display("TEST PASSED");
      $finish;
      return;
    end
    $display("[tb] %0d errors", errors);
    $display("TEST FAILED");
    $fatal(1, "test failed");
  endfunction
endclass
