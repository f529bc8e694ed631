// Boundary cost and clear against swap tests

class cq_boundary_tests extends cq_tests;
  localparam int unsigned HeadDelay = 3;
  localparam int unsigned SweepLow = 60;
  localparam int unsigned SweepHigh = 2;

  longint tick = 0;
  longint beat_ticks[$];
  longint shift_ticks[$];
  longint slot_time = 0;
  longint normal_path = 0;
  cq_stat flush_slot_delay;
  cq_stat nominal_delay;
  cq_stat stopped_delay;
  cq_stat normal_delay;
  cq_stat back_to_back_extra;

  function new(cq_env env);
    super.new(env);
  endfunction

  task run_case();
    fork
      count_shifts();
      watch_boundary();
    join_none
    case (cfg.test)
      "boundary_costs": boundary_costs();
      "clear_swap": clear_swap();
      default: env.fail($sformatf("unknown test %s", cfg.test));
    endcase
  endtask

  // Stamp last beats and shifts from one process, so that their difference is exact
  task watch_boundary();
    forever begin
      @(posedge env.probe.clk);
      tick++;
      if (env.probe.rst_n !== 1'b1) continue;
      if (env.axis_vif.tvalid === 1'b1 && env.axis_vif.tready === 1'b1 && env.axis_vif.tlast === 1'b1) begin
        beat_ticks.push_back(tick);
      end
      if (env.probe.shift_valid === 1'b1) shift_ticks.push_back(tick);
    end
  endtask

  function longint shift_after(longint from);
    foreach (shift_ticks[i]) if (shift_ticks[i] > from) return shift_ticks[i];
    return -1;
  endfunction

  function longint shift_before(longint latest);
    longint found = -1;
    foreach (shift_ticks[i]) if (shift_ticks[i] <= latest) found = shift_ticks[i];
    return found;
  endfunction

  task wait_ticks_until(longint target);
    while (tick < target) @(negedge env.probe.clk);
  endtask

  task wait_shifts(int unsigned count);
    while (shift_ticks.size() < count) @(negedge env.probe.clk);
  endtask

  function int unsigned shifts_since(longint from);
    int unsigned count = 0;
    foreach (shift_ticks[i]) if (shift_ticks[i] > from) count++;
    return count;
  endfunction

  task read_slot_time();
    bit [31:0] value;
    env.read(16'(REG_COUNTER_BASE + 4 * 10), value);
    slot_time = value;
  endtask

  // Delay from the last beat of the round with this index to its entry into the window
  function longint entry_delay(int unsigned beat_index, output longint entry);
    if (beat_index >= beat_ticks.size()) begin
      env.fail($sformatf("last beat %0d never seen", beat_index));
      entry = -1;
      return -1;
    end
    entry = shift_after(beat_ticks[beat_index]);
    if (entry < 0) begin
      env.fail($sformatf("no shift after the last beat at tick %0d", beat_ticks[beat_index]));
      return -1;
    end
    return entry - beat_ticks[beat_index];
  endfunction

  // Wait until the flush has taken the last round out of the window
  task wait_flush_stopped();
    env.drain();
    wait_cycles(3 * FLUSH_INTERVAL);
  endtask

  // Keep the timing of the stream and the buses fixed
  task quiet_setup();
    cfg.defaults(LargestCode, 0, 0);
    env.ff.stall_percent = 0;
    env.axis.idle_percent = 0;
    env.axi.ready_percent = 100;
    env.axi.response_delay = 0;
    gen.jitter = 0;
  endtask

  task boundary_costs();
    longint entry;
    longint delay;
    longint previous;
    int unsigned index;
    quiet_setup();
    flush_slot_delay = new("first round during a flush slot, last beat to entry", 0);
    nominal_delay = new("first round at the nominal rate after a final round, last beat to entry", 0);
    stopped_delay = new("first round after the flush stopped, last beat to entry", 0);
    normal_delay = new("later round with the chain idle, last beat to entry", 0);
    back_to_back_extra = new("back to back with no idle input, boundary gap over the largest in-experiment gap", 0);

    // Rounds held in the queue make the latency limit meaningless here
    env.enforce_latency = 0;
    apply_reset(8);
    env.bring_up(code(cfg.code_file), 1);

    // First round after the flush has stopped
    for (int n = 0; n < 3; n++) begin
      gen.experiment_rounds(4);
      stream_rounds();
      wait_flush_stopped();
      index = beat_ticks.size();
      gen.experiment_rounds(3);
      stream_rounds();
      wait_cycles(20);
      delay = entry_delay(index, entry);
      stopped_delay.add(delay);

      // Later rounds of the same experiment arrive after the previous slot has ended
      for (int later = 1; later < 3; later++) begin
        longint later_delay = entry_delay(index + later, entry);
        normal_delay.add(later_delay);
        if (later_delay > normal_path) normal_path = later_delay;
      end
      $display("[tb] %0d: first round after the flush stopped enters %0d cycles after its last beat, later rounds %0d",
               env.cycle, delay, normal_path);
      wait_flush_stopped();
    end
    $display("[tb] normal path from the last beat to the shift %0d cycles, the queue head at %0d", normal_path,
             HeadDelay);
    if (stopped_delay.worst > normal_path) begin
      env.fail($sformatf(
               "first round on an empty window entered %0d cycles after its last beat, %0d for any round",
               stopped_delay.worst,
               normal_path
               ));
    end

    // First round at the nominal rate after a final round
    for (int n = 0; n < 3; n++) begin
      index = beat_ticks.size() + 4;
      gen.experiment_rounds(4);
      gen.experiment_rounds(3);
      stream_rounds();
      delay = entry_delay(index, entry);
      previous = shift_before(beat_ticks[index]);
      nominal_delay.add(delay);
      $display(
          "[tb] %0d: first round at the nominal rate enters %0d cycles after its last beat, %0d after the last shift",
          env.cycle, delay, entry - previous);
      wait_flush_stopped();
    end

    // First round that arrives during a flush slot, at several points of the slot
    for (int n = 0; n < 8; n++) begin
      int unsigned flush_slot = 1 + n % 6;
      int unsigned offset = 10 + n * 37;
      int unsigned final_index = beat_ticks.size() + 3;
      cq_round first;
      gen.experiment_rounds(4);
      stream_rounds();
      while (shifts_since(beat_ticks[final_index]) < 1 + flush_slot) @(negedge env.probe.clk);
      wait_cycles(offset);
      gen.asap = 1;
      first = gen.next(1, 0);
      gen.asap = 0;
      void'(gen.next(0, 0));
      void'(gen.next(0, 1));
      index = beat_ticks.size();
      stream_rounds();
      delay = entry_delay(index, entry);
      previous = shift_before(beat_ticks[index]);
      flush_slot_delay.add(delay);
      $display(
          "[tb] %0d: first round %0d cycles into flush slot %0d enters %0d cycles after its last beat, %0d after the slot's shift",
          env.cycle, beat_ticks[index] - previous, flush_slot, delay, entry - previous);
      wait_flush_stopped();
    end

    // Back-to-back experiments with rounds waiting in the queue
    for (int n = 0; n < 2; n++) begin
      int unsigned first_shift = shift_ticks.size();
      longint boundary_gap;
      longint inner_gap = 0;
      env.enforce_acceptance = 0;
      gen.asap = 1;
      gen.experiment_rounds(6);
      gen.experiment_rounds(6);
      gen.asap = 0;
      stream_rounds();
      wait_shifts(first_shift + 12);
      for (int i = 0; i < 11; i++) begin
        longint gap = shift_ticks[first_shift+i+1] - shift_ticks[first_shift+i];
        if (i == 5) boundary_gap = gap;
        else if (i != 0 && gap > inner_gap) inner_gap = gap;
      end
      back_to_back_extra.add(boundary_gap - inner_gap);
      $display("[tb] %0d: back to back, entry gap %0d cycles at the boundary, at most %0d inside the experiments",
               env.cycle, boundary_gap, inner_gap);
      if (boundary_gap > inner_gap) begin
        env.fail($sformatf("back-to-back boundary costs %0d cycles", boundary_gap - inner_gap));
      end
      wait_flush_stopped();
      env.enforce_acceptance = 1;
    end

    // Slot-time bounds, with the largest slot time the block has measured
    read_slot_time();
    flush_slot_delay.limit = normal_path + slot_time;
    nominal_delay.limit = normal_path + slot_time;
    stopped_delay.limit = normal_path;
    $display("[tb] largest slot time %0d cycles", slot_time);
    if (flush_slot_delay.worst > normal_path + slot_time) begin
      env.fail($sformatf(
               "a first round during a flush slot waited %0d cycles, bound %0d",
               flush_slot_delay.worst,
               normal_path + slot_time
               ));
    end
    if (nominal_delay.worst > normal_path + slot_time) begin
      env.fail(
          $sformatf(
          "a first round at the nominal rate waited %0d cycles, bound %0d", nominal_delay.worst, normal_path + slot_time
          ));
    end
    $display("[tb] %s", normal_delay.text());
    $display("[tb] %s", flush_slot_delay.text());
    $display("[tb] %s", nominal_delay.text());
    $display("[tb] %s", stopped_delay.text());
    $display("[tb] %s", back_to_back_extra.text());
    env.drain();
    env.finish_checks();
  endtask

  // Soft clear by CTRL, waiting for its end
  task soft_clear_now(output longint pulse);
    free_register_port();
    @(negedge env.probe.clk);
    env.request_clear(1);
    pulse = tick + 1;
    if (env.clear_requested) @(env.clear_done);
    env.host_enabled = 1;
  endtask

  // The model applies a pending swap when the first round is accepted. Move it back when
  // the block kept the swap pending, and forward when the block swapped before the round could enter.
  function void model_swap(bit pending);
    env.model.active_bank  = !env.model.active_bank;
    env.model.swap_pending = pending;
    env.model.decode_active();
  endfunction

  // A circulant word that two tables hold differently
  function bit [15:0] differing_word(cq_code_table left, cq_code_table right);
    foreach (left.circ_word[s, b, j]) begin
      if (left.circ_word[s][b][j] != right.circ_word[s][b][j]) return cq_code_table::circ_addr(s, b, j);
    end
    return 16'h0;
  endfunction

  task expect_shadow(cq_code_table expected, bit [15:0] addr, string label);
    bit [31:0] value;
    bit [15:0] offset = addr - REG_CIRC_BASE;
    int word = int'(offset) >> 2;
    int entry = word % CIRC_WINDOW_ENTRIES;
    int row = (word / CIRC_WINDOW_ENTRIES) % CIRC_WINDOW_ROWS;
    int side = word / (CIRC_WINDOW_ENTRIES * CIRC_WINDOW_ROWS);
    env.read(addr, value);
    if (value !== expected.circ_word[side][row][entry]) begin
      env.fail($sformatf(
               "%s: shadow word %h reads %h, the %s table holds %h",
               label,
               addr,
               value,
               expected.name,
               expected.circ_word[side][row][entry]
               ));
    end
  endtask

  cq_code_table table_a;
  cq_code_table table_b;
  bit [15:0] probe_addr;
  bit active_is_b = 0;
  longint race_offset = -1;

  // One experiment with the swap requested while it runs, then a one-round experiment whose
  // round waits at the head until the window is empty. Without a clear the pass measures
  // when that round enters, and with one it lands the clear pulse at an offset from there.
  task clear_pass(bit with_clear, int offset, output int landed, output bit clear_won);
    cq_code_table old_table;
    cq_code_table new_table;
    bit accepted;
    bit [31:0] status;
    longint final_entry;
    longint reference;
    longint pulse;
    int unsigned final_index;
    old_table = active_is_b ? table_b : table_a;
    new_table = active_is_b ? table_a : table_b;
    landed = 0;
    clear_won = 0;
    wait_flush_stopped();
    env.host_enabled = 0;
    env.swap_outstanding = 0;
    env.last_swap_applied = -100000;
    env.load_table(new_table);
    final_index = beat_ticks.size() + 5;
    gen.experiment_rounds(6);
    gen.experiment_rounds(1);
    env.send_all();
    while (beat_ticks.size() < final_index - 4) @(negedge env.probe.clk);
    env.request_swap(1, accepted);
    while (beat_ticks.size() <= final_index) @(negedge env.probe.clk);
    while (shift_after(beat_ticks[final_index]) < 0) @(negedge env.probe.clk);
    final_entry = shift_after(beat_ticks[final_index]);

    // The flush shifts twelve times behind the final round, then the waiting round enters
    if (!with_clear) begin
      string gaps = "";
      env.axis.wait_done();
      while (shifts_since(final_entry) < WINDOW + 1) @(negedge env.probe.clk);
      foreach (shift_ticks[i]) begin
        if (shift_ticks[i] > final_entry) gaps = {gaps, $sformatf(" %0d", shift_ticks[i] - final_entry)};
      end
      race_offset = shift_ticks[shift_ticks.size()-1] - final_entry;
      $display("[tb] %0d: with no clear, shifts at%s after the final round entered", env.cycle, gaps);
      env.host_enabled = 1;
      env.drain();
      active_is_b = !active_is_b;
      return;
    end

    // The write completes four cycles after the wait ends, and the pulse follows it
    reference = final_entry + race_offset;
    wait_ticks_until(reference + offset - 5);
    soft_clear_now(pulse);
    landed = int'(pulse - reference);
    env.read(REG_STATUS, status);
    clear_won = status[0];
    $display("[tb] %0d: clear pulse %0d cycles from the waiting round's entry, STATUS.swap pending %0d", env.cycle,
             landed, status[0]);

    // Clear first keeps the old table active and the new one pending in the shadow bank
    if (clear_won) begin
      env.pending_table = env.active;
      env.active = env.shadow;
      env.shadow = env.pending_table.copy(env.pending_table.name);
      env.swap_outstanding = 1;
      model_swap(1);
      expect_shadow(new_table, probe_addr, "clear before the swap");
    end else begin
      expect_shadow(old_table, probe_addr, "swap before the clear");
    end
    env.host_enabled = 1;

    // The next experiment decodes with the new table in both outcomes
    gen.experiment_rounds(4);
    stream_rounds();
    env.drain();
    env.read(REG_STATUS, status);
    if (status[0]) env.fail("STATUS.swap pending still set after the next experiment");
    env.swap_outstanding = 0;
    active_is_b = !active_is_b;
  endtask

  task clear_swap();
    cq_round head;
    bit accepted;
    bit [31:0] status;
    longint pulse;
    int landed;
    bit clear_won;
    int clear_latest = -1000;
    int swap_earliest = 1000;
    int low = -int'(SweepLow);
    int high = int'(SweepHigh);
    quiet_setup();
    table_a = code(cfg.code_file);
    table_b = table_a.copy({table_a.name, " with shifts moved by 5"});
    table_b.offset_shifts(5);
    probe_addr = differing_word(table_a, table_b);
    env.enforce_latency = 0;
    apply_reset(8);
    env.bring_up(table_a, 1);
    gen.experiment_rounds(5);
    stream_rounds();
    wait_flush_stopped();

    // Swap in effect while the first round waits with CTRL.enable clear, then a soft clear
    $display("[tb] %0d: swap taking effect with a held first round, then a soft clear", env.cycle);
    env.load_table(table_b);
    hold_first_round(head);
    env.request_swap(1, accepted);
    status = 32'h1;
    for (int polls = 0; polls < 200 && status[0]; polls++) env.read(REG_STATUS, status);
    if (status[0]) env.fail("STATUS.swap pending stays set with the window empty and a first round at the head");
    check_held();
    bind_swap(head);
    model_swap(0);
    soft_clear_now(pulse);
    env.read(REG_STATUS, status);
    if (status[0]) env.fail("STATUS.swap pending set again by the soft clear");
    expect_shadow(table_a, probe_addr, "swap kept by the clear");
    check_held();
    env.set_ctrl(1, env.fault_records);
    gen.experiment_rounds(6);
    stream_rounds();
    env.drain();
    active_is_b = 1;
    $display("[tb] %0d: next experiment decoded with the table swapped in before the clear", env.cycle);

    // Find the entry of the waiting round, then bisect the clear pulse between an offset where
    // the clear wins and one where the swap comes first
    $display("[tb] %0d: clear pulses around the cycle in which a pending swap takes effect", env.cycle);
    clear_pass(0, 0, landed, clear_won);
    for (int pass = 0; pass < 12 && swap_earliest - clear_latest != 1; pass++) begin
      int offset;
      if (pass == 0) offset = low;
      else if (pass == 1) offset = high;
      else offset = (clear_latest + swap_earliest) / 2;
      clear_pass(1, offset, landed, clear_won);
      if (clear_won && landed > clear_latest) clear_latest = landed;
      if (!clear_won && landed < swap_earliest) swap_earliest = landed;
      if (clear_latest >= swap_earliest) begin
        env.fail($sformatf("the clear won at offset %0d after the swap came first at %0d", clear_latest, swap_earliest
                 ));
        break;
      end
      if (pass == 1 && (clear_latest == -1000 || swap_earliest == 1000)) begin
        $display("[tb] both ends of the sweep gave one outcome, so the race cycle lies outside it");
        break;
      end
    end
    if (swap_earliest - clear_latest == 1) begin
      $display("[tb] the swap takes effect %0d cycles before the waiting round enters, and a clear in that cycle won",
               -clear_latest);
    end else begin
      env.fail($sformatf(
               "the clear pulse never landed in the swap cycle (clear won up to %0d, swap first from %0d)",
               clear_latest,
               swap_earliest
               ));
    end
    env.drain();
    env.finish_checks();
  endtask
endclass
