// Record ring, write error, soft clear and reset tests

class cq_ring_tests extends cq_tests;
  cq_axi_memory axi;
  cq_ring_host host;
  bit vary_bus_on = 1;
  cq_stat end_record_latency;

  localparam bit [1:0] RespSlverr = 2'b10;
  localparam bit [1:0] RespDecerr = 2'b11;
  localparam int unsigned FlushLimit = 12 * FLUSH_INTERVAL;

  function new(cq_env env);
    super.new(env);
    axi = env.axi;
    host = env.host;
    end_record_latency = new("final round entry to the end record's write response", FlushLimit);
  endfunction

  task run_ring();
    $display("[tb] test %s", cfg.test);
    cfg.ring_checks = 1;
    env.axis.idle_max = cfg.beat_gap;
    env.start();
    if (cfg.port_level) begin
      env.need_internal($sformatf("test %s", cfg.test));
      env.finish();
    end
    fork
      vary_bus();
    join_none
    case (cfg.test)
      "ring_wrap": ring_wrap();
      "ring_full": ring_full();
      "ring_errors": ring_errors();
      "ring_clear": ring_clear();
      "ring_reset": ring_reset();
      "ring_flush_latency": ring_flush_latency();
      "ring_soak": ring_soak();
      "ring_clear_after_commit": ring_clear_after_commit();
      default: env.fail($sformatf("unknown test %s", cfg.test));
    endcase
    env.finish();
  endtask

  // Redraw the bus backpressure every few thousand cycles
  task vary_bus();
    forever begin
      wait_cycles($urandom_range(5000, 1500));
      if (!vary_bus_on) continue;
      axi.ready_percent = $urandom_range(100, 50);
      axi.response_delay = $urandom_range(300);
      if (cfg.verbose > 0) begin
        $display("[tb] %0d: bus ready %0d %%, responses delayed up to %0d cycles", env.cycle, axi.ready_percent,
                 axi.response_delay);
      end
    end
  endtask

  task common_start(int unsigned ring_log2, bit [AXI_ADDR_W-1:0] ring_base, int unsigned rounds = 0);
    axi.setup_log2 = ring_log2;
    axi.setup_base = ring_base;
    start_on_code(LargestCode, rounds, 50);
  endtask

  // Wait for a condition of the bus model, failing after a bound
  task wait_until_flight(int unsigned bursts, bit all_beats, int unsigned bound = 40000);
    longint start = env.cycle;
    while (axi.flight.size() < bursts || (all_beats && axi.beats_owed() != 0)) begin
      @(negedge env.probe.clk);
      env.progress();
      if (env.cycle - start > bound) begin
        env.fail($sformatf("%0d bursts never in flight (%0d seen)", bursts, axi.flight.size()));
        return;
      end
    end
  endtask

  task wait_for_error(int unsigned bound = 20000);
    longint start = env.cycle;
    while (!axi.dma_error) begin
      @(negedge env.probe.clk);
      if (env.cycle - start > bound) begin
        env.fail("the planned error response never came");
        return;
      end
    end
  endtask

  task check_status_bit(int unsigned bit_index, bit expected, string name);
    bit [31:0] status;
    env.read(REG_STATUS, status);
    if (status[bit_index] !== expected) env.fail($sformatf("STATUS.%s reads %b, expected %b", name, status[bit_index],
                                                           expected));
  endtask

  // Ring wrap at three sizes, each placed so that bursts meet a 4 KiB boundary mid-ring
  task ring_wrap();
    int unsigned sizes[3] = '{2, 5, 8};
    int unsigned before_page[3] = '{2, 5, 3};
    bit [AXI_ADDR_W-1:0] base;
    common_start(sizes[0], 40'h3C_1234_1000 - RECORD_BYTES * before_page[0]);
    env.enforce_acceptance = 0;
    env.enforce_latency = 0;
    for (int i = 0; i < 3; i++) begin
      int unsigned splits = axi.split_bursts;
      int unsigned wraps = axi.wraps;
      int unsigned rounds = (1 << sizes[i]) / 2 + 12;
      base = 40'h3C_1234_1000 + 40'h1000 * i - RECORD_BYTES * before_page[i];
      if (i != 0) begin
        check_status_bit(4, 1, "ring idle");
        axi.setup_base = base;
        axi.setup_log2 = sizes[i];
        env.setup_ring();
      end
      $display("[tb] %0d: ring of %0d records at %h, %0d records before the 4 KiB boundary, %0d rounds", env.cycle,
               1 << sizes[i], base, before_page[i], rounds);

      // Let the host write RING_HEAD in the cycles that responses move the tail
      if (i == 1) begin
        axi.respond_with_head_write = 1;
        host.write_unchanged = 1;
        host.period = 120;
      end
      random_experiments(rounds, 6, 30);
      stream_rounds();
      env.drain();
      if (i == 1) begin
        axi.respond_with_head_write = 0;
        host.write_unchanged = 0;
        host.period = cfg.host_period;
        $display("[tb] %0d RING_HEAD writes met a tail advance", axi.coincident_head_writes);
        if (axi.coincident_head_writes == 0) env.fail("no RING_HEAD write met a tail advance");
      end
      $display("[tb] %0d: %0d bursts split at the boundary, %0d reached the ring end", env.cycle,
               axi.split_bursts - splits, axi.wraps - wraps);
      if (axi.split_bursts == splits) env.fail("no burst was split at the 4 KiB boundary");
      if (axi.wraps - wraps < 2) env.fail("the ring did not wrap twice");
    end

    // Ring settings that must be refused
    $display("[tb] %0d: ring settings out of range and while bursts are in flight", env.cycle);
    env.write(REG_RING_SIZE, 1, 1);
    env.write(REG_RING_SIZE, 21, 1);
    axi.hold_responses = 1;
    gen.experiment_rounds(16);
    env.send_all();
    wait_until_flight(1, 0);
    check_status_bit(4, 0, "ring idle");
    env.write(REG_RING_SIZE, 6, 1);
    env.write(REG_RING_BASE_LO, 32'h0000_4000, 1);
    env.write(REG_RING_BASE_HI, 32'h0000_0001, 1);
    axi.hold_responses = 0;
    env.drain();
    check_status_bit(4, 1, "ring idle");

    // Rewrite RING_SIZE back to back while the first record of a flushed commit arrives
    $display("[tb] %0d: ring settings written around the first record after an idle ring", env.cycle);
    vary_bus_on = 0;
    axi.ready_percent = 100;
    axi.response_delay = 4;
    env.host_enabled = 0;
    axi.abandon_allowed = 1;
    for (int n = 0; n < 8; n++) begin
      longint seen;
      bit [31:0] rdata;
      bit error;
      gen.experiment_rounds(13);
      stream_rounds();
      seen = env.last_commit_cycle;

      // Read every record and set the ring up again between two flush commits
      while (env.last_commit_cycle == seen) @(posedge env.probe.clk);
      while (!axi.settled() || axi.exposed.size() != 0) begin
        wait_cycles(10);
        if (axi.exposed.size() != 0) host.poll();
      end
      env.setup_ring();
      seen = env.last_commit_cycle;
      while (env.last_commit_cycle == seen) @(posedge env.probe.clk);
      wait_cycles(n);
      repeat (12) env.apb.access(1, REG_RING_SIZE, axi.setup_log2, rdata, error);
      env.write(REG_RING_HEAD, 0);
      env.drain();
    end
    env.host_enabled = 1;
    axi.abandon_allowed = 0;
    vary_bus_on = 1;
    $display("[tb] %0d records left unread by the settings writes", axi.abandoned_records);
    $display("[tb] %0d settings writes were taken in the cycle that a record arrived", env.settings_taken_with_record);
    env.drain();
    env.finish_checks();
  endtask

  // A full ring with a slow host stops the chain, loses nothing and resumes
  task ring_full();
    int unsigned held_beats = 0;
    bit counting = 1;
    common_start(2, 40'h00_0040_0000);
    env.enforce_acceptance = 0;
    env.enforce_latency = 0;
    host.period = 4000;
    host.most_per_read = 1;
    fork
      while (counting) begin
        @(posedge env.probe.clk);
        if (env.axis_vif.tvalid === 1'b1 && env.axis_vif.tready === 1'b0) held_beats++;
      end
    join_none
    $display("[tb] %0d: ring of 4 records, host takes one record every 4000 cycles", env.cycle);
    random_experiments(36, 8, 20);
    env.send_all();
    env.watchdog_on = 1;
    wait_cycles(200000);
    $display("[tb] %0d: %0d stream cycles held by tready, %0d of %0d rounds sent, largest unread %0d",
             env.cycle, held_beats, env.axis.sent, 36, host.largest_unread);
    if (held_beats == 0) env.fail("the chain never stopped for the full ring");
    if (host.largest_unread > 3) env.fail($sformatf("%0d records unread in a ring of 4", host.largest_unread));

    // Free the ring; the chain must resume
    $display("[tb] %0d: host reads at full speed", env.cycle);
    host.period = 200;
    host.most_per_read = 0;
    env.axis.wait_done();
    env.drain();
    counting = 0;

    // Fill the ring with the host stopped, then clear with records held and the chain stopped
    $display("[tb] %0d: soft clear with the ring full and the chain stopped", env.cycle);
    host.enabled = 0;
    gen.open_rounds(30);
    env.send_all();
    wait_cycles(14 * 480);
    while (env.axis.pending.size() != 0) @(posedge env.probe.clk);
    env.axis.wait_done();
    wait_cycles(2000);
    soft_clear();
    host.enabled = 1;
    host.period = 300;
    next_experiment();
    if (axi.full_ring_waits == 0) env.fail("no burst was cut at the host's head");
    env.finish_checks();
  endtask

  // SLVERR and DECERR on the first, a middle and the last of four bursts in flight
  task ring_errors();
    int unsigned positions[3] = '{0, 1, 3};
    vary_bus_on = 0;
    axi.ready_percent = 60;
    common_start(12, 40'h00_0080_0F00);
    env.enforce_acceptance = 0;
    env.enforce_latency = 0;
    env.write(REG_IRQ_ENABLE, 32'h1);
    gen.experiment_rounds(14);
    stream_rounds();
    for (int n = 0; n < 6; n++) begin
      error_case(positions[n%3], (n < 3) ? RespSlverr : RespDecerr);
    end
    error_case(0, RespSlverr, 1);
    clear_meets_failure(0);
    clear_meets_failure(1);
    gen.experiment_rounds(10);
    stream_rounds();
    env.drain();
    env.finish_checks();
  endtask

  task error_case(int unsigned position, bit [1:0] response, bit hold_last_address = 0);
    bit [31:0] value;
    longint tail_at_error;
    int unsigned dropped_before = axi.expected_dropped;
    $display("[tb] %0d: %s on burst %0d of four in flight%s", env.cycle,
             response == RespSlverr ? "SLVERR" : "DECERR", position,
             hold_last_address ? ", the fourth address not yet accepted" : "");

    // Hold four bursts, answer up to the failing one, and keep the rest owed
    axi.hold_responses = 1;
    gen.experiment_rounds(16);
    env.send_all();
    // Drop awready once three addresses are taken, so that the fourth stays presented
    if (hold_last_address) begin
      longint start = env.cycle;
      while (axi.flight.size() < 3 || axi.presented != null) begin
        @(posedge env.probe.clk);
        if (env.cycle - start > 40000) break;
      end
      axi.hold_address = 1;
    end
    wait_until_flight(4, 1);
    if (hold_last_address && axi.presented == null) env.fail("the fourth address was taken while awready was low");
    if (axi.flight.size() <= position) return;
    axi.planned_response[axi.flight[position].number] = response;
    axi.response_credit = position + 1;
    axi.hold_responses = 0;
    wait_for_error();
    tail_at_error = axi.tail_count;
    wait_cycles(20);

    // Check the error bits, the interrupt and the frozen tail
    env.read(REG_ERR_STATUS, value);
    if (!value[ERR_DMA_RESPONSE] || !value[ERR_RECORDS_DROPPED]) begin
      env.fail($sformatf("ERR_STATUS %h after an error response", value));
    end
    env.read(REG_IRQ_STATUS, value);
    if (!value[0]) env.fail("IRQ_STATUS.error is 0 after an error response");
    if (env.probe.irq !== 1'b1) env.fail("irq is low after an error response");
    host.poll();
    if (axi.tail_count != tail_at_error) env.fail("the tail moved after the error");

    // Clear the error while the later answers are still owed; nothing may issue until they come
    $display("[tb] %0d: error cleared with %0d answers owed", env.cycle, axi.stale_left);
    env.write(REG_ERR_STATUS, 32'(1) << ERR_DMA_RESPONSE);
    wait_cycles(1500);
    host.poll();
    axi.hold_address = 0;
    axi.response_credit = -1;
    while (axi.restart_wait) @(negedge env.probe.clk);
    env.write(REG_ERR_STATUS, 32'(1) << ERR_RECORDS_DROPPED);
    env.write(REG_IRQ_STATUS, 32'h1);
    wait_cycles(2);
    if (env.probe.irq !== 1'b0) env.fail("irq stays high after the error bits are cleared");
    env.axis.wait_done();
    env.drain();
    $display("[tb] %0d: %0d records dropped by this error", env.cycle, axi.expected_dropped - dropped_before);
    axi.planned_response.delete();
  endtask

  // An ERR_STATUS write that completes with a failing answer, or one cycle after it
  task clear_meets_failure(int unsigned cycles_after);
    bit [31:0] value;
    int unsigned access_cycles;
    time start;
    $display("[tb] %0d: error clear completing %0d cycles after a failing answer", env.cycle, cycles_after);
    free_register_port();

    // Time a write of ERR_STATUS from its setup cycle to its completion
    @(negedge env.probe.clk);
    start = $time;
    env.write(REG_ERR_STATUS, 32'h0, 0, 1);
    access_cycles = (env.last_apb_time - start + axi.period - 1) / axi.period;

    axi.hold_responses = 1;
    gen.experiment_rounds(16);
    env.send_all();
    wait_until_flight(4, 1);
    if (axi.flight.size() < 4) return;
    axi.planned_response[axi.flight[0].number] = RespSlverr;
    if (cycles_after == 0) begin
      // The first answer fails, and the second fails as the clear completes
      axi.planned_response[axi.flight[1].number] = RespDecerr;
      axi.response_credit = 1;
      axi.hold_responses = 0;
      wait_for_error();
      wait_cycles(10);
    end

    // Hold the next answer for the cycle that puts it the given number of cycles before completion
    axi.respond_time = 1;
    axi.response_credit = 1;
    axi.hold_responses = 0;
    @(negedge env.probe.clk);
    axi.respond_time = $time + axi.period * (access_cycles - 1 - cycles_after);
    env.write(REG_ERR_STATUS, 32'(1) << ERR_DMA_RESPONSE, 0, 1);
    axi.respond_time = 0;
    wait_cycles(4);
    if (env.last_apb_time - axi.last_error_time != axi.period * cycles_after) begin
      env.fail($sformatf("test timing: the clear completed %0t after the failing answer", env.last_apb_time -
                                                                                          axi.last_error_time));
    end
    if (!axi.dma_error) env.fail("the failing answer did not meet the clear");
    env.read(REG_ERR_STATUS, value);
    if (!value[ERR_DMA_RESPONSE]) env.fail("ERR_STATUS.DMA response error is 0 after a failing answer met its clear");

    // Stay in the error state for a while, then clear it once every answer is in
    env.host_enabled = 1;
    wait_cycles(1000);
    axi.response_credit = -1;
    while (axi.stale_left != 0) @(negedge env.probe.clk);
    env.write(REG_ERR_STATUS, 32'hFFFF_FFFF);
    env.write(REG_IRQ_STATUS, 32'h1);
    env.axis.wait_done();
    env.drain();
    axi.planned_response.delete();
  endtask

  // Soft clear in mid-burst, with a stalled transfer, while flushing, with an error set, and in a round
  task ring_clear();
    common_start(12, 40'h01_0000_0000);
    env.enforce_acceptance = 0;
    env.enforce_latency = 0;

    $display("[tb] %0d: soft clear with W beats owed and responses outstanding", env.cycle);
    axi.hold_responses = 1;
    gen.open_rounds(18);
    env.send_all();
    wait_until_flight(1, 1);
    axi.hold_data = 1;
    while (axi.beats_owed() == 0 && env.axis.pending.size() != 0) @(negedge env.probe.clk);
    env.axis.wait_done();
    if (axi.beats_owed() == 0) env.fail("no W beat owed at the clear");
    fork
      begin
        wait_cycles(600);
        axi.hold_data = 0;
        wait_cycles(600);
        axi.hold_responses = 0;
      end
    join_none
    soft_clear();
    next_experiment();

    $display("[tb] %0d: soft clear with a feed-forward transfer stalled", env.cycle);
    env.ff.hold = 1;
    gen.open_rounds(20);
    stream_rounds();
    wait_cycles(2000);
    if (env.ff_vif.valid !== 1'b1) env.fail("no feed-forward transfer presented before the clear");
    soft_clear();
    if (env.ff_vif.valid !== 1'b1) env.fail("the presented feed-forward transfer left during the clear");
    wait_cycles(300);
    env.ff.hold = 0;
    next_experiment();

    $display("[tb] %0d: soft clear while the window flushes", env.cycle);
    gen.experiment_rounds(8);
    stream_rounds();
    wait_cycles(4 * FLUSH_INTERVAL + $urandom_range(200));
    soft_clear();
    next_experiment();

    $display("[tb] %0d: soft clear while a response error is set", env.cycle);
    axi.planned_response[axi.bursts+1] = RespSlverr;
    gen.open_rounds(20);
    stream_rounds();
    wait_for_error();
    clear_keeping_error();

    $display("[tb] %0d: soft clear while a failed group still owes answers", env.cycle);
    axi.hold_responses = 1;
    gen.open_rounds(18);
    env.send_all();
    wait_until_flight(4, 1);
    if (axi.flight.size() == DMA_MAX_BURSTS) axi.planned_response[axi.flight[0].number] = RespDecerr;
    axi.response_credit = 1;
    axi.hold_responses = 0;
    wait_for_error();
    env.axis.wait_done();
    fork
      begin
        wait_cycles(700);
        axi.response_credit = -1;
      end
    join_none
    clear_keeping_error();

    $display("[tb] %0d: soft clear with a round partly received", env.cycle);
    gen.open_rounds(16);
    stream_rounds();
    send_part_of_round(2);
    soft_clear();
    next_experiment();

    $display("[tb] %0d: %0d soft clears", env.cycle, env.clears);
    env.drain();
    env.finish_checks();
  endtask

  // Soft clear 0 to 300 cycles after the frame unit takes a commit, while the window flushes
  task ring_clear_after_commit();
    int unsigned delays[8] = '{0, 8, 16, 24, 100, 200, 280, 300};
    common_start(12, 40'h00_0300_0000);
    env.enforce_acceptance = 0;
    env.enforce_latency = 0;
    for (int n = 0; n < 8; n++) begin
      longint seen;
      gen.experiment_rounds(16);
      stream_rounds();
      wait_cycles($urandom_range(3 * FLUSH_INTERVAL));
      seen = env.last_commit_cycle;
      while (env.last_commit_cycle == seen) @(posedge env.probe.clk);
      wait_cycles(delays[n]);
      $display("[tb] %0d: soft clear %0d cycles after a commit was taken", env.cycle, env.cycle - env.last_commit_cycle);
      soft_clear();
      next_experiment();
    end
    env.finish_checks();
  endtask

  // Clear with a response error set, which the clear keeps, then clear the error and decode again
  task clear_keeping_error();
    bit [31:0] value;
    soft_clear();
    env.read(REG_ERR_STATUS, value);
    if (!value[ERR_DMA_RESPONSE]) env.fail("the soft clear cleared ERR_STATUS.DMA response error");
    next_experiment();
    env.write(REG_ERR_STATUS, 32'hFFFF_FFFF);
    env.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    gen.experiment_rounds(10);
    stream_rounds();
    env.drain();
  endtask

  // Present the first beats of a round of the open experiment and stop
  task send_part_of_round(int unsigned beats);
    cq_round r = gen.next(0, 0);
    void'(gen.out.pop_back());
    env.axis.send_beats(r, beats);
  endtask

  // Request a clear and check it up to the first cycle after it
  task soft_clear();
    bit [31:0] status;
    bit ended = 0;
    longint start;

    // Keep the host off the register port, so that the first cycle after the clear is free
    free_register_port();
    start = env.cycle;
    env.request_clear();
    env.read(REG_STATUS, status);
    if (!status[2] && env.clear_requested) env.fail("STATUS.clear busy is 0 while the clear runs");

    // A second request during the clear is ignored
    if (env.clear_requested) env.request_clear();
    fork
      begin
        wait_cycles(60000);
        if (!ended) begin
          env.fail("the soft clear never ends");
          env.report_outstanding();
          env.finish();
        end
      end
    join_none
    if (env.clear_requested) @(env.clear_done);
    ended = 1;
    $display("[tb] %0d: soft clear took %0d cycles, emptied in cycle %0d, last commit taken in cycle %0d", env.cycle,
             env.cycle - start, env.flush_cycle, env.last_commit_cycle);
    check_commit_counter();
  endtask

  // The commits counter after a clear counts exactly the results that the frame unit took
  task check_commit_counter(int unsigned settle = 4);
    bit [31:0] value;
    wait_cycles(settle);
    env.read(16'(REG_COUNTER_BASE + 4), value);
    if (value != env.model.rounds_committed) begin
      env.fail($sformatf("after the clear the rounds committed counter is %0d, the frame unit took %0d", value,
                         env.model.rounds_committed));
    end
  endtask

  // First beat and register access in the first cycle after the clear, then a whole experiment.
  // With read_counters the access reads the experiments aborted counter instead of writing, and
  // the rounds committed counter is read when the beat is in. A result is counted when the frame
  // unit takes it, so a marker that the clear withdrew is not.
  task next_experiment(bit read_counters = 0);
    cq_round first;
    bit [31:0] value;
    bit error;
    gen.experiment_rounds(8);
    first = gen.out.pop_front();
    fork
      env.axis.send_now(first);
      begin
        @(posedge env.probe.clk);
        if (env.axis_vif.tready !== 1'b1) env.fail("s_axis_tready is low in the first cycle after the clear");
      end
      begin
        if (read_counters) begin
          env.apb.access(0, 16'(REG_COUNTER_BASE + 12), 0, value, error, 1);
          if (error || value != env.model.experiments_aborted) begin
            env.fail($sformatf("experiments aborted counter %0d after the clear, the frame unit took %0d markers",
                               value, env.model.experiments_aborted));
          end
        end else begin
          env.write(REG_IRQ_ENABLE, 32'h1, 0, 1);
        end
      end
    join
    if (read_counters) check_commit_counter(0);
    env.host_enabled = 1;
    env.read(REG_STATUS, value);
    if (value[2]) env.fail("STATUS.clear busy is still set after the clear");
    stream_rounds();
    env.drain();
  endtask

  // rst_n with W beats owed, then a clean start
  task ring_reset();
    cq_code_table table_image;
    int unsigned resets_owed;
    common_start(12, 40'h00_0100_0FC0);
    table_image = code(cfg.code_file);
    env.enforce_acceptance = 0;
    env.enforce_latency = 0;
    for (int n = 0; n < 4; n++) begin
      $display("[tb] %0d: rst_n with W beats owed%s", env.cycle, (n == 3) ? " during a soft clear" : "");
      gen.experiment_rounds(24);
      env.send_all();
      env.watchdog_on = 1;
      axi.hold_responses = (n != 1);
      wait_until_flight(1, 0);
      axi.hold_data = 1;
      while (axi.beats_owed() == 0) begin
        @(negedge env.probe.clk);
        if (axi.flight.size() == DMA_MAX_BURSTS && axi.beats_owed() == 0) axi.hold_responses = 0;
      end
      wait_cycles($urandom_range(40, 2));
      free_register_port();
      if (n == 3) begin
        env.request_clear();
        wait_cycles($urandom_range(200, 20));
        if (!env.clear_requested) env.fail("the soft clear ended with W beats held");
      end
      $display("[tb] %0d: reset with %0d W beats and %0d responses owed", env.cycle, axi.beats_owed(),
               axi.responses_owed());
      env.watchdog_on = 0;
      resets_owed = axi.resets_with_beats_owed;
      apply_reset(5 + n);
      if (axi.resets_with_beats_owed == resets_owed) env.fail("no W beat was owed at the reset");
      axi.hold_data = 0;
      axi.hold_responses = 0;
      wait_cycles(3);
      env.host_enabled = 1;
      env.bring_up(table_image, 1);
      random_experiments(20, 4, 10);
      stream_rounds();
      env.drain();
    end
    env.finish_checks();
  endtask

  // Random errors, error clears, soft clears, host speeds and ring settings under traffic
  bit software_paused = 0;
  bit soak_running = 1;

  task ring_soak();
    int unsigned batch = 0;
    common_start(5, 40'h05_0000_0F80, 400);
    env.enforce_acceptance = 0;
    env.enforce_latency = 0;
    env.write(REG_IRQ_ENABLE, 32'h3);
    axi.error_permille = cfg.bus_error_permille;
    fork
      clear_errors_now_and_then();
    join_none
    for (int unsigned done = 0; done < cfg.rounds; batch++) begin
      int unsigned rounds = $urandom_range(40, 10);
      int unsigned choice = $urandom_range(99);
      host.period = $urandom_range(3000, 100);
      random_experiments(rounds, 3, 24, 10);
      env.send_all();
      env.watchdog_on = 1;
      env.axis.wait_done();
      done += rounds;
      $display("[tb] %0d: batch %0d, %0d of %0d rounds sent, host every %0d cycles, %0d errors so far", env.cycle,
               batch, done, cfg.rounds, host.period, env.errors);

      // Clear at once with the window full, or drain and set up a new ring, or go on
      if (choice < 35) begin
        wait_cycles($urandom_range(3000));
        software_paused = 1;
        soft_clear();
        next_experiment();
        software_paused = 0;
      end else if (choice < 50) begin
        software_paused = 1;
        clear_dma_error();
        env.drain();
        clear_dma_error();
        env.drain();
        axi.setup_log2 = $urandom_range(7, 2);
        axi.setup_base = 40'h05_0000_1000 * $urandom_range(15, 1) - RECORD_BYTES * $urandom_range(6);
        $display("[tb] %0d: new ring of %0d records at %h", env.cycle, 1 << axi.setup_log2, axi.setup_base);
        env.setup_ring();
        software_paused = 0;
      end
    end
    soak_running = 0;
    axi.error_permille = 0;
    software_paused = 1;
    clear_dma_error();
    env.drain();
    clear_dma_error();
    gen.experiment_rounds(6);
    stream_rounds();
    env.drain();
    $display("[tb] %0d soft clears, %0d error answers, %0d records dropped", env.clears, axi.error_responses,
             axi.expected_dropped);
    env.finish_checks();
  endtask

  task clear_dma_error();
    bit [31:0] value;
    env.read(REG_ERR_STATUS, value);
    if (value[ERR_DMA_RESPONSE] !== axi.dma_error) begin
      env.fail($sformatf("ERR_STATUS.DMA response error reads %b, expected %b", value[ERR_DMA_RESPONSE],
                         axi.dma_error));
    end
    env.write(REG_ERR_STATUS, value);
    env.write(REG_IRQ_STATUS, 32'h3);
  endtask

  // Software that clears the response error some time after it is seen
  task clear_errors_now_and_then();
    bit [31:0] value;
    while (soak_running) begin
      wait_cycles($urandom_range(6000, 500));
      if (software_paused || !soak_running) continue;
      env.read(REG_ERR_STATUS, value);
      if (software_paused || !value[ERR_DMA_RESPONSE]) continue;
      env.write(REG_ERR_STATUS, (32'(1) << ERR_DMA_RESPONSE) | (32'(1) << ERR_RECORDS_DROPPED));
      env.write(REG_IRQ_STATUS, 32'h1);
    end
  endtask

  // Use case 2: the end record's write response after a final round with idle input
  // The write ready signals are high half the time, and answers take the short default delay
  task ring_flush_latency();
    vary_bus_on = 0;
    axi.ready_percent = 50;
    axi.response_delay = cfg.response_delay;
    common_start(12, 40'h00_2000_0000);
    for (int n = 0; n < 5; n++) begin
      cq_round final_round;
      longint entry = -1;
      gen.experiment_rounds($urandom_range(10, 3));
      final_round = gen.out[gen.out.size()-1];
      stream_rounds();
      wait_cycles(FlushLimit + 3000);

      // Take the final round's entry as the shift that starts the run of flush shifts, each
      // FLUSH_INTERVAL after the one before. Rounds still queued when the final round's last beat
      // is accepted enter first, so the first shift after that beat is not always its entry. A
      // queued round whose shift happens to come FLUSH_INTERVAL before the final round's entry
      // is taken as the entry, which only lengthens the measured interval.
      begin
        int first_after = -1;
        int index;
        foreach (env.shift_cycles[i]) begin
          if (first_after < 0 && env.shift_cycles[i] >= final_round.accept_cycle) first_after = i;
        end
        if (first_after >= 0) begin
          index = env.shift_cycles.size() - 1;
          while (index > first_after &&
                 env.shift_cycles[index] - env.shift_cycles[index-1] == longint'(FLUSH_INTERVAL)) begin
            index--;
          end
          entry = env.shift_cycles[index];
        end
      end
      if (entry < 0) begin
        env.fail("no shift seen after the final round");
      end else if (!axi.end_response_cycle.exists(final_round.experiment)) begin
        env.fail($sformatf("the end record of experiment %0d was never answered", final_round.experiment));
      end else begin
        longint latency = axi.end_response_cycle[final_round.experiment] - entry;
        string shifts = "";
        foreach (env.shift_cycles[i]) begin
          if (env.shift_cycles[i] > entry) shifts = {shifts, $sformatf(" %0d", env.shift_cycles[i] - entry)};
        end
        end_record_latency.add(latency);
        $display("[tb] %0d: final round accepted at %0d, entered at %0d, flush shifts at%s", env.cycle,
                 final_round.accept_cycle, entry, shifts);
        $display("[tb] %0d: feed-forward at +%0d, end record at the DMA at +%0d, its address at +%0d, answered at +%0d (limit %0d)",
                 env.cycle, final_round.ff_cycle - entry, axi.end_port_cycle[final_round.experiment] - entry,
                 axi.end_address_cycle[final_round.experiment] - entry, latency, FlushLimit);
        if (latency > FlushLimit) env.fail($sformatf("end record answered %0d cycles after the final round entered",
                                                     latency));
      end
    end
    env.drain();
    $display("[tb] %s", end_record_latency.text());
    env.finish_checks();
  endtask
endclass
