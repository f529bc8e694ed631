// Coupling memory 3 tests

class cq_mem3_tests extends cq_soft_tests;
  localparam string LargestMemory3 = "dv/tests/cases/largest_m3.apb";
  localparam int unsigned StatusActiveMemory3 = 5;
  localparam int unsigned StatusShadowMemory3 = 6;
  localparam bit [31:0] FeaturesValue = (32'd1 << FEATURE_SOFT) | (32'd1 << FEATURE_MEM3) |
      (32'd1 << FEATURE_POST) | (32'(COUPLING) << FEATURE_COUPLING_LSB);

  // Shifts, drain pulses and folds, stamped on one clock count
  longint tick = 0;
  longint shifts_seen = 0;
  longint shift_ticks[$];
  longint drain_ticks[$];
  longint fold_ticks[$];

  // First cycle of the latest soft clear on the same count
  longint clear_rise = -1;
  bit clear_active_q = 0;

  // Capture and walk end after the target shift, from the pass without a cut
  longint capture_offset = -1;
  longint walk_end = -1;

  function new(cq_env env);
    super.new(env);
  endfunction

  task run_case();
    fork
      watch_commit_timing();
    join_none
    case (cfg.test)
      "mem3_short": short_experiments();
      "mem3_swaps": bank_swaps();
      "mem3_aborts": abort_behind_final();
      "mem3_clear_sweep": cut_sweep(0);
      "mem3_reset_sweep": cut_sweep(1);
      default: env.fail($sformatf("unknown test %s", cfg.test));
    endcase
  endtask

  task watch_commit_timing();
    forever begin
      @(posedge env.probe.clk);
      tick++;
      if (env.probe.rst_n !== 1'b1) begin
        clear_active_q = 0;
        continue;
      end
      if (env.probe.clear_active === 1'b1 && !clear_active_q) clear_rise = tick;
      clear_active_q = env.probe.clear_active === 1'b1;
      if (env.probe.shift_valid === 1'b1) begin
        shifts_seen++;
        shift_ticks.push_back(tick);
      end
      if (env.probe.drain_z === 1'b1 || env.probe.drain_x === 1'b1) drain_ticks.push_back(tick);
      if (env.probe.fold_valid !== '0) fold_ticks.push_back(tick);
      if (drain_ticks.size() > 64) void'(drain_ticks.pop_front());
      if (fold_ticks.size() > 256) void'(fold_ticks.pop_front());
    end
  endtask

  // FEATURES reads the same before and after a write, which it ignores
  task check_features();
    bit [31:0] value;
    bit [31:0] rdata;
    bit error;
    env.read(REG_FEATURES, value);
    if (value !== FeaturesValue) env.fail($sformatf("FEATURES reads %h, expected %h", value, FeaturesValue));
    env.apb.access(1, REG_FEATURES, 32'hFFFF_FFFF, rdata, error);
    env.read(REG_FEATURES, value);
    if (value !== FeaturesValue) env.fail($sformatf("FEATURES reads %h after a write", value));
    $display("[tb] %0d: FEATURES %h: soft rounds %0d, memory 3 %0d, post-processor %0d, coupling memory %0d", env.cycle,
             value, value[FEATURE_SOFT], value[FEATURE_MEM3], value[FEATURE_POST], value[FEATURE_COUPLING_LSB+:4]);
  endtask

  // STATUS bits 5 and 6 once no swap is pending, and the active flag inside the block
  task check_bank_flags(bit active_memory3, bit shadow_memory3, string label);
    bit [31:0] status;
    env.read(REG_STATUS, status);
    if (status[0] || status[3]) begin
      env.fail($sformatf("STATUS %h shows a swap still pending after %s", status, label));
      return;
    end
    if (status[StatusActiveMemory3] !== active_memory3 || status[StatusShadowMemory3] !== shadow_memory3) begin
      env.fail($sformatf("STATUS %h after %s: active memory 3 %0d, shadow memory 3 %0d, expected %0d and %0d", status,
                         label, status[StatusActiveMemory3], status[StatusShadowMemory3], active_memory3,
                         shadow_memory3));
    end
    if (!cfg.port_level && env.probe.memory3 !== active_memory3) begin
      env.fail($sformatf("cfg_core_active.memory3 is %b after %s", env.probe.memory3, label));
    end
    $display("[tb] %0d: STATUS %h after %s: active bank memory %0d, shadow bank memory %0d", env.cycle, status,
             label, active_memory3 ? 3 : 2, shadow_memory3 ? 3 : 2);
  endtask

  // One experiment, optionally ending on a round without a detection event
  function void short_experiment(int unsigned length, bit perfect_final);
    for (int unsigned i = 0; i < length; i++) begin
      gen.zero = perfect_final && (i == length - 1);
      void'(gen.next(i == 0, i == length - 1));
    end
    gen.zero = 0;
  endfunction

  // Experiments of one to four rounds, where H3 first reaches a live round in the fourth
  task short_experiments();
    cq_code_table table_image;
    cfg.defaults(LargestMemory3, 0, 20);
    env.ff.stall_percent = cfg.ff_stall_percent;
    gen.jitter = cfg.jitter;
    apply_reset(8);
    check_features();
    table_image = code(cfg.code_file);
    if (!table_image.memory3()) env.fail($sformatf("%s has no H3 entry", cfg.code_file));
    env.bring_up(table_image, 1);

    // Send them back to back at the nominal rate, some ending on a perfect round
    $display("[tb] %0d: experiments of one to four rounds at the nominal rate", env.cycle);
    for (int pass = 0; pass < 2; pass++) begin
      for (int unsigned length = 1; length <= 4; length++) short_experiment(length, (length + pass) % 2 == 0);
    end
    stream_rounds();
    env.wait_swap_applied();
    check_bank_flags(1, 0, "the first swap");

    // Send each after the window has flushed empty
    $display("[tb] %0d: experiments of one to four rounds after idle gaps", env.cycle);
    for (int unsigned length = 1; length <= 4; length++) begin
      short_experiment(length, 1);
      gen.out[gen.out.size()-length].idle_before = WINDOW * FLUSH_INTERVAL + 400;
    end
    stream_rounds();

    // Let each first round arrive during the flush of the experiment before
    $display("[tb] %0d: experiments of one to four rounds arriving during a flush", env.cycle);
    for (int unsigned length = 4; length >= 1; length--) begin
      short_experiment(length, length != 3);
      gen.out[gen.out.size()-length].idle_before = (5 - length) * FLUSH_INTERVAL + $urandom_range(FLUSH_INTERVAL - 1);
    end
    stream_rounds();

    // Send them as fast as the block takes them
    $display("[tb] %0d: experiments of one to four rounds with a backlog", env.cycle);
    gen.asap = 1;
    env.enforce_acceptance = 0;
    env.enforce_latency = 0;
    for (int pass = 0; pass < 2; pass++) begin
      for (int unsigned length = 4; length >= 1; length--) short_experiment(length, (length + pass) % 2 == 1);
    end
    stream_rounds();
    gen.asap = 0;
    env.drain();
    env.finish_checks();
  endtask

  // Experiments broken off by a gap right behind a final round, so that the abort empties every
  // position between the marker and the older experiment. With the older final round at
  // positions 9 to 11, processor 2 has no layer in the slots that capture it.
  task abort_behind_final();
    start_on_code(LargestMemory3);
    for (int pass = 0; pass < 2; pass++) begin
      $display("[tb] %0d: aborted experiments of 1 to %0d rounds behind a final round%s", env.cycle, WINDOW - 1,
               pass == 1 ? ", as a backlog" : " at the nominal rate");
      if (pass == 1) begin
        gen.asap = 1;
        env.enforce_acceptance = 0;
        env.enforce_latency = 0;
      end
      for (int unsigned opened = 1; opened < WINDOW; opened++) begin
        gen.experiment_rounds(4);
        gen.open_rounds(opened);
        void'(gen.error_round(ROUND_GAP));
      end
      stream_rounds();
    end
    gen.asap = 0;
    gen.experiment_rounds(6);
    stream_rounds();
    env.drain();
    env.finish_checks();
  endtask

  // Swaps between memory-2 and memory-3 banks, back to back, with the next experiment held at
  // the head of the round queue until the old one has left the window
  task bank_swaps();
    cq_code_table tables[2];
    string memory2_path = LargestCode;
    int unsigned swaps = 6;
    bit accepted;
    bit [31:0] status;
    cfg.defaults(LargestMemory3, 0, 20);
    if (cfg.code2_file != "") memory2_path = cfg.code2_file;
    void'($value$plusargs("swaps=%d", swaps));
    env.ff.stall_percent = cfg.ff_stall_percent;
    gen.jitter = cfg.jitter;
    tables[0] = code(memory2_path);
    tables[1] = code(cfg.code_file);
    if (tables[0].memory3() || !tables[1].memory3()) begin
      env.fail($sformatf("%s must be a memory-2 table and %s a memory-3 table", memory2_path, cfg.code_file));
    end

    // Report the latency only, because a swap waits for the window to empty
    env.enforce_latency = 0;
    apply_reset(8);
    check_features();
    env.bring_up(tables[0], 1);
    gen.experiment_rounds(5);
    stream_rounds();
    env.wait_swap_applied();
    check_bank_flags(0, 0, "the swap to the memory-2 bank after reset");

    for (int unsigned swap = 0; swap < swaps; swap++) begin
      int unsigned next = (swap + 1) % 2;
      bit backlog = (swap % 3) == 2;
      $display("[tb] %0d: experiment on the memory-%0d bank, then back to back into a swap to the memory-%0d bank%s",
               env.cycle, next == 1 ? 2 : 3, next == 1 ? 3 : 2, backlog ? ", as a backlog" : "");
      gen.asap = backlog;
      if (backlog) env.enforce_acceptance = 0;

      // Load the other bank while an experiment runs, then end it and request the swap
      gen.open_rounds($urandom_range(8, 2));
      stream_rounds();
      env.load_table(tables[next]);
      void'(gen.next(0, 1));
      stream_rounds();
      env.request_swap(1, accepted);

      // Queue the next experiment at once, so that its first round waits for the swap
      gen.asap = 1;
      gen.experiment_rounds($urandom_range(7, 3));
      env.send_all();
      env.watchdog_on = 1;
      env.read(REG_STATUS, status);
      if (!status[0]) env.fail($sformatf("STATUS %h shows no pending swap while the old experiment flushes", status));
      if (status[StatusActiveMemory3] !== tables[1-next].memory3() ||
          status[StatusShadowMemory3] !== tables[next].memory3()) begin
        env.fail($sformatf("STATUS %h with the swap pending does not give the flags of both banks", status));
      end
      env.axis.wait_done();
      gen.asap = 0;
      env.enforce_acceptance = 1;
      env.wait_swap_applied();
      check_bank_flags(next == 1, next == 0, $sformatf("swap %0d", swap + 1));
    end

    // Swap to the memory-2 table once more where the last swap left the memory-3 flag in bit 6,
    // so that the refused memory-3 check below meets a clear shadow flag
    if (swaps % 2 == 0) begin
      $display("[tb] %0d: swap from the memory-2 bank to the memory-2 bank to clear the shadow flag", env.cycle);
      env.load_table(tables[0]);
      env.request_swap(1, accepted);
      env.enforce_acceptance = 0;
      gen.experiment_rounds($urandom_range(7, 3));
      stream_rounds();
      env.enforce_acceptance = 1;
      env.wait_swap_applied();
      check_bank_flags(0, 0, "the swap between memory-2 banks");
    end

    // Check that a shadow write and a refused check leave the shadow flag clear
    begin
      bit active_flag = swaps % 2 == 1;
      cq_code_table broken = tables[1].copy("memory-3 table with two H3 entries on one column block");
      broken.circ_word[SIDE_Z][0][0][9:4] = {2'd3, 4'd1};
      broken.circ_word[SIDE_Z][0][1][9:4] = {2'd3, 4'd1};
      $display("[tb] %0d: refused memory-3 table over a memory-2 shadow bank", env.cycle);
      env.load_table(broken);
      env.request_swap(0, accepted);
      env.write(REG_ERR_STATUS, 32'hFFFF_FFFF);
      check_bank_flags(active_flag, 0, "a refused memory-3 table");
    end
    gen.experiment_rounds(6);
    stream_rounds();
    env.drain();
    env.finish_checks();
  endtask

  // Wait for a count of shifts and return the tick of the last of them
  task wait_shift(longint count, output longint shift_tick);
    while (shifts_seen < count) @(negedge env.probe.clk);
    shift_tick = shift_ticks[count-1];
  endtask

  // Queue a long experiment behind an empty window, so that every shift follows its barrier
  // and the captures of the retiring round come after the shift. With closed the experiment
  // ends on a final round.
  task fill_window(int unsigned rounds, output longint base, input bit closed = 0);
    env.drain();
    wait_no_shift(2);
    base = shifts_seen;
    gen.asap = 1;
    if (closed) gen.experiment_rounds(rounds);
    else gen.open_rounds(rounds);
    gen.asap = 0;
    env.send_and_wait();
  endtask

  // Measure the slot before the target shift, and the captures and the walk after it, once
  // without a cut
  task reference_pass(int unsigned fill, int unsigned target, output longint lead);
    longint base;
    longint shift_tick;
    longint next_shift;
    fill_window(fill, base);
    wait_shift(base + target, shift_tick);
    lead = shift_tick - shift_ticks[base+target-2];
    wait_shift(base + target + 1, next_shift);
    capture_offset = -1;
    walk_end = -1;
    foreach (drain_ticks[i]) begin
      if (capture_offset < 0 && drain_ticks[i] > shift_tick && drain_ticks[i] < next_shift) begin
        capture_offset = drain_ticks[i] - shift_tick;
      end
    end
    foreach (fold_ticks[i]) begin
      if (fold_ticks[i] > shift_tick && fold_ticks[i] < next_shift) walk_end = fold_ticks[i] - shift_tick;
    end
    $display("[tb] %0d: shift %0d of the experiment at tick %0d, %0d cycles after shift %0d, next at +%0d, drain pulses at +%0d, last fold at +%0d",
             env.cycle, target, shift_tick, lead, target - 1, next_shift - shift_tick, capture_offset, walk_end);
    if (capture_offset < 0) env.fail("no drain pulse between the shift and the next, so no capture comes late");
    if (walk_end < 0) env.fail("no fold between the shift and the next");
    void'(gen.next(0, 1));
    stream_rounds();
    env.drain();
  endtask

  // Soft clear or rst_n at every cycle from a shift to past the end of the late captures' walk,
  // each followed by a beat and an APB access in the first cycle after it
  task cut_sweep(bit with_reset);
    cq_code_table table_image;
    int unsigned first = 0;
    int unsigned last = 60;
    int unsigned step = 1;
    int unsigned fill = 14;
    int unsigned target = WINDOW + 1;
    int unsigned cuts = 0;
    longint lead;
    void'($value$plusargs("sweep_first=%d", first));
    void'($value$plusargs("sweep_last=%d", last));
    void'($value$plusargs("sweep_step=%d", step));
    void'($value$plusargs("fill=%d", fill));
    void'($value$plusargs("sweep_shift=%d", target));
    sweep_setup(fill, target, table_image);

    reference_pass(fill, target, lead);
    if (walk_end >= 0 && longint'(last) < walk_end + 2) last = walk_end + 2;
    $display("[tb] %0d: %s from %0d to %0d cycles after shift %0d, in steps of %0d", env.cycle,
             with_reset ? "rst_n" : "soft clear", first, last, target, step);

    for (int unsigned offset = first; offset <= last; offset += step) begin
      longint base;
      longint shift_tick;
      fill_window(fill, base);
      free_register_port();
      wait_shift(base + target, shift_tick);
      if (tick - shift_tick > longint'(offset)) begin
        env.fail($sformatf("shift %0d came %0d cycles before the sweep could place a cut %0d cycles after it", target,
                           tick - shift_tick, offset));
      end
      while (tick - shift_tick < longint'(offset)) @(negedge env.probe.clk);
      if (with_reset) reset_at(offset, table_image);
      else clear_at(offset, shift_tick);
      cuts++;
    end

    finish_sweep($sformatf("sweep done, %0d cuts, clean experiments follow", cuts));
  endtask

  // Settings of the sweeps, which check the ring and do not hold arrivals to their limits
  function void sweep_config(string default_code);
    cfg.ring_checks = 1;
    cfg.defaults(default_code, 0, 20);
    env.ff.stall_percent = cfg.ff_stall_percent;
    gen.jitter = cfg.jitter;
    env.enforce_acceptance = 0;
    env.enforce_latency = 0;
  endfunction

  // Bring up a memory-3 table for a sweep around one shift of a long experiment
  task sweep_setup(int unsigned fill, int unsigned target, output cq_code_table table_image);
    sweep_config(LargestMemory3);
    table_image = code(cfg.code_file);
    if (!table_image.memory3()) env.fail($sformatf("%s has no H3 entry", cfg.code_file));
    if (fill <= target) env.fail($sformatf("a fill of %0d rounds never reaches shift %0d", fill, target));
    apply_reset(8);
    env.bring_up(table_image, 1);
  endtask

  // Wait for the clear, then check the counter and start again in the first cycle after it
  task settle_after_clear();
    if (env.clear_requested) @(env.clear_done);
    check_commit_counter();
    next_experiment();
  endtask

  // Give the host the port back and end on clean experiments
  task finish_sweep(string summary);
    $display("[tb] %0d: %s", env.cycle, summary);
    env.host_enabled = 1;
    gen.experiment_rounds(10);
    stream_rounds();
    env.drain();
    env.finish_checks();
  endtask

  // Where a cut falls against the captures and the walk of the pass without a cut
  function string cut_point(longint offset);
    if (offset < capture_offset) return "before the late captures";
    if (offset <= walk_end) return "during the captures' walk";
    return "after the walk";
  endfunction

  task clear_at(int unsigned offset, longint shift_tick);
    longint written;
    env.request_clear(1);
    written = tick - shift_tick;
    $display("[tb] %0d: soft clear started %0d cycles after the shift and written at +%0d, %s", env.cycle, offset,
             written, cut_point(offset));
    settle_after_clear();
  endtask

  task reset_at(int unsigned offset, cq_code_table table_image);
    bit accepted;
    env.watchdog_on = 0;
    apply_reset(5);
    $display("[tb] %0d: rst_n asserted %0d cycles after the shift, %s", env.cycle, offset, cut_point(offset));

    // Send a beat and an APB write in the first cycle after the synchronized release
    gen.experiment_rounds(3);
    access_after_release();
    stream_rounds();

    // Reload the memory-3 bank, which the next first round takes
    env.setup_ring();
    env.host_enabled = 1;
    env.load_table(table_image);
    env.request_swap(1, accepted);
  endtask
endclass
