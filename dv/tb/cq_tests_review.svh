// Memory-3 review cases

class cq_review_tests extends cq_mem3_tests;
  function new(cq_env env);
    super.new(env);
  endfunction

  task run_case();
    fork
      watch_commit_timing();
    join_none
    case (cfg.test)
      "review_clear_early": early_clear_sweep();
      "review_slot_bound": begin
        cfg.defaults(LargestMemory3, 60, 0);
        slot_review(code(cfg.code_file), 10, 30, 1, 1);
      end
      "review_clear_offered": offered_clear_sweep();
      "review_oldest_markers": oldest_alone_markers();
      "review_oldest_flush": oldest_alone_flush();
      "review_clear_owed": owed_clear_sweep();
      default: env.fail($sformatf("unknown test %s", cfg.test));
    endcase
  endtask

  // Start soft clears in the cycles around a shift whose retiring round is captured late. A
  // register write takes effect four cycles after it is driven, so each cut is planned from the
  // shift before the target, with that slot's length taken from a pass without a cut.
  task early_clear_sweep();
    cq_code_table table_image;
    int first = -6;
    int last = 1;
    int unsigned fill = 14;
    int unsigned target = WINDOW + 1;
    int unsigned cuts = 0;
    longint lead;
    void'($value$plusargs("early_first=%d", first));
    void'($value$plusargs("early_last=%d", last));
    void'($value$plusargs("fill=%d", fill));
    void'($value$plusargs("sweep_shift=%d", target));
    sweep_setup(fill, target, table_image);
    reference_pass(fill, target, lead);

    for (int start = first; start <= last; start++) begin
      longint base;
      longint previous_tick;
      longint planned;
      longint shifts_before;
      fill_window(fill, base);
      free_register_port();
      wait_shift(base + target - 1, previous_tick);
      planned = previous_tick + lead + start;
      if (tick > planned) env.fail($sformatf("shift %0d came too late to plan a cut at %0d", target - 1, start));
      while (tick < planned) @(negedge env.probe.clk);
      shifts_before = shifts_seen;
      clear_rise = -1;
      env.request_clear(1);
      report_cut(start, base + target, shifts_before);
      settle_after_clear();
      cuts++;
    end

    finish_sweep($sformatf("sweep done, %0d cuts, clean experiments follow", cuts));
  endtask

  // Report where the clear began against the target shift
  task report_cut(int start, longint target_count, longint shifts_before);
    for (int unsigned waited = 0; clear_rise < 0; waited++) begin
      if (waited == 100) begin
        env.fail("the soft clear write did not start a clear");
        return;
      end
      @(negedge env.probe.clk);
    end
    if (shifts_seen >= target_count) begin
      $display("[tb] %0d: write driven %0d cycles from the planned shift, clear active from %0d cycles after it",
               env.cycle, start, clear_rise - shift_ticks[target_count-1]);
    end else begin
      $display("[tb] %0d: write driven %0d cycles from the planned shift, clear active first, the shift held (%0d shifts)",
               env.cycle, start, shifts_seen - shifts_before);
    end
  endtask

  // Commit results offered and not yet taken, on a clock of this watcher's own
  longint offer_clock = 0;
  longint offer_start = -1;
  int unsigned offer_run = 0;
  int unsigned offer_last_length = 0;
  int unsigned offer_longest = 0;
  int unsigned offers = 0;
  longint offer_clear_rise = -1;
  longint offer_flush = -1;
  int unsigned offer_at_rise = 0;
  int unsigned taken_in_clear = 0;
  int unsigned offered_after_flush = 0;

  task watch_offer();
    bit active_q = 0;
    bit flushed = 0;
    forever begin
      bit offered;
      bit active;
      @(posedge env.probe.clk);
      offer_clock++;
      if (env.probe.rst_n !== 1'b1) begin
        offer_run = 0;
        active_q = 0;
        flushed = 0;
        continue;
      end
      offered = env.probe.commit_valid === 1'b1 && env.probe.commit_ready !== 1'b1;
      active = env.probe.clear_active === 1'b1;

      // Follow the offer and the clear
      if (offered) begin
        if (offer_run == 0) begin
          offer_start = offer_clock;
          offers++;
        end
        offer_run++;
        if (offer_run > offer_longest) offer_longest = offer_run;
      end else begin
        if (offer_run != 0) offer_last_length = offer_run;
        offer_run = 0;
      end
      if (active && !active_q) begin
        offer_clear_rise = offer_clock;
        offer_at_rise = offer_run;
      end
      if (env.probe.clear_flush === 1'b1) offer_flush = offer_clock;

      // Check that the frame unit takes nothing in a clear and the flush withdraws the offer
      if (active && env.probe.commit_valid === 1'b1 && env.probe.commit_ready === 1'b1) taken_in_clear++;
      if (active && flushed && env.probe.commit_valid !== 1'b0) offered_after_flush++;
      flushed = active && (flushed || env.probe.clear_flush === 1'b1);
      active_q = active;
    end
  endtask

  // Hold the port, then queue a short experiment and experiments that abort on a short first
  // round. The port alone never leaves a result offered, because the output credits stop the
  // chain first. The first marker retires right behind the final round and waits while the frame
  // unit forms that round's flips, and the later markers keep the other processors idle.
  task queue_offer_pattern(int unsigned leading, int unsigned markers);
    env.ff.hold = 1;
    gen.asap = 1;
    gen.experiment_rounds(leading);
    repeat (markers) void'(gen.malformed_first(ROUND_SHORT));
    gen.asap = 0;
    $display("[tb] %0d: feed-forward port held, %0d rounds and %0d short first rounds queued", env.cycle, leading,
             markers);
    env.send_and_wait();
  endtask

  // Soft clears written 0 to 8 cycles into a commit result offered and not taken, each after a
  // pass without a clear that measures the offer
  task offered_clear_sweep();
    int unsigned first = 0;
    int unsigned last = 8;
    int unsigned leading = 3;
    int unsigned markers = WINDOW + 2;
    int unsigned offer_length;
    void'($value$plusargs("offer_first=%d", first));
    void'($value$plusargs("offer_last=%d", last));
    void'($value$plusargs("offer_rounds=%d", leading));
    void'($value$plusargs("offer_markers=%d", markers));
    sweep_config(LargestCode);
    if (markers < WINDOW) begin
      env.fail($sformatf("%0d markers never take the first one to position %0d", markers, WINDOW - 1));
    end
    start_offer_watch();

    // Measure the offer once without a clear
    queue_offer_pattern(leading, markers);
    wait_offered(0);
    $display("[tb] %0d: %s of exp %0d offered and not taken", env.cycle,
             env.probe.commit_data.abort_marker ? "marker" : "round", env.probe.commit_data.experiment);
    while (offer_run != 0) @(negedge env.probe.clk);
    offer_length = offer_last_length;
    $display("[tb] %0d: the frame unit took it after %0d cycles", env.cycle, offer_length);
    env.ff.hold = 0;
    env.drain();

    for (int unsigned offset = first; offset <= last; offset++) begin
      cq_commit_t offered;
      longint written;

      // Write the clear a set number of cycles into the offer
      queue_offer_pattern(leading, markers);
      free_register_port();
      wait_offered(offset);
      offered = env.probe.commit_data;
      written = offer_clock - offer_start;
      clear_into_offer();
      if (env.clear_requested) @(env.clear_done);

      // Check that the clear met the offer and withdrew it
      $display("[tb] %0d: %s of exp %0d offered, clear written at +%0d, active at +%0d, flushed at +%0d of %0d, %s",
               env.cycle, offered.abort_marker ? "marker" : "round", offered.experiment, written,
               offer_clear_rise - offer_start, offer_flush - offer_start, offer_length,
               offer_at_rise != 0 ? "still offered" : "already taken");
      check_offer_withdrawn(written);

      // Release the port and start again in the first cycle after the clear
      env.ff.hold = 0;
      next_experiment(1);
    end

    finish_sweep($sformatf("%0d clears, longest offer %0d cycles over %0d offers", last - first + 1, offer_longest,
                           offers));
  endtask

  // Wait until a result has been offered and not taken for one cycle more than given
  task wait_offered(int unsigned cycles);
    longint start = env.cycle;
    while (offer_run <= cycles) begin
      @(negedge env.probe.clk);
      if (env.cycle - start > longint'(4 * WINDOW * FLUSH_INTERVAL)) begin
        env.fail($sformatf("no commit result stayed offered for %0d cycles, longest %0d, %0d shifts so far",
                           cycles + 1, offer_longest, shifts_seen));
        env.report_outstanding();
        env.finish();
      end
    end
  endtask

  // Watch the offer, then reset and bring the block up on the test's code
  task start_offer_watch();
    fork
      watch_offer();
    join_none
    apply_reset(8);
    env.bring_up(code(cfg.code_file), 1);
  endtask

  // Offer counts when the clear is written
  int unsigned taken_at_write = 0;
  int unsigned withdrawn_at_write = 0;

  // Note the counts and write the clear
  task clear_into_offer();
    taken_at_write = taken_in_clear;
    withdrawn_at_write = offered_after_flush;
    offer_clear_rise = -1;
    env.request_clear(1);
  endtask

  // Check that the clear met the offer and withdrew it
  function void check_offer_withdrawn(longint written);
    if (offer_clear_rise < 0 || offer_at_rise == 0) begin
      env.fail($sformatf("the clear written at +%0d did not meet the offered result", written));
    end
    if (taken_in_clear != taken_at_write) env.fail("the frame unit took a commit result during the clear");
    if (offered_after_flush != withdrawn_at_write) env.fail("a commit result was still offered after the flush");
  endfunction

  // Slots in which a final round sits alone at the oldest position, shift to shift
  cq_stat alone_slot;

  // Settings of the oldest-position tests, with the stream and both output ports kept fast so
  // that the slot behind the final round ends on the processors' barrier
  task alone_setup(string default_code);
    start_on_code(default_code, 0, 0);
    gen.jitter = 0;
    env.axis.idle_percent = 0;
    env.enforce_acceptance = 0;
    env.enforce_latency = 0;
    alone_slot = new("slot with the final round alone at the oldest position", FLUSH_INTERVAL - 1);
  endtask

  // Queue experiments, each followed by short first rounds, so that the abort markers empty
  // every younger position when its final round reaches the oldest one. With one marker less
  // than the window, the next first round enters at the shift that ends that slot and takes
  // the slot of the final round, whose message rows it finds FRESH.
  task oldest_alone_markers();
    int unsigned passes = 24;
    int unsigned longest = 3;
    int unsigned markers = WINDOW - 1;
    int unsigned entries = 0;
    longint base;
    longint alone_counts[$];
    void'($value$plusargs("passes=%d", passes));
    void'($value$plusargs("lead_longest=%d", longest));
    void'($value$plusargs("markers=%d", markers));
    alone_setup(LargestMemory3);
    $display("[tb] %0d: %0d experiments of 1 to %0d rounds, each followed by %0d short first rounds, as a backlog",
             env.cycle, passes, longest, markers);

    // Queue the pattern and the shift at which each final round reaches the oldest position
    base = shifts_seen;
    gen.asap = 1;
    for (int unsigned pass = 0; pass < passes; pass++) begin
      int unsigned length = $urandom_range(longest, 1);
      gen.experiment_rounds(length);
      entries += length;
      alone_counts.push_back(base + entries + WINDOW - 1);
      repeat (markers) void'(gen.malformed_first(ROUND_SHORT));
      entries += markers;
    end
    gen.experiment_rounds(longest);
    gen.asap = 0;
    stream_rounds();
    env.drain();

    // Report the slots, which show whether a flush or a credit stretched them
    foreach (alone_counts[i]) begin
      if (shift_ticks.size() > alone_counts[i]) begin
        alone_slot.add(shift_ticks[alone_counts[i]] - shift_ticks[alone_counts[i]-1]);
      end
    end
    $display("[tb] %s", alone_slot.text());
    if (alone_slot.count != passes) env.fail($sformatf("%0d of %0d slots seen", alone_slot.count, passes));
    if (alone_slot.over != 0) env.fail("a flush shift ended a slot of the pattern, so the backlog ran dry");
    env.finish_checks();
  endtask

  // A final round with idle input, then the first round of the next experiment sent a set
  // number of cycles after the flush shift that moves the final round to the oldest position.
  // Sent early in that slot, the round waits at the head and enters on the processors' barrier.
  task oldest_alone_flush();
    int unsigned first = 0;
    int unsigned last = 48;
    int unsigned step = 3;
    int unsigned lead = 3;
    int unsigned passes = 0;
    void'($value$plusargs("alone_first=%d", first));
    void'($value$plusargs("alone_last=%d", last));
    void'($value$plusargs("alone_step=%d", step));
    void'($value$plusargs("lead_rounds=%d", lead));
    alone_setup(LargestMemory3);
    env.axi.ready_percent = 100;
    env.axi.response_delay = 0;

    for (int unsigned offset = first; offset <= last; offset += step) begin
      longint base;
      longint alone_tick;
      longint entry_tick;

      // Enter an experiment on an empty window and let the flush take its final round along
      fill_window(lead, base, 1);
      wait_shift(base + lead + WINDOW - 1, alone_tick);

      // Send the next first round into the slot and see when it enters
      while (tick - alone_tick < longint'(offset)) @(negedge env.probe.clk);
      gen.asap = 1;
      gen.experiment_rounds(lead);
      gen.asap = 0;
      env.send_all();
      wait_shift(base + lead + WINDOW, entry_tick);
      alone_slot.add(entry_tick - alone_tick);
      $display("[tb] %0d: first round sent %0d cycles into the slot of the final round at position %0d, entered after %0d cycles",
               env.cycle, offset, WINDOW - 1, entry_tick - alone_tick);
      passes++;
    end

    env.drain();
    $display("[tb] %0d: %0d passes, %s", env.cycle, passes, alone_slot.text());
    if (alone_slot.over != 0) env.fail("a flush shift took a final round out before the next first round entered");
    env.finish_checks();
  endtask

  // Soft clears written into a commit result offered and not taken while the host memory holds
  // the W beats, the answers or both of the bursts in flight. The holds start with each pass,
  // so the bursts of the rounds before the final one still owe them at the clear, and they are
  // released a set time after the write. The clear must not end before the last answer.
  task owed_clear_sweep();
    int unsigned leading = 3;
    int unsigned markers = WINDOW + 2;
    int unsigned offset = 4;
    int unsigned passes = 6;
    int unsigned hold_cycles = 150;
    int unsigned owed_seen = 0;
    void'($value$plusargs("offer_rounds=%d", leading));
    void'($value$plusargs("offer_markers=%d", markers));
    void'($value$plusargs("owed_offset=%d", offset));
    void'($value$plusargs("owed_passes=%d", passes));
    void'($value$plusargs("owed_hold=%d", hold_cycles));
    sweep_config(LargestCode);
    start_offer_watch();

    for (int unsigned pass = 0; pass < passes; pass++) begin
      bit hold_beats = (pass % 3) != 1;
      bit hold_answers = (pass % 3) != 0;
      cq_commit_t offered;
      int unsigned beats_at_write;
      int unsigned answers_at_write;
      longint written;
      bit [31:0] status;

      // Hold the bus, then queue the pattern and wait for the offer
      env.axi.hold_data = hold_beats;
      env.axi.hold_responses = hold_answers;
      queue_offer_pattern(leading, markers);
      free_register_port();
      wait_offered(offset);
      offered = env.probe.commit_data;
      beats_at_write = env.axi.beats_owed();
      answers_at_write = env.axi.responses_owed();
      written = offer_clock - offer_start;
      clear_into_offer();
      $display("[tb] %0d: pass %0d, %s%s held, clear written at +%0d of an offered %s, %0d bursts owe %0d beats and %0d answers",
               env.cycle, pass, hold_beats ? "W beats" : "", hold_beats && hold_answers ? " and answers" :
               hold_answers ? "answers" : "", written, offered.abort_marker ? "marker" : "round",
               env.axi.flight.size(), beats_at_write, answers_at_write);
      if ((hold_beats && beats_at_write != 0) || (hold_answers && answers_at_write != 0)) owed_seen++;

      // Keep the holds, then check that the clear is still running
      wait_cycles(hold_cycles);
      env.read(REG_STATUS, status);
      if (!status[2]) env.fail($sformatf("STATUS.clear busy fell with %0d beats and %0d answers held", env.axi.beats_owed(),
                                         env.axi.responses_owed()));
      if (!env.clear_requested) env.fail("the clear ended while the bus still held what the bursts owed");
      $display("[tb] %0d: %0d cycles later the clear is still busy, %0d beats and %0d answers owed, holds released",
               env.cycle, hold_cycles, env.axi.beats_owed(), env.axi.responses_owed());
      env.axi.hold_data = 0;
      env.axi.hold_responses = 0;
      if (env.clear_requested) @(env.clear_done);

      // Check that the clear met the offer and withdrew it
      $display("[tb] %0d: clear active at +%0d of the offer, flushed at +%0d, %s", env.cycle,
               offer_clear_rise - offer_start, offer_flush - offer_start,
               offer_at_rise != 0 ? "still offered" : "already taken");
      check_offer_withdrawn(written);
      if (env.axi.responses_owed() != 0) env.fail("the clear ended with write answers still owed");

      // Release the port and start again in the first cycle after the clear
      env.ff.hold = 0;
      next_experiment(1);
    end

    $display("[tb] %0d: %0d of %0d clears met a burst that owed what the bus held", env.cycle, owed_seen, passes);
    if (owed_seen != passes) env.fail("a clear met no burst owing what the bus held, so the case was not reached");
    finish_sweep($sformatf("%0d clears with bursts owed", passes));
  endtask
endclass
