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

  task common_start(int unsigned ring_log2, bit [AXI_ADDR_W-1:0] ring_base);
    cfg.defaults(LargestCode, 0, 50);
    env.ff.stall_percent = cfg.ff_stall_percent;
    gen.jitter = cfg.jitter;
    axi.setup_log2 = ring_log2;
    axi.setup_base = ring_base;
    apply_reset(8);
    env.bring_up(code(cfg.code_file), 1);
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
    gen.experiment_rounds(10);
    stream_rounds();
    env.drain();
    env.finish_checks();
  endtask

  task error_case(int unsigned position, bit [1:0] response);
    bit [31:0] value;
    longint tail_at_error;
    int unsigned dropped_before = axi.expected_dropped;
    $display("[tb] %0d: %s on burst %0d of four in flight", env.cycle, response == RespSlverr ? "SLVERR" : "DECERR",
             position);

    // Hold four bursts, answer up to the failing one, and keep the rest owed
    axi.hold_responses = 1;
    gen.experiment_rounds(16);
    env.send_all();
    wait_until_flight(4, 1);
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

  // Soft clear in mid-burst, with a stalled transfer, while flushing, with an error set, and in a round
  task ring_clear();
    bit [31:0] value;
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
    soft_clear();
    env.read(REG_ERR_STATUS, value);
    if (!value[ERR_DMA_RESPONSE]) env.fail("the soft clear cleared ERR_STATUS.DMA response error");
    next_experiment();
    env.write(REG_ERR_STATUS, 32'hFFFF_FFFF);
    env.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    gen.experiment_rounds(10);
    stream_rounds();
    env.drain();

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

  // Present the first beats of a round of the open experiment and stop
  task send_part_of_round(int unsigned beats);
    cq_round r = gen.next(0, 0);
    void'(gen.out.pop_back());
    for (int i = 0; i < beats; i++) begin
      @(negedge env.probe.clk);
      env.axis_vif.tvalid = 1;
      env.axis_vif.tdata = r.beats[i];
      env.axis_vif.tlast = r.lasts[i];
      do @(posedge env.probe.clk); while (env.axis_vif.tready !== 1'b1);
      env.on_beat(r, i, r.beats[i], r.lasts[i]);
    end
    @(negedge env.probe.clk);
    env.axis.idle();
  endtask

  // Request a clear and check it up to the first cycle after it
  task soft_clear();
    bit [31:0] status;
    bit ended = 0;
    longint start;

    // Keep the host off the register port, so that the first cycle after the clear is free
    env.host_enabled = 0;
    while (env.apb.locked) @(posedge env.probe.clk);
    start = env.cycle;
    env.write(REG_CTRL, {28'd0, 1'b1, 1'b0, env.fault_records, env.enable});
    env.read(REG_STATUS, status);
    if (!status[2] && env.clear_requested) env.fail("STATUS.clear busy is 0 while the clear runs");

    // A second request during the clear is ignored
    if (env.clear_requested) env.write(REG_CTRL, {28'd0, 1'b1, 1'b0, env.fault_records, env.enable});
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
    $display("[tb] %0d: soft clear took %0d cycles", env.cycle, env.cycle - start);
  endtask

  // First beat and register access in the first cycle after the clear, then a whole experiment
  task next_experiment();
    cq_round first;
    bit [31:0] value;
    gen.experiment_rounds(8);
    first = gen.out.pop_front();
    fork
      env.axis.send_now(first);
      begin
        @(posedge env.probe.clk);
        if (env.axis_vif.tready !== 1'b1) env.fail("s_axis_tready is low in the first cycle after the clear");
      end
      env.write(REG_IRQ_ENABLE, 32'h1, 0, 1);
    join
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
    for (int n = 0; n < 3; n++) begin
      $display("[tb] %0d: rst_n with W beats owed", env.cycle);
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
      env.host_enabled = 0;
      while (env.apb.locked) @(posedge env.probe.clk);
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
      foreach (env.shift_cycles[i]) begin
        if (entry < 0 && env.shift_cycles[i] >= final_round.accept_cycle) entry = env.shift_cycles[i];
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
