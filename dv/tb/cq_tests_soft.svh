// Soft round tests

class cq_soft_tests extends cq_ring_tests;
  // Soft window words past the tables
  localparam bit [15:0] SoftSpareAddresses[3] = '{16'h0C40, 16'h0D00, 16'h0FFC};

  function new(cq_env env);
    super.new(env);
  endfunction

  task run_soft();
    $display("[tb] test %s", cfg.test);
    env.axis.idle_max = cfg.beat_gap;
    gen.event_permille = cfg.event_permille;
    setup_soft();
    vary_bus_on = 0;
    env.start();
    if (cfg.port_level) $display("[tb] port-level mode, the block is checked at its ports only");
    if (cfg.port_level && !(cfg.test inside {"soft_mixed", "soft_errors"})) begin
      env.need_internal($sformatf("test %s", cfg.test));
      env.finish();
    end
    case (cfg.test)
      "soft_mixed": soft_mixed();
      "soft_swap": soft_swap();
      "soft_errors": soft_errors();
      "soft_clear_reset": soft_clear_reset();
      default: env.fail($sformatf("unknown test %s", cfg.test));
    endcase
    env.finish();
  endtask

  // Reset, then load the code with its soft prior table and enable the chain
  task soft_start();
    cfg.defaults(LargestCode, 0, 20);
    if (cfg.soft_table == "") cfg.soft_table = "random";
    env.ff.stall_percent = cfg.ff_stall_percent;
    gen.jitter = cfg.jitter;
    apply_reset(8);
    env.bring_up(code(cfg.code_file), 1);
  endtask

  // An experiment whose rounds follow a pattern of soft (1), hard (0) or drawn (-1) rounds
  function void pattern_experiment(int pattern[$]);
    foreach (pattern[i]) void'(gen.next(i == 0, i == pattern.size() - 1, pattern[i]));
  endfunction

  // Hard and soft rounds within experiments, across boundaries and as final rounds
  task soft_mixed();
    cq_round final_round;
    soft_start();

    $display("[tb] %0d: hard and soft rounds alternating inside experiments", env.cycle);
    pattern_experiment('{1, 0, 1, 0, 1, 0, 1, 0});
    pattern_experiment('{0, 1, 0, 1, 0, 1, 0, 1, 0});
    pattern_experiment('{0, 0, 0, 1, 1, 1, 0, 0, 1, 1});
    pattern_experiment('{1, 1, 1, 1, 1, 1, 0});
    pattern_experiment('{0, 0, 0, 0, 0, 0, 1});
    for (int i = 0; i < 4; i++) begin
      int pattern[$];
      repeat ($urandom_range(14, 3)) pattern.push_back($urandom_range(1));
      pattern_experiment(pattern);
    end
    stream_rounds();

    $display("[tb] %0d: back-to-back experiments, all soft against all hard", env.cycle);
    for (int i = 0; i < 8; i++) gen.experiment_rounds($urandom_range(8, 3), i % 2);
    stream_rounds();

    $display("[tb] %0d: soft and hard experiments after idle gaps that end inside the flush", env.cycle);
    for (int i = 0; i < 5; i++) begin
      int unsigned length = $urandom_range(6, 2);
      gen.experiment_rounds(length, (i + 1) % 2);
      gen.out[gen.out.size()-length].idle_before = 320 * (i + 1) + $urandom_range(300);
    end
    stream_rounds();

    $display("[tb] %0d: soft final rounds, one-round soft experiments and soft first rounds", env.cycle);
    repeat (3) begin
      gen.experiment_rounds(1, 1);
      pattern_experiment('{0, 1});
      pattern_experiment('{1, 1});
      pattern_experiment('{1, 0, 0, 1});
    end
    stream_rounds();

    $display("[tb] %0d: soft final round followed by idle input", env.cycle);
    pattern_experiment('{0, 1, 0, 1, 0, 1});
    final_round = gen.out[gen.out.size()-1];
    stream_rounds();
    wait_cycles(12 * 480 + 2000);
    if (final_round.ff_cycle < 0) begin
      env.fail("soft final round with idle input never reached the feed-forward port");
    end else begin
      env.final_latency.add(final_round.ff_cycle - final_round.accept_cycle);
      $display("[tb] soft final round with idle input: %0d cycles from its last beat to its feed-forward transfer",
               final_round.ff_cycle - final_round.accept_cycle);
    end

    $display("[tb] %0d: mixed rounds as fast as the block takes them", env.cycle);
    gen.asap = 1;
    env.enforce_acceptance = 0;
    env.enforce_latency = 0;
    gen.soft_percent = 50;
    random_experiments(60, 3, 12);
    stream_rounds();
    gen.asap = 0;
    env.drain();
    env.finish_checks();
  endtask

  // Soft prior window words as the specification gives them
  task check_soft_window();
    bit [31:0] value;
    bit [15:0] word = cq_code_table::soft_addr(SIDE_Z, SOFT_BINS - 1);
    bit [31:0] kept;
    env.read(word, kept);
    env.write(word, 32'hFFFF_FFC0 | kept[5:0]);
    env.read(word, value);
    if (value !== {26'd0, kept[5:0]}) env.fail($sformatf("soft prior word %h reads %h, bits 31:6 not 0", word, value));
    foreach (SoftSpareAddresses[i]) begin
      env.write(SoftSpareAddresses[i], 32'hFFFF_FFFF);
      env.read(SoftSpareAddresses[i], value);
      if (value !== 0) env.fail($sformatf("spare soft window word %h reads %h", SoftSpareAddresses[i], value));
    end
    $display("[tb] %0d: soft prior window checked: spare bits and spare words read 0", env.cycle);
  endtask

  // Soft rounds before and after swaps that change only the soft prior table
  task soft_swap();
    cq_code_table table_a, table_b;
    bit accepted;
    cfg.defaults(LargestCode, 0, 20);
    cfg.soft_table = "ramp";
    env.ff.stall_percent = cfg.ff_stall_percent;
    gen.jitter = cfg.jitter;
    gen.soft_percent = (cfg.soft_percent == 0) ? 75 : cfg.soft_percent;
    table_a = code(cfg.code_file);
    table_b = table_a.copy({table_a.name, " with a drawn soft prior table"});
    table_b.soft_random();
    $display("[tb] table B soft priors %s", table_b.soft_text());

    // Swaps wait for the window to empty, a boundary cost that the latency figure includes
    env.enforce_latency = 0;
    apply_reset(8);
    env.bring_up(table_a, 1);
    gen.experiment_rounds(8);
    stream_rounds();
    env.wait_swap_applied();
    check_soft_window();

    $display("[tb] %0d: back-to-back soft experiments across a swap to table B", env.cycle);
    gen.open_rounds(3, 1);
    stream_rounds();
    env.load_table(table_b);
    env.verify_table(table_b);
    void'(gen.next(0, 0, 1));
    void'(gen.next(0, 1, 1));
    stream_rounds();
    env.request_swap(1, accepted);
    gen.experiment_rounds(9, 1);
    stream_rounds();

    $display("[tb] %0d: swap back to table A requested in mid-experiment", env.cycle);
    env.load_table(table_a);
    gen.open_rounds(4, 1);
    stream_rounds();
    env.request_swap(1, accepted);
    void'(gen.next(0, 0, 1));
    void'(gen.next(0, 1, 1));
    gen.experiment_rounds(7, 1);
    stream_rounds();

    $display("[tb] %0d: swap to table B after an aborted soft experiment", env.cycle);
    gen.open_rounds(5, 1);
    void'(gen.error_round(ROUND_GAP, 1));
    stream_rounds();
    env.load_table(table_b);
    env.request_swap(1, accepted);
    $display("[tb] %0d: soft window write while the swap is pending", env.cycle);
    env.write(cq_code_table::soft_addr(SIDE_X, 0), 32'h0000_0011, 1);
    gen.experiment_rounds(6);
    stream_rounds();

    $display("[tb] %0d: a table that changes the soft priors and the shifts at once", env.cycle);
    table_a = table_a.copy({table_a.name, " with shifts moved by 3"});
    table_a.offset_shifts(3);
    env.load_table(table_a);
    env.request_swap(1, accepted);
    gen.experiment_rounds(8);
    gen.experiment_rounds(5, 1);
    stream_rounds();
    env.drain();
    env.finish_checks();
  endtask

  // Check that an input error raised irq and the error bits, then clear them
  task soft_error_done(bit [31:0] bits);
    stream_rounds();
    check_error_interrupt(bits);
  endtask

  // Soft rounds of the wrong length, hard rounds of a soft length, and gaps
  task soft_errors();
    soft_start();
    env.write(REG_IRQ_ENABLE, 32'h1);

    $display("[tb] %0d: soft round of %0d beats in a soft experiment", env.cycle, BEATS_PER_SOFT_ROUND - 1);
    gen.open_rounds(5, 1);
    void'(gen.error_round(ROUND_SHORT, 1, BEATS_PER_SOFT_ROUND - 1));
    void'(gen.next(0, 0, 1));
    gen.experiment_rounds(3, 1);
    soft_error_done((1 << ERR_SHORT) | (1 << ERR_DROPPED_ROUND));

    $display("[tb] %0d: soft round that ends after %0d beats, the length of a hard round", env.cycle,
             BEATS_PER_ROUND);
    gen.open_rounds(4, 1);
    void'(gen.error_round(ROUND_SHORT, 1, BEATS_PER_ROUND));
    gen.experiment_rounds(3, 1);
    soft_error_done(1 << ERR_SHORT);

    $display("[tb] %0d: soft round of %0d beats in a mixed experiment", env.cycle, BEATS_PER_SOFT_ROUND + 1);
    pattern_open('{1, 0, 1, 0});
    void'(gen.error_round(ROUND_LONG, 1, BEATS_PER_SOFT_ROUND + 1));
    gen.experiment_rounds(4, 1);
    soft_error_done(1 << ERR_LONG);

    $display("[tb] %0d: hard-flagged round of %0d beats in a soft experiment", env.cycle, BEATS_PER_SOFT_ROUND);
    gen.open_rounds(6, 1);
    void'(gen.error_round(ROUND_LONG, 0, BEATS_PER_SOFT_ROUND));
    gen.experiment_rounds(4);
    soft_error_done(1 << ERR_LONG);

    $display("[tb] %0d: sequence gap on a soft round in a soft experiment", env.cycle);
    gen.open_rounds(6, 1);
    void'(gen.error_round(ROUND_GAP, 1));
    void'(gen.next(0, 0, 1));
    gen.experiment_rounds(4, 1);
    soft_error_done((1 << ERR_GAP) | (1 << ERR_DROPPED_ROUND));

    $display("[tb] %0d: sequence gap on a hard round in a soft experiment", env.cycle);
    gen.open_rounds(5, 1);
    void'(gen.error_round(ROUND_GAP, 0));
    gen.experiment_rounds(4, 1);
    soft_error_done(1 << ERR_GAP);

    $display("[tb] %0d: soft first round before the previous final", env.cycle);
    gen.open_rounds(4, 1);
    gen.experiment_rounds(5, 1);
    soft_error_done(1 << ERR_EARLY_FIRST);

    $display("[tb] %0d: short and long soft first rounds, and a gap in a short soft round", env.cycle);
    gen.open_rounds(3, 1);
    void'(gen.malformed_first(ROUND_SHORT, 1));
    void'(gen.malformed_first(ROUND_LONG, 1));
    gen.experiment_rounds(2, 1);
    gen.open_rounds(4, 1);
    void'(gen.gap_and_short(1));
    gen.experiment_rounds(3, 1);
    soft_error_done((1 << ERR_SHORT) | (1 << ERR_LONG) | (1 << ERR_EARLY_FIRST));

    $display("[tb] %0d: malformed soft rounds outside an experiment", env.cycle);
    gen.experiment_rounds(3, 1);
    void'(gen.error_round(ROUND_SHORT, 1, BEATS_PER_SOFT_ROUND - 1));
    void'(gen.error_round(ROUND_LONG, 0, BEATS_PER_SOFT_ROUND));
    gen.experiment_rounds(3, 1);
    soft_error_done(1 << ERR_DROPPED_ROUND);

    $display("[tb] %0d: random input errors among mixed rounds", env.cycle);
    gen.soft_percent = 50;
    random_experiments(80, 4, 16, 40);
    stream_rounds();

    $display("[tb] %0d: clean experiments after the errors", env.cycle);
    gen.experiment_rounds(10, 1);
    gen.experiment_rounds(6);
    stream_rounds();
    env.drain();
    env.finish_checks();
  endtask

  function void pattern_open(int pattern[$]);
    foreach (pattern[i]) void'(gen.next(i == 0, 0, pattern[i]));
  endfunction

  // Present the first beats of a soft round of the open experiment and stop
  task send_part_of_soft_round(int unsigned beats);
    cq_round r = gen.next(0, 0, 1);
    void'(gen.out.pop_back());
    $display("[tb] %0d: %0d of %0d beats of a soft round sent", env.cycle, beats, r.beats.size());
    env.axis.send_beats(r, beats);
  endtask

  // Soft clear and rst_n in the middle of a soft round, each followed by a beat and an APB
  // access in the first cycle after it
  task soft_clear_reset();
    int unsigned cuts[$];
    cq_code_table table_image;
    cfg.ring_checks = 1;
    soft_start();
    table_image = code(cfg.code_file);
    env.enforce_acceptance = 0;
    env.enforce_latency = 0;
    cuts = '{1, BEATS_PER_ROUND, BEATS_PER_SOFT_ROUND - 1};
    if (SOFT_BIN_BEATS > 2) cuts.push_back(BEATS_PER_ROUND + SOFT_BIN_BEATS / 2);
    cuts = cuts.unique();

    foreach (cuts[i]) begin
      $display("[tb] %0d: soft clear after beat %0d of a soft round", env.cycle, cuts[i]);
      gen.open_rounds(6, 1);
      stream_rounds();
      send_part_of_soft_round(cuts[i]);
      soft_clear();
      next_experiment();
    end

    foreach (cuts[i]) begin
      $display("[tb] %0d: rst_n after beat %0d of a soft round", env.cycle, cuts[i]);
      gen.open_rounds(5, 1);
      stream_rounds();
      send_part_of_soft_round(cuts[i]);
      wait_cycles($urandom_range(30));
      free_register_port();
      env.watchdog_on = 0;
      apply_reset(5 + i);

      // Beat and register access in the first cycle after the synchronized release
      gen.experiment_rounds(3, 1);
      access_after_release();
      stream_rounds();

      // Decode with the reset tables, then load the code again
      $display("[tb] %0d: reload after reset", env.cycle);
      env.setup_ring();
      env.host_enabled = 1;
      env.load_table(table_image);
      begin
        bit accepted;
        env.request_swap(1, accepted);
      end
      random_experiments(16, 4, 12);
      stream_rounds();
      env.drain();
    end
    env.finish_checks();
  endtask
endclass
