// Top-level test scenarios

typedef class cq_boundary_tests;
typedef class cq_slot_tests;
typedef class cq_code_tests;
typedef class cq_mem3_tests;
typedef class cq_review_tests;

class cq_tests;
  cq_env env;
  cq_tb_config cfg;
  cq_round_gen gen;

  localparam string SmallCode = "dv/tests/cases/small.apb";
  localparam string LargestCode = "dv/tests/cases/largest.apb";

  function new(cq_env env);
    this.env = env;
    this.cfg = env.cfg;
    this.gen = env.gen;
  endfunction

  // Hand the soft round knobs to the generator
  function void setup_soft();
    gen.soft_percent = cfg.soft_percent;
    gen.low_bin_percent = cfg.low_bin_percent;
    gen.readout_sigma_permille = cfg.readout_sigma_permille;
    gen.bin_spare_bits = cfg.bin_spare_bits;
    case (cfg.bin_mode)
      "uniform": gen.bin_mode = BINS_UNIFORM;
      "low": gen.bin_mode = BINS_LOW;
      "readout": gen.bin_mode = BINS_READOUT;
      default: env.fail($sformatf("unknown bin mode %s", cfg.bin_mode));
    endcase
    if (cfg.soft_percent != 0) begin
      $display("[tb] %0d %% soft rounds, %s bins%s", cfg.soft_percent, cfg.bin_mode,
               cfg.bin_spare_bits ? ", spare nibble bits set at random" : "");
    end
  endfunction

  task run();
    $display("[tb] test %s", cfg.test);
    env.axis.idle_max = cfg.beat_gap;
    gen.event_permille = cfg.event_permille;
    setup_soft();
    env.start();
    if (cfg.port_level) $display("[tb] port-level mode, the block is checked at its ports only");
    if (cfg.port_level && !runs_at_ports(cfg.test)) begin
      env.need_internal($sformatf("test %s", cfg.test));
      env.finish();
    end
    if (!cfg.port_level) begin
      fork
        count_shifts();
      join_none
    end
    case (cfg.test)
      "smoke": smoke();
      "continuous": continuous();
      "zero": zero();
      "first_round": first_round();
      "shared_columns": shared_columns();
      "back_to_back": back_to_back();
      "errors": errors();
      "swap": swap();
      "swap_at_head": swap_at_head();
      "swap_at_head_backpressure": swap_at_head_backpressure();
      "swap_at_head_slot": swap_at_head_slot();
      "flush_stop": flush_stop();
      "reset": reset();
      "stim": stim();
      "boundary_costs", "clear_swap": begin
        cq_boundary_tests boundary;
        boundary = new(env);
        boundary.run_case();
      end
      "slot_worst", "slot_accepted", "slot_refused", "slot_m3_refused", "slot_review_layers",
          "slot_review_shared": begin
        cq_slot_tests slot;
        slot = new(env);
        slot.run_case();
      end
      "code_swaps", "mixed_soft": begin
        cq_code_tests codes;
        codes = new(env);
        codes.run_case();
      end
      "mem3_short", "mem3_swaps", "mem3_aborts", "mem3_clear_sweep", "mem3_reset_sweep": begin
        cq_mem3_tests memory3;
        memory3 = new(env);
        memory3.run_case();
      end
      "review_clear_early", "review_slot_bound", "review_clear_offered", "review_oldest_markers",
          "review_oldest_flush", "review_clear_owed": begin
        cq_review_tests review;
        review = new(env);
        review.run_case();
      end
      default: env.fail($sformatf("unknown test %s", cfg.test));
    endcase
    env.finish();
  endtask

  // Tests whose checks all stand at the block's ports
  static function bit runs_at_ports(string test);
    return test inside {"smoke", "continuous", "zero", "first_round", "shared_columns", "back_to_back", "errors",
                        "swap", "reset"};
  endfunction

  function cq_code_table code(string path);
    cq_code_table table_image = new();
    if (!table_image.load(path)) begin
      env.fail($sformatf("code file %s cannot be read", path));
      env.finish();
    end

    // Replace the settings named by plusargs, to reach the saturation corners
    if (cfg.has_norm) table_image.scalar[1] = cfg.norm_override;
    if (cfg.has_strength) begin
      table_image.scalar[5] = cfg.strength_override;
      table_image.scalar[6] = cfg.strength_override;
    end
    if (cfg.has_prior) begin
      table_image.scalar[3] = cfg.prior_override;
      table_image.scalar[4] = cfg.prior_override;
    end
    if (cfg.short_first_layer) table_image.short_first_layer();
    if (cfg.drop_h0_block >= 0) table_image.drop_h0_block(cfg.drop_h0_block);
    if (cfg.meas_shift >= 0) begin
      table_image.offset_measurement_shifts(cfg.meas_shift);
      table_image.name = {table_image.name, $sformatf(" with measurement shifts moved by %0d", cfg.meas_shift)};
    end
    if (cfg.has_post) begin
      table_image.set_post(cfg.post_cfg);
      $display("[tb] POST_CFG %h in %s", table_image.post_word, table_image.name);
    end
    case (cfg.soft_table)
      "": ;
      "ramp": table_image.soft_ramp(2, 3);
      "random": table_image.soft_random();
      default: env.fail($sformatf("unknown soft prior table %s", cfg.soft_table));
    endcase
    if (table_image.has_soft) $display("[tb] soft prior table %s", table_image.soft_text());
    return table_image;
  endfunction

  // Split a comma-separated plusarg into its items
  static function void split_list(string text, ref string items[$]);
    int start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (i > start) items.push_back(text.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  // Hold rst_n low for some cycles, asserted away from the clock edge
  task apply_reset(int unsigned cycles);
    @(posedge env.probe.clk);
    #2;
    env.probe.rst_n = 0;
    env.on_reset();
    env.axis.idle();
    repeat (cycles) @(negedge env.probe.clk);
    env.probe.rst_n = 1;
    $display("[tb] %0d: reset released", env.cycle);
  endtask

  // Reset and bring the block up on the test's code, with the test's defaults
  task start_on_code(string default_code, int unsigned rounds = 0, int unsigned stall = 20);
    cfg.defaults(default_code, rounds, stall);
    env.ff.stall_percent = cfg.ff_stall_percent;
    gen.jitter = cfg.jitter;
    apply_reset(8);
    env.bring_up(code(cfg.code_file), 1);
  endtask

  // Send the first beat and write CTRL in the first cycle after the synchronized release
  task access_after_release();
    cq_round first = gen.out.pop_front();
    fork
      env.axis.send_now(first);
      begin
        wait_cycles(2);
        @(negedge env.probe.clk);
        $display("[tb] %0d: APB write in the first cycle after the synchronized release", env.cycle);
        env.set_ctrl(1, 1, 1);
      end
    join
  endtask

  task wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge env.probe.clk);
  endtask

  // Keep the host off the register port, so that a write starts in the cycle it is driven
  task free_register_port();
    env.host_enabled = 0;
    while (env.apb.locked) @(posedge env.probe.clk);
  endtask

  // Stream the generated rounds, or a stimulus file when one is given
  task stream_rounds();
    if (cfg.stim_file != "") begin
      gen.asap = cfg.asap;
      if (cfg.asap) env.enforce_acceptance = 0;
      if (!gen.load_stim(cfg.stim_file)) env.fail("stimulus file gives no rounds");
      cfg.stim_file = "";
    end
    env.send_and_wait();
  endtask

  // Send half of the rounds at the nominal rate and the rest as a backlog, so that a round waits
  // at every barrier, then drain. The backlog queues at the input, so its acceptance and latency
  // are not checked.
  task nominal_then_backlog(int unsigned shortest, int unsigned longest, bit show_nominal = 0);
    bit [31:0] value;
    random_experiments(cfg.rounds / 2, shortest, longest);
    stream_rounds();
    if (show_nominal) begin
      env.read(16'(REG_COUNTER_BASE + 4 * 10), value);
      $display("[tb] %0d: largest slot time at the nominal rate %0d cycles", env.cycle, value);
    end
    gen.asap = 1;
    env.enforce_acceptance = 0;
    env.enforce_latency = 0;
    random_experiments(cfg.rounds - cfg.rounds / 2, shortest, longest);
    stream_rounds();
    env.drain();
    env.finish_checks();
  endtask

  cq_experiment_shape shape = new();

  // Experiments of random length, some of which break off with an input error
  function void random_experiments(int unsigned rounds, int unsigned shortest, int unsigned longest,
                                   int unsigned error_percent = 0);
    int unsigned left = rounds;
    shape.shortest = shortest;
    shape.longest = longest;
    shape.error_percent = error_percent;
    while (left != 0) begin
      if (!shape.randomize()) begin
        env.fail("experiment shape cannot be drawn");
        return;
      end
      if (shape.length > left) shape.length = left;
      left -= shape.length;
      if (shape.ending == END_FINAL || shape.break_after >= shape.length) begin
        gen.experiment_rounds(shape.length);
        continue;
      end
      gen.open_rounds(shape.break_after);
      case (shape.ending)
        END_GAP: void'(gen.error_round(ROUND_GAP));
        END_SHORT: void'(gen.error_round(ROUND_SHORT));
        END_LONG: void'(gen.error_round(ROUND_LONG));
        END_MALFORMED_FIRST: void'(gen.malformed_first($urandom_range(1) ? ROUND_SHORT : ROUND_LONG));
        END_GAP_SHORT: void'(gen.gap_and_short());
        END_GAP_ORPHAN: begin
          void'(gen.error_round(ROUND_GAP));
          void'(gen.next(0, $urandom_range(1)));
        end
        default: ;
      endcase
    end
  endfunction

  // Load a table right after reset, take the outcome of the check from the model's bound, and
  // run the table if it is accepted (cfg.code_file if not), the first half of the rounds at the
  // nominal rate and the rest as a backlog, so that a round waits at every barrier. The slot
  // counter is then held to 320 cycles and to the bound. A table that must be accepted also
  // drives the generator.
  task slot_review(cq_code_table table_image, int unsigned shortest, int unsigned longest, bit must_accept,
                   bit show_nominal);
    bit accepted;
    bit expect_ok;
    bit [31:0] id;
    int bound;
    bit [31:0] value;
    gen.jitter = cfg.jitter;
    apply_reset(8);
    env.read(REG_ID, id);
    if (id !== CQ_ID_VALUE) env.fail($sformatf("ID reads %h", id));
    env.setup_ring();

    // Request the swap with the outcome that the specification's bound gives
    if (must_accept) gen.code = table_image;
    env.load_table(table_image);
    bound = env.model.slot_bound(!env.model.active_bank);
    expect_ok = (bound <= int'(FLUSH_INTERVAL));
    $display("[tb] %0d: request a swap to %s, memory %0d, slot-time bound %0d cycles, expected %s", env.cycle,
             table_image.name, table_image.memory3() ? 3 : 2, bound, expect_ok ? "accepted" : "refused");
    if (must_accept && !expect_ok) env.fail($sformatf("%s is over the bound, so it cannot run", table_image.name));
    env.request_swap(expect_ok || must_accept, accepted);
    if (!accepted && !must_accept) begin
      env.write(REG_ERR_STATUS, 32'hFFFF_FFFF);
      env.load_table(code(cfg.code_file));
      env.request_swap(1, accepted);
    end
    env.set_ctrl(1, 1);

    nominal_then_backlog(shortest, longest, show_nominal);

    // Hold the slot counter to the limit and the bound
    env.read(16'(REG_COUNTER_BASE + 4 * 10), value);
    $display("[tb] %s: largest slot time %0d cycles, bound %0d cycles", table_image.name, value, bound);
    if (value > FLUSH_INTERVAL) env.fail($sformatf("slot time %0d cycles exceeds %0d", value, FLUSH_INTERVAL));
    if ((expect_ok || must_accept) && value > bound) begin
      env.fail($sformatf("slot time %0d cycles exceeds the bound of %0d", value, bound));
    end
  endtask

  task smoke();
    cfg.defaults(SmallCode, 8, 0);
    gen.jitter = 16;
    apply_reset(8);
    env.check_register_map();
    env.bring_up(code(cfg.code_file), 0);
    if (cfg.stim_file == "") begin
      gen.experiment_rounds(cfg.rounds / 2);
      gen.experiment_rounds(cfg.rounds - cfg.rounds / 2);
    end
    stream_rounds();
    env.drain();
    env.finish_checks();
  endtask

  // Stream a stimulus file and compare with independent results when given
  task stim();
    cfg.defaults(LargestCode, 0, 20);
    env.ff.stall_percent = cfg.ff_stall_percent;
    gen.jitter = cfg.jitter;
    if (cfg.stim_file == "") env.fail("test stim needs +stim=FILE");
    if (cfg.expect_file != "") void'(env.load_expected(cfg.expect_file));
    apply_reset(8);
    env.bring_up(code(cfg.code_file), 1);
    stream_rounds();
    env.drain();
    env.finish_checks();
  endtask

  task continuous();
    int unsigned report_every;
    cfg.defaults(LargestCode, 200, 50);
    env.ff.stall_percent = cfg.ff_stall_percent;
    gen.jitter = cfg.jitter;

    // Start near the sequence wrap
    gen.next_seq = 16'hFF80;

    // A backlog keeps a round waiting at every barrier, so arrival figures do not apply
    if (cfg.asap) begin
      gen.asap = 1;
      env.enforce_acceptance = 0;
      env.enforce_latency = 0;
    end
    if (cfg.toggle_enable || cfg.ff_bursts) begin
      env.enforce_acceptance = 0;
      env.enforce_latency = 0;
    end
    apply_reset(8);
    env.bring_up(code(cfg.code_file), 1);
    fork
      if (cfg.toggle_enable) toggle_enable();
      if (cfg.poll_registers) poll_registers();
      if (cfg.ff_bursts) stall_feed_forward();
    join_none
    if (cfg.stim_file != "") begin
      stream_rounds();
    end else begin
      // Send in batches so that progress is reported as the run goes
      report_every = (cfg.rounds > 1000) ? 1000 : 50;
      for (int unsigned done = 0; done < cfg.rounds; done += report_every) begin
        int unsigned batch = (cfg.rounds - done < report_every) ? cfg.rounds - done : report_every;
        if (cfg.error_percent != 0) random_experiments(batch, 4, 30, cfg.error_percent);
        else random_experiments(batch, 8, 40);
        env.send_and_wait();
        $display("[tb] %0d: %0d of %0d rounds sent, %0d commits matched, %0d errors", env.cycle,
                 done + batch, cfg.rounds, env.commit_matched, env.errors);
      end

      // Close an experiment left open by an injected first round
      if (gen.open) begin
        void'(gen.next(0, 1));
        env.send_and_wait();
      end
    end
    running = 0;
    wait_cycles(3000);
    env.drain();
    env.finish_checks();
  endtask

  bit running = 1;

  // Stop and restart the chain with CTRL.enable while rounds keep coming
  task toggle_enable();
    while (running) begin
      wait_cycles($urandom_range(4000, 1000));
      if (!running) break;
      env.set_ctrl(0, env.fault_records);
      wait_cycles($urandom_range(2500, 100));
      env.set_ctrl(1, env.fault_records);
    end
  endtask

  // Hold the feed-forward port for long stretches, so that the round queue fills and drains
  task stall_feed_forward();
    while (running) begin
      wait_cycles($urandom_range(6000, 500));
      env.ff.hold = 1;
      wait_cycles($urandom_range(9000, 200));
      env.ff.hold = 0;
    end
  endtask

  // Read status and counters under traffic, compared where the model knows them
  task poll_registers();
    bit [31:0] value;
    while (running) begin
      wait_cycles($urandom_range(400, 50));
      env.read(REG_STATUS, value);
      env.read(16'(REG_COUNTER_BASE + 4 * $urandom_range(10)), value);
      env.read(REG_ERR_STATUS, value);
    end
  endtask

  task zero();
    cq_code_table table_image;
    cfg.defaults(LargestCode, 36, 20);
    env.ff.stall_percent = cfg.ff_stall_percent;
    gen.zero = 1;
    gen.jitter = cfg.jitter;
    apply_reset(8);
    table_image = code(cfg.code_file);
    env.check_zero_faults = table_image.zero_safe();
    if (!env.check_zero_faults) $display("[tb] priors or strengths allow faults on a zero stream, not checked");
    env.bring_up(table_image, 1);
    random_experiments(cfg.rounds, 3, 15);
    stream_rounds();
    env.drain();
    env.finish_checks();
  endtask

  task first_round();
    start_on_code(LargestCode);

    // Single and double rounds back to back
    $display("[tb] %0d: experiments of one and two rounds at the nominal rate", env.cycle);
    repeat (3) begin
      gen.experiment_rounds(1);
      gen.experiment_rounds(2);
    end
    stream_rounds();

    // The same after the window has flushed
    $display("[tb] %0d: experiments of one and two rounds after idle gaps", env.cycle);
    for (int i = 0; i < 4; i++) begin
      cq_round r;
      gen.experiment_rounds((i % 2) + 1);
      r = gen.out[gen.out.size()-((i%2)+1)];
      r.idle_before = 12 * 320 + 400;
    end
    stream_rounds();

    // As fast as the block takes them
    $display("[tb] %0d: experiments of one and two rounds with a backlog", env.cycle);
    gen.asap = 1;
    repeat (4) begin
      gen.experiment_rounds(1);
      gen.experiment_rounds(2);
    end
    env.enforce_acceptance = 0;
    stream_rounds();
    env.drain();
    env.finish_checks();
  endtask

  task shared_columns();
    cq_code_table table_image;
    cfg.defaults(LargestCode, 60, 0);
    gen.jitter = cfg.jitter;
    apply_reset(8);
    table_image = code(cfg.code_file);
    table_image.worst_order();
    table_image.name = {table_image.name, " in reversed order"};
    env.bring_up(table_image, 1);

    // The processors pick their own order, so the slot budget holds for this table too
    env.enforce_latency = 0;

    nominal_then_backlog(10, 30);
  endtask

  task back_to_back();
    start_on_code(LargestCode);

    // Back to back at the nominal rate
    $display("[tb] %0d: back-to-back experiments at the nominal rate", env.cycle);
    for (int i = 0; i < 8; i++) gen.experiment_rounds($urandom_range(8, 3));
    stream_rounds();

    // After idle gaps that end in the middle of a flush
    $display("[tb] %0d: experiments after idle gaps", env.cycle);
    for (int i = 0; i < 5; i++) begin
      int unsigned length = $urandom_range(6, 2);
      gen.experiment_rounds(length);
      gen.out[gen.out.size()-length].idle_before = 320 * (i + 1) + $urandom_range(300);
    end
    stream_rounds();

    // Final round with idle input
    $display("[tb] %0d: final round followed by idle input", env.cycle);
    begin
      cq_round final_round;
      cq_round last_rounds[$];
      string spacing = "";
      gen.experiment_rounds(6);
      last_rounds = gen.out;
      final_round = gen.out[gen.out.size()-1];
      stream_rounds();
      wait_cycles(12 * 480 + 2000);

      // Report the spacing of the flushed commits, which follows the shifts
      for (int i = 1; i < last_rounds.size(); i++) begin
        spacing = {spacing, $sformatf(" %0d", last_rounds[i].ff_cycle - last_rounds[i-1].ff_cycle)};
      end
      $display("[tb] feed-forward spacing of the last experiment's rounds while flushing:%s cycles", spacing);
      if (final_round.ff_cycle < 0) begin
        env.fail("final round with idle input never reached the feed-forward port");
      end else begin
        env.final_latency.add(final_round.ff_cycle - final_round.accept_cycle);
        $display("[tb] final round with idle input: %0d cycles from its last beat to its feed-forward transfer (%0d x 320 = %0d plus the ingest delay)",
                 final_round.ff_cycle - final_round.accept_cycle, WINDOW, WINDOW * FLUSH_INTERVAL);
      end
    end
    env.drain();
    env.finish_checks();
  endtask

  task errors();
    start_on_code(LargestCode);
    env.write(REG_IRQ_ENABLE, 32'h1);

    $display("[tb] %0d: sequence gap in mid-experiment", env.cycle);
    gen.open_rounds(6);
    void'(gen.error_round(ROUND_GAP));
    void'(gen.next(0, 0));
    gen.experiment_rounds(4);
    stream_rounds();
    check_error_interrupt((1 << ERR_GAP) | (1 << ERR_DROPPED_ROUND));

    $display("[tb] %0d: short rounds in mid-experiment", env.cycle);
    gen.open_rounds(5);
    void'(gen.error_round(ROUND_SHORT));
    gen.experiment_rounds(3);
    gen.open_rounds(14);
    void'(gen.error_round(ROUND_SHORT));
    gen.experiment_rounds(3);
    stream_rounds();

    check_error_interrupt(1 << ERR_SHORT);

    $display("[tb] %0d: long round in mid-experiment", env.cycle);
    gen.open_rounds(7);
    void'(gen.error_round(ROUND_LONG));
    gen.experiment_rounds(4);
    stream_rounds();
    check_error_interrupt(1 << ERR_LONG);

    $display("[tb] %0d: first round before the previous final", env.cycle);
    gen.open_rounds(4);
    gen.experiment_rounds(5);
    stream_rounds();
    check_error_interrupt(1 << ERR_EARLY_FIRST);

    $display("[tb] %0d: short and long first rounds, and a gap in a short round", env.cycle);
    gen.open_rounds(3);
    void'(gen.malformed_first(ROUND_SHORT));
    void'(gen.malformed_first(ROUND_LONG));
    gen.experiment_rounds(2);
    gen.open_rounds(4);
    void'(gen.gap_and_short());
    gen.experiment_rounds(3);
    stream_rounds();

    // Fill the round queue behind a stalled feed-forward port, then break the sequence
    $display("[tb] %0d: sequence gap with the round queue full", env.cycle);
    env.enforce_acceptance = 0;
    env.enforce_latency = 0;
    env.ff.hold = 1;
    gen.asap = 1;
    gen.open_rounds(22);
    void'(gen.error_round(ROUND_GAP));
    void'(gen.next(0, 0));
    void'(gen.next(0, 1));
    gen.experiment_rounds(3);
    env.send_all();
    env.watchdog_on = 1;
    wait_cycles(12000);
    $display("[tb] %0d: feed-forward released, %0d rounds still queued in the driver", env.cycle,
             env.axis.pending.size());
    env.ff.hold = 0;
    env.progress();
    env.axis.wait_done();
    gen.asap = 0;

    $display("[tb] %0d: clean experiments after the errors", env.cycle);
    gen.experiment_rounds(10);
    gen.experiment_rounds(6);
    stream_rounds();
    env.drain();
    env.finish_checks();
  endtask

  // The error bits raise irq, and clearing them drops it
  task check_error_interrupt(bit [31:0] bits);
    bit [31:0] value;
    if (env.probe.irq !== 1'b1) env.fail("irq is low after an input error");
    env.read(REG_ERR_STATUS, value);
    if ((value & bits) != bits) env.fail($sformatf("ERR_STATUS %h lacks bits %h", value, bits));
    env.write(REG_ERR_STATUS, value);
    env.write(REG_IRQ_STATUS, 32'h1);
    env.read(REG_IRQ_STATUS, value);
    if (value[0]) env.fail("IRQ_STATUS error bit stays set after clearing");
    wait_cycles(2);
    if (env.probe.irq !== 1'b0) env.fail("irq stays high after clearing");
    $display("[tb] %0d: error interrupt raised and cleared", env.cycle);
  endtask

  // Tables that the check must refuse
  function cq_code_table invalid_table(cq_code_table good, int variant);
    cq_code_table broken;
    int row = 0;
    int count;

    // Find a row with room for one more entry
    for (int b = 0; b < BLOCK_ROWS; b++) begin
      if (!good.circ_word[SIDE_Z][b][LAYER_MAX-1][31]) begin
        row = b;
        break;
      end
    end
    count = 0;
    for (int e = 0; e < LAYER_MAX; e++) if (good.circ_word[SIDE_Z][row][e][31]) count++;
    case (variant)
      0: begin
        broken = good.copy("duplicate entry");
        broken.circ_word[SIDE_Z][1][1][9:0] = broken.circ_word[SIDE_Z][1][0][9:0];
      end
      1: begin
        broken = good.copy("two H3 entries on one column block");
        broken.circ_word[SIDE_X][2%BLOCK_ROWS][0][9:4] = {2'd3, 4'd0};
        broken.circ_word[SIDE_X][2%BLOCK_ROWS][1][9:4] = {2'd3, 4'd0};
      end
      2: begin
        broken = good.copy("data column block beyond CODE_DIM");
        broken.scalar[0][11:8] = broken.scalar[0][11:8] - 4'd1;
      end
      3: begin
        broken = good.copy("valid entry after an invalid one");
        broken.circ_word[SIDE_X][0][1][31] = 0;
      end
      4: begin
        broken = good.copy("column block 15");
        broken.circ_word[SIDE_X][0][0][7:4] = 4'd15;
      end
      default: begin
        broken = good.copy("one entry over the side limit");
        broken.circ_word[SIDE_Z][row][count] = 32'h8000_0000 | (32'd2 << 8);
        for (int c = 0; c < DATA_BLOCKS; c++) begin
          bit used = 0;
          for (int e = 0; e < count; e++) begin
            used |= broken.circ_word[SIDE_Z][row][e][9:8] == 2 && broken.circ_word[SIDE_Z][row][e][7:4] == c;
          end
          if (!used) begin
            broken.circ_word[SIDE_Z][row][count][7:4] = 4'(c);
            break;
          end
        end
      end
    endcase
    return broken;
  endfunction

  task swap();
    cq_code_table table_a, table_b, broken;
    bit accepted;
    cfg.defaults(LargestCode, 0, 20);
    env.ff.stall_percent = cfg.ff_stall_percent;
    gen.jitter = cfg.jitter;
    table_a = code(cfg.code_file);
    if (cfg.code2_file != "") begin
      table_b = code(cfg.code2_file);
    end else begin
      table_b = table_a.copy({table_a.name, " with shifts moved by 5"});
      table_b.offset_shifts(5);
    end

    // Swaps wait for the window to empty, a boundary cost that the latency figure includes
    env.enforce_latency = 0;

    // Swap right after reset
    apply_reset(8);
    $display("[tb] %0d: swap right after reset", env.cycle);
    env.bring_up(table_a, 1);
    gen.experiment_rounds(6);
    stream_rounds();

    // Back to back across a swap, loaded while the previous experiment runs
    $display("[tb] %0d: back-to-back experiments across a swap", env.cycle);
    gen.open_rounds(3);
    stream_rounds();
    env.load_table(table_b);
    void'(gen.next(0, 0));
    void'(gen.next(0, 1));
    stream_rounds();
    env.request_swap(1, accepted);
    gen.experiment_rounds(7);
    stream_rounds();

    // A gap among rounds queued behind a first round that waits for the swap
    $display("[tb] %0d: sequence gap while the next experiment waits for a swap", env.cycle);
    gen.experiment_rounds(3);
    stream_rounds();
    env.load_table(table_a);
    env.request_swap(1, accepted);
    gen.open_rounds(4);
    void'(gen.error_round(ROUND_GAP));
    gen.experiment_rounds(3);
    stream_rounds();
    env.load_table(table_b);
    env.request_swap(1, accepted);

    // Swap after an aborted experiment, and a table write while it is pending
    $display("[tb] %0d: swap after an aborted experiment", env.cycle);
    gen.open_rounds(5);
    void'(gen.error_round(ROUND_GAP));
    stream_rounds();
    env.load_table(table_a);
    env.request_swap(1, accepted);
    $display("[tb] %0d: table write while the swap is pending", env.cycle);
    env.write(cq_code_table::circ_addr(SIDE_X, 0, 0), 32'h8000_0123, 1);
    env.write(REG_NORM, 32'h0000_0003, 1);
    gen.experiment_rounds(6);
    stream_rounds();

    // A refused table leaves the active one in place
    $display("[tb] %0d: invalid tables are refused", env.cycle);
    for (int variant = 0; variant < 6; variant++) begin

      // Skip the side limit where full rows cannot exceed it, as in the reduced build
      if (variant == 5 && BLOCK_ROWS * LAYER_MAX <= SIDE_CIRC_MAX) begin
        $display("[tb] %0d: rows of %0d entries cannot pass the side limit of %0d, no table over it", env.cycle,
                 LAYER_MAX, SIDE_CIRC_MAX);
        continue;
      end
      broken = invalid_table(table_b, variant);
      env.load_table(broken);
      env.request_swap(0, accepted);
      env.write(REG_ERR_STATUS, 32'hFFFF_FFFF);
    end
    gen.experiment_rounds(5);
    stream_rounds();

    // Swap requested while the next experiment is already running
    $display("[tb] %0d: swap requested in mid-experiment", env.cycle);
    env.load_table(table_b);
    gen.open_rounds(4);
    stream_rounds();
    env.request_swap(1, accepted);
    void'(gen.next(0, 0));
    void'(gen.next(0, 1));
    gen.experiment_rounds(5);
    stream_rounds();
    env.drain();
    env.finish_checks();
  endtask

  // Shifts of the window, counted at the store's shift port
  longint shift_count = 0;

  task count_shifts();
    forever begin
      @(posedge env.probe.clk);
      if (env.probe.rst_n === 1'b1 && env.probe.shift_valid === 1'b1) shift_count++;
    end
  endtask

  // Wait for the commit of a round, or of an experiment's abort marker, and return the shift count then
  task wait_commit(int experiment, bit [SEQ_W-1:0] seq, bit marker, output longint shifts_then);
    forever begin
      @(posedge env.probe.clk);
      if (env.probe.commit_valid === 1'b1 && env.probe.commit_ready === 1'b1 &&
          env.probe.commit_data.experiment == EXP_W'(experiment) &&
          env.probe.commit_data.abort_marker == marker && (marker || env.probe.commit_data.seq == seq)) begin
        break;
      end
    end

    // Count a shift in the commit cycle as before the commit
    @(negedge env.probe.clk);
    shifts_then = shift_count;
  endtask

  // Move the swap that the testbench holds as pending onto a first round already accepted
  function void bind_swap(cq_round head);
    env.shadow = env.active;
    env.active = env.pending_table;
    env.pending_table = null;
    head.code = env.active;
  endfunction

  // Request a swap and return the cycle of the first STATUS read, which must still show the check busy
  task request_swap_timed(output longint busy_cycle);
    bit [31:0] status;
    int unsigned polls = 0;
    env.write_swap_request();
    env.read(REG_STATUS, status);
    busy_cycle = env.cycle;
    if (!status[3]) env.fail("STATUS.table check busy is 0 right after the swap request");
    while (status[3] && polls < 2000) begin
      env.read(REG_STATUS, status);
      polls++;
    end
    if (!status[0]) begin
      env.fail($sformatf("swap request not pending after the check, STATUS %h", status));
      return;
    end
    env.pending_table = env.shadow.copy(env.shadow.name);
    env.swap_outstanding = 1;
    $display("[tb] %0d: swap request accepted, check busy at the read ending in cycle %0d", env.cycle, busy_cycle);
  endtask

  // Load the shadow bank and wait until a swap request goes out at once
  task prepare_swap(cq_code_table table_image);
    env.load_table(table_image);
    env.wait_swap_applied();
    while (env.cycle < env.last_swap_applied + longint'(ROUND_FIFO_DEPTH * FLUSH_INTERVAL + 200)) begin
      @(posedge env.probe.clk);
    end
  endtask

  longint held_shifts;
  longint entered_cycle;

  // Stop the chain with CTRL.enable and queue a first round, which then waits at the head
  task hold_first_round(output cq_round head);
    env.set_ctrl(0, env.fault_records);
    wait_cycles(2 * FLUSH_INTERVAL);
    held_shifts = shift_count;
    head = gen.next(1, 0);
    env.send_and_wait();
    wait_cycles(20);
    check_held();
  endtask

  function void check_held();
    if (shift_count != held_shifts) begin
      env.fail($sformatf("%0d shifts while CTRL.enable was clear", shift_count - held_shifts));
    end
  endfunction

  // Note the cycle of the first shift after the hold
  task watch_entry();
    entered_cycle = -1;
    fork
      begin
        wait (shift_count != held_shifts);
        entered_cycle = env.cycle;
      end
    join_none
  endtask

  function void check_entered_first(cq_round head, longint busy_cycle);
    if (entered_cycle < 0 || entered_cycle > busy_cycle) begin
      env.fail($sformatf("held first round entered at cycle %0d, not before the check was seen busy at %0d",
                         entered_cycle, busy_cycle));
    end
    $display("[tb] %0d: %s entered at cycle %0d, before the end of the check, so the swap binds to the next first round",
             env.cycle, head.describe(), entered_cycle);
  endfunction

  // Swap requests that meet a first round already at the head of the round queue
  task swap_at_head();
    cq_code_table table_a, table_b;
    cq_round head;
    bit accepted;
    longint busy_cycle;
    start_swap_at_head(table_a, table_b);

    // Request the swap while the chain holds a first round, so the check ends first
    $display("[tb] %0d: swap request with a held first round at the head, check first", env.cycle);
    prepare_swap(table_b);
    hold_first_round(head);
    env.request_swap(1, accepted);
    check_held();
    bind_swap(head);
    $display("[tb] %0d: check done with %s held at the head, so the swap binds to it", env.cycle, head.describe());
    env.set_ctrl(1, env.fault_records);
    for (int i = 1; i < 6; i++) void'(gen.next(0, i == 5));
    stream_rounds();

    // Let the held round in with one write and request the swap with the next
    $display("[tb] %0d: swap request just after a held first round is let in, round first", env.cycle);
    prepare_swap(table_a);
    hold_first_round(head);
    watch_entry();
    env.set_ctrl(1, env.fault_records);
    request_swap_timed(busy_cycle);
    check_entered_first(head, busy_cycle);
    for (int i = 1; i < 5; i++) void'(gen.next(0, i == 4));
    stream_rounds();
    $display("[tb] %0d: next experiment, which takes the swap", env.cycle);
    gen.experiment_rounds(5);
    stream_rounds();

    // Let the held round in with the write that requests the swap
    $display("[tb] %0d: swap request in the write that lets a held first round in, round first", env.cycle);
    prepare_swap(table_b);
    hold_first_round(head);
    watch_entry();
    env.enable = 1;
    request_swap_timed(busy_cycle);
    check_entered_first(head, busy_cycle);
    for (int i = 1; i < 4; i++) void'(gen.next(0, i == 3));
    stream_rounds();
    $display("[tb] %0d: next experiment, which takes the swap", env.cycle);
    gen.experiment_rounds(6);
    stream_rounds();
    env.drain();
    env.finish_checks();
  endtask

  // Cycle of the last window shift, or -1 before the first
  function longint last_shift_cycle();
    return env.shift_cycles.size() == 0 ? -1 : env.shift_cycles[env.shift_cycles.size()-1];
  endfunction

  // Cycle of the first shift after a cycle, or -1 when there is none yet
  function longint shift_after_cycle(longint after);
    foreach (env.shift_cycles[i]) if (env.shift_cycles[i] > after) return env.shift_cycles[i];
    return -1;
  endfunction

  // Wait until the window has made no shift for some flush intervals
  task wait_no_shift(int unsigned intervals);
    longint quiet = longint'(intervals * FLUSH_INTERVAL);
    do begin
      wait_cycles(FLUSH_INTERVAL / 4);
    end while (env.cycle - last_shift_cycle() < quiet);
  endtask

  // Request a swap, release the feed-forward port when asked, then poll the check. Returns the
  // cycle of the request write and of the last STATUS read that shows the check busy.
  task request_swap_polled(bit release_ff, output longint request_cycle, output longint last_busy);
    bit [31:0] status;
    int unsigned polls = 0;
    env.write_swap_request();
    request_cycle = env.cycle;
    if (release_ff) begin
      env.ff.hold = 0;
      env.progress();
    end
    last_busy = -1;
    do begin
      env.read(REG_STATUS, status);
      polls++;
      if (status[3]) last_busy = env.cycle;
    end while (status[3] && polls < 2000);
    if (last_busy < 0) env.fail("STATUS.table check busy is 0 right after the swap request");
    if (!status[0]) begin
      env.fail($sformatf("swap request not pending after the check, STATUS %h", status));
      return;
    end
    env.pending_table = env.shadow.copy(env.shadow.name);
    env.swap_outstanding = 1;
    $display("[tb] %0d: swap request written in cycle %0d, check last seen busy in cycle %0d", env.cycle,
             request_cycle, last_busy);
  endtask

  // The held round must enter after the request and while the check is still busy
  function void check_entered_during(cq_round head, longint entry, longint request_cycle, longint last_busy);
    if (entry < 0 || entry <= request_cycle || entry > last_busy) begin
      env.fail($sformatf("held first round entered at cycle %0d, outside the check from cycle %0d to %0d", entry,
                         request_cycle, last_busy));
    end
    $display("[tb] %0d: %s entered at cycle %0d during the check, so the swap binds to the next first round",
             env.cycle, head.describe(), entry);
  endfunction

  // Continue the experiment of a first round, then start one more, which takes a swap that
  // did not bind to that round
  task finish_experiment(int unsigned rounds_after_first, bit next_experiment);
    for (int i = 1; i <= rounds_after_first; i++) void'(gen.next(0, i == rounds_after_first));
    stream_rounds();
    if (next_experiment) begin
      $display("[tb] %0d: next experiment, which takes the swap", env.cycle);
      gen.experiment_rounds(5);
      stream_rounds();
    end
  endtask

  // Common start of the swap tests with a first round held at the head for another reason
  task start_swap_at_head(output cq_code_table table_a, output cq_code_table table_b);
    cfg.defaults(LargestCode, 0, 20);
    env.ff.stall_percent = cfg.ff_stall_percent;
    gen.jitter = cfg.jitter;
    table_a = code(cfg.code_file);
    table_b = table_a.copy({table_a.name, " with shifts moved by 5"});
    table_b.offset_shifts(5);

    // Rounds held at the head wait longer than the latency limit allows
    env.enforce_latency = 0;
    apply_reset(8);
    env.bring_up(table_a, 1);
    gen.experiment_rounds(6);
    stream_rounds();
  endtask

  // Stop the chain by feed-forward backpressure behind an experiment, then queue a first
  // round, which waits at the head because no feed-forward credit is left
  task hold_by_backpressure(bit hold_model, output cq_round head);
    env.ff.hold = 1;
    gen.experiment_rounds(8);
    stream_rounds();
    wait_no_shift(3);
    if (env.ff_vif.valid !== 1'b1) env.fail("the chain stopped with no feed-forward transfer held");
    env.hold_model_entries(hold_model);
    head = gen.next(1, 0);
    env.send_and_wait();
    wait_cycles(20);
    held_shifts = shift_count;
    $display("[tb] %0d: feed-forward held, chain stopped, %s waits at the head", env.cycle, head.describe());
  endtask

  // Swap requests that meet a first round held at the head by feed-forward backpressure
  task swap_at_head_backpressure();
    cq_code_table table_a, table_b;
    cq_round head;
    bit accepted;
    longint request_cycle, last_busy;
    start_swap_at_head(table_a, table_b);

    // The check ends while the transfers are still held, so the swap binds to the held round
    $display("[tb] %0d: swap request with a first round held by backpressure, check first", env.cycle);
    prepare_swap(table_b);
    hold_by_backpressure(1, head);
    env.hold_model_entries(0);
    env.request_swap(1, accepted);
    check_held();
    bind_swap(head);
    $display("[tb] %0d: check done with %s held at the head, so the swap binds to it", env.cycle, head.describe());
    env.ff.hold = 0;
    env.progress();
    finish_experiment(5, 0);

    // Release the transfers just after the request, so the round enters during the check
    $display("[tb] %0d: swap request with a first round held by backpressure, round first", env.cycle);
    prepare_swap(table_a);
    hold_by_backpressure(0, head);
    watch_entry();
    request_swap_polled(1, request_cycle, last_busy);
    check_entered_during(head, entered_cycle, request_cycle, last_busy);
    finish_experiment(4, 1);
    env.drain();
    env.finish_checks();
  endtask

  // Queue an experiment at once behind an empty window, followed by a first round, and wait
  // for the shift that lets the final round in. The first round then waits at the head
  // until the slot of that shift ends.
  task hold_by_slot(int unsigned length, bit hold_model, output cq_round head, output longint final_shift,
                    output longint slot_cycles);
    longint previous;
    cq_round last;
    int unsigned shifts = 0;
    wait_no_shift(2);
    previous = last_shift_cycle();
    gen.asap = 1;
    gen.experiment_rounds(length);
    last = gen.out[gen.out.size()-1];
    env.send_all();
    env.watchdog_on = 1;

    // Queue the first round once the final round is in, with the model holding it when asked
    while (last.accept_cycle < 0) @(negedge env.probe.clk);
    env.hold_model_entries(hold_model);
    head = gen.next(1, 0);
    gen.asap = 0;
    env.send_all();
    final_shift = -1;
    slot_cycles = 0;

    // Count the entries, one at every shift, because the input is queued ahead
    while (shifts < length) begin
      @(negedge env.probe.clk);
      if (shift_after_cycle(previous) < 0) continue;
      slot_cycles = shift_after_cycle(previous) - previous;
      previous = shift_after_cycle(previous);
      shifts++;
    end
    final_shift = previous;
    if (head.accept_cycle < 0 || head.accept_cycle > final_shift) begin
      env.fail($sformatf("%s was not queued when the final round entered at cycle %0d", head.describe(),
                         final_shift));
    end
    $display("[tb] %0d: final round entered at cycle %0d after a slot of %0d cycles, %s waits at the head",
             env.cycle, final_shift, slot_cycles, head.describe());
  endtask

  // Swap requests that meet a first round held at the head by the slot in progress
  task swap_at_head_slot();
    cq_code_table table_a, table_b;
    cq_round head;
    longint final_shift, slot_cycles, request_cycle, last_busy, entry;
    int unsigned margin = 40;
    start_swap_at_head(table_a, table_b);

    // Request at the start of the slot, so the check ends before the slot does
    $display("[tb] %0d: swap request at the start of a slot with a first round at the head, check first",
             env.cycle);
    prepare_swap(table_b);
    hold_by_slot(6, 1, head, final_shift, slot_cycles);
    env.hold_model_entries(0);
    request_swap_polled(0, request_cycle, last_busy);
    entry = shift_after_cycle(final_shift);
    if (entry >= 0 && entry <= last_busy + 1) begin
      env.fail($sformatf("a shift in cycle %0d came before the check ended after cycle %0d", entry, last_busy));
    end
    bind_swap(head);
    $display("[tb] %0d: check done before the slot from cycle %0d ended, so the swap binds to %s", env.cycle,
             final_shift, head.describe());
    finish_experiment(5, 0);

    // Request near the end of the slot, so the round enters during the check
    $display("[tb] %0d: swap request near the end of a slot with a first round at the head, round first",
             env.cycle);
    prepare_swap(table_a);
    hold_by_slot(6, 0, head, final_shift, slot_cycles);
    if (slot_cycles <= margin) env.fail($sformatf("a slot of %0d cycles leaves no room for the request", slot_cycles));
    while (env.cycle < final_shift + slot_cycles - margin) @(negedge env.probe.clk);
    request_swap_polled(0, request_cycle, last_busy);
    entry = shift_after_cycle(final_shift);
    check_entered_during(head, entry, request_cycle, last_busy);
    finish_experiment(4, 1);
    env.drain();
    env.finish_checks();
  endtask

  // Idle input after the end of an experiment, and the shifts that the flush makes
  task flush_stop();
    int unsigned idle_intervals = 50;
    cq_round last;
    longint shifts_at_end;
    longint shifts_after;
    cfg.defaults(LargestCode, 0, 20);
    env.ff.stall_percent = cfg.ff_stall_percent;
    gen.jitter = cfg.jitter;
    env.enforce_latency = 0;
    apply_reset(8);
    env.bring_up(code(cfg.code_file), 1);

    for (int ending = 0; ending < 2; ending++) begin
      if (ending == 0) begin
        $display("[tb] %0d: final round, then idle input for %0d flush intervals", env.cycle, idle_intervals);
        gen.experiment_rounds(7);
        last = gen.out[gen.out.size()-1];
      end else begin
        $display("[tb] %0d: aborted experiment, then idle input for %0d flush intervals", env.cycle,
                 idle_intervals);
        gen.open_rounds(7);
        last = gen.error_round(ROUND_GAP);
      end
      fork
        wait_commit(last.experiment, last.seq, ending == 1, shifts_at_end);
        stream_rounds();
      join
      $display("[tb] %0d: %s of experiment %0d committed, %0d shifts so far", env.cycle,
               (ending == 0) ? "final round" : "abort marker", last.experiment, shifts_at_end);

      // Expect the one shift that takes the committed entry out of position WINDOW - 1
      wait_cycles(2 * FLUSH_INTERVAL);
      shifts_after = shift_count - shifts_at_end;
      $display("[tb] %0d: %0d shifts in the two flush intervals after the commit", env.cycle, shifts_after);
      if (shifts_after != 1) begin
        env.fail($sformatf("the flush made %0d shifts after the commit, 1 expected", shifts_after));
      end

      // Expect no shift on the empty window
      shifts_at_end = shift_count;
      wait_cycles((idle_intervals - 2) * FLUSH_INTERVAL);
      shifts_after = shift_count - shifts_at_end;
      $display("[tb] %0d: %0d shifts in the next %0d idle flush intervals", env.cycle, shifts_after,
               idle_intervals - 2);
      if (shifts_after != 0) begin
        env.fail($sformatf("the flush made %0d shifts on an empty window", shifts_after));
      end

      // The next experiment decodes bit-exact
      $display("[tb] %0d: next experiment after the idle input", env.cycle);
      gen.experiment_rounds(8);
      stream_rounds();
      env.drain();
    end
    env.finish_checks();
  endtask

  task reset();
    cq_code_table table_image;
    cfg.defaults(LargestCode, 0, 20);
    env.ff.stall_percent = cfg.ff_stall_percent;
    gen.jitter = cfg.jitter;
    table_image = code(cfg.code_file);

    // Keep the host quiet, because an access must not span the reset
    env.host_enabled = 0;
    apply_reset(8);
    env.bring_up(table_image, 1);

    for (int n = 0; n < cfg.resets; n++) begin
      int unsigned sent_before = env.axis.sent;
      env.watchdog_on = 1;
      case (n % 3)
        0: begin
          $display("[tb] %0d: rst_n in the middle of an experiment", env.cycle);
          gen.experiment_rounds(20);
          env.send_all();
          while (env.axis.sent < sent_before + 14) @(posedge env.probe.clk);
          wait_cycles($urandom_range(300, 20));
        end
        1: begin
          $display("[tb] %0d: rst_n with the feed-forward port stalled and the round queue filling", env.cycle);
          env.ff.hold = 1;
          gen.asap = 1;
          gen.experiment_rounds(30);
          env.send_all();
          wait_cycles($urandom_range(9000, 6000));
          if (env.ff_vif.valid !== 1'b1) env.fail("feed-forward port not presenting before the reset");
          gen.asap = 0;
        end
        default: begin
          $display("[tb] %0d: rst_n while the window flushes", env.cycle);
          gen.experiment_rounds(4);
          env.send_and_wait();
          wait_cycles($urandom_range(3000, 400));
        end
      endcase
      env.watchdog_on = 0;
      apply_reset(5);
      env.ff.hold = 0;

      // Access and beat in the first cycles after the release
      gen.experiment_rounds(2);
      access_after_release();
      stream_rounds();

      // Load and swap while that experiment flushes, then decode again. The swap waits for
      // the window to empty, so the latency figure is reported only.
      $display("[tb] %0d: reload after reset", env.cycle);
      env.enforce_latency = 0;
      env.setup_ring();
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
