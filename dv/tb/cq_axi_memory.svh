// Host memory and record ring on the write bus

class cq_burst;
  int unsigned number;
  bit [AXI_ADDR_W-1:0] addr;
  int unsigned records;
  longint first;
  longint aw_cycle;
  int unsigned beats = 0;
  bit address_taken = 0;
  bit stale = 0;
  longint due = 0;
  cq_record_t expected[$];
  bit [AXI_DATA_W-1:0] data[$];
endclass

class cq_axi_memory;
  virtual cq_axi_if vif;
  cq_env env;

  // Bus behaviour
  int unsigned ready_percent = 70;
  int unsigned response_delay = 24;
  bit hold_address = 0;
  bit hold_data = 0;
  bit hold_responses = 0;
  int response_credit = -1;
  bit [1:0] planned_response[int unsigned];
  bit respond_with_head_write = 0;
  time respond_time = 0;
  int unsigned error_permille = 0;
  bit response_taken = 0;

  // Ring that software sets up, and the ring as the block holds it
  bit [AXI_ADDR_W-1:0] setup_base = 40'h00_8000_0000;
  int unsigned setup_log2 = 12;
  bit [AXI_ADDR_W-1:0] ring_base = '0;
  int unsigned ring_log2 = 0;
  bit [AXI_DATA_W-1:0] memory[bit [AXI_ADDR_W-1:0]];
  longint written_index[longint];

  // Ring state that the block must show, with unbounded record indices
  longint tail_count = 0;
  longint issue_count = 0;
  longint head_count = 0;
  longint head_before = 0;
  time head_time = 0;
  longint tail_history[$];
  bit dma_error = 0;
  bit restart_wait = 0;
  int unsigned stale_left = 0;
  time error_clear_time = 0;
  cq_record_t buffered[$];
  bit buffered_last[$];
  cq_record_t discarded[$];
  bit discarded_last[$];
  int unsigned late_group_bursts = 0;
  int unsigned clear_edge_bursts = 0;
  int unsigned clear_edge_bursts_expected = 0;
  bit abandon_allowed = 0;
  int unsigned abandoned_records = 0;
  time last_cross_time = 0;
  time last_response_time = 0;
  cq_burst flight[$];
  cq_record_t exposed[$];

  // Counts since reset
  int unsigned bursts = 0;
  int unsigned bursts_ever = 0;
  int unsigned records_ever = 0;
  int unsigned records = 0;
  int unsigned expected_written = 0;
  int unsigned expected_dropped = 0;
  int unsigned cleared_records = 0;
  int unsigned error_responses = 0;
  int unsigned split_bursts = 0;
  int unsigned wraps = 0;
  int unsigned coincident_head_writes = 0;
  int unsigned resets_with_beats_owed = 0;
  bit in_reset = 0;
  int unsigned full_ring_waits = 0;
  longint end_response_cycle[int];
  longint end_port_cycle[int];
  longint end_address_cycle[int];
  longint last_error_cycle = -1;
  time last_error_time = 0;
  time last_edge = 0;
  time period = 0;
  longint last_address_cycle = -1;
  cq_burst presented = null;
  int unsigned address_waits = 0;

  function new(virtual cq_axi_if vif, cq_env env);
    this.vif = vif;
    this.env = env;
    tail_history.push_back(0);
    void'($value$plusargs("expect_clear_edge_bursts=%d", clear_edge_bursts_expected));
  endfunction

  function bit one_cycle_after(time moment);
    return period != 0 && $time - moment == period;
  endfunction

  // Fail a test that was set to meet bursts issued in the cycle after a soft clear write
  function void check_clear_edge_bursts();
    if (clear_edge_bursts < clear_edge_bursts_expected) begin
      env.fail($sformatf("%0d bursts issued in the cycle after a soft clear write, expected at least %0d",
                         clear_edge_bursts, clear_edge_bursts_expected));
    end else if (clear_edge_bursts_expected != 0) begin
      $display("[tb] %0d bursts issued in the cycle after a soft clear write, at least %0d expected",
               clear_edge_bursts, clear_edge_bursts_expected);
    end
  endfunction

  function longint ring_records();
    return longint'(1) << ring_log2;
  endfunction

  function bit [AXI_ADDR_W-1:0] slot_addr(longint index);
    return ring_base + AXI_ADDR_W'(RECORD_BYTES * (index % ring_records()));
  endfunction

  // Forget every burst and the ring, as rst_n does
  function void reset_state();
    flight.delete();
    presented = null;
    buffered.delete();
    buffered_last.delete();
    exposed.delete();
    written_index.delete();
    planned_response.delete();
    tail_history.delete();
    tail_history.push_back(0);
    ring_base = '0;
    ring_log2 = 0;
    tail_count = 0;
    issue_count = 0;
    head_count = 0;
    head_before = 0;
    dma_error = 0;
    restart_wait = 0;
    stale_left = 0;
    bursts = 0;
    expected_written = 0;
    expected_dropped = 0;
    response_taken = vif.bvalid;
  endfunction

  function int unsigned beats_owed();
    int unsigned owed = 0;
    foreach (flight[i]) owed += flight[i].records * RECORD_BEATS - flight[i].beats;
    return owed;
  endfunction

  function int unsigned responses_owed();
    return flight.size();
  endfunction

  // Ready and response signals
  task drive();
    vif.awready = 0;
    vif.wready = 0;
    vif.bvalid = 0;
    vif.bid = '0;
    vif.bresp = '0;
    forever begin
      @(negedge vif.clk);
      vif.awready = !hold_address && ($urandom_range(99) < ready_percent);
      vif.wready = !hold_data && ($urandom_range(99) < ready_percent);
      if (response_taken || !env.probe.rst_n) begin
        vif.bvalid = 0;
        response_taken = 0;
      end
      if (!vif.bvalid && env.probe.rst_n && response_ready()) begin
        vif.bvalid = 1;
        vif.bid = DMA_AWID;
        vif.bresp = planned_response.exists(flight[0].number) ? planned_response[flight[0].number] : AXI_RESP_OKAY;
        if (response_credit > 0) response_credit--;
      end
    end
  endtask

  function bit response_ready();
    if (flight.size() == 0 || hold_responses || response_credit == 0) return 0;
    // AXI4 answers only after both the address and the last beat are taken
    if (!flight[0].address_taken || flight[0].beats != flight[0].records * RECORD_BEATS) return 0;
    if (env.cycle < flight[0].due) return 0;

    // Meet a RING_HEAD write in the cycle that it completes
    if (respond_with_head_write) begin
      return env.apb_vif.psel === 1'b1 && env.apb_vif.penable === 1'b1 && env.apb_vif.pwrite === 1'b1 &&
          env.apb_vif.paddr === REG_RING_HEAD && env.apb_vif.pready === 1'b1;
    end
    if (respond_time != 0) return $time == respond_time;
    return 1;
  endfunction

  // Take bursts, beats and responses
  task watch();
    forever begin
      @(posedge vif.clk);
      if (!env.probe.rst_n) begin
        if (!in_reset && beats_owed() != 0) begin
          resets_with_beats_owed++;
          $display("[tb] %0d: reset with %0d W beats owed", env.cycle, beats_owed());
        end
        in_reset = 1;
        reset_state();
        continue;
      end
      in_reset = 0;
      period = $time - last_edge;
      last_edge = $time;
      check_levels();
      // A burst is issued when awvalid rises, and its beats may start before awready
      if (vif.awvalid === 1'b1 && presented == null) on_address();
      if (vif.awvalid === 1'b1 && vif.awready === 1'b1) on_address_taken();
      if (vif.wvalid === 1'b1 && vif.wready === 1'b1) on_beat();
      if (vif.bvalid === 1'b1 && vif.bready === 1'b1) on_response();
    end
  endtask

  // bready high out of reset, no gap inside a burst, and the block's tail never ahead
  function void check_levels();
    cq_burst front = null;
    bit tail_known = 0;
    if (env.cycles_since_release > 2 && vif.bready !== 1'b1) env.fail("m_axi_bready is low out of reset");
    foreach (flight[i]) begin
      if (flight[i].beats < flight[i].records * RECORD_BEATS) begin
        front = flight[i];
        break;
      end
    end
    if (front != null && front.beats != 0 && vif.wvalid !== 1'b1) begin
      env.fail($sformatf("wvalid low after beat %0d of burst %0d", front.beats, front.number));
    end
    if (ring_log2 < RING_SIZE_MIN || env.cfg.port_level) return;
    for (int i = tail_history.size() - 1; i >= 0 && i >= int'(tail_history.size()) - 3; i--) begin
      if ((tail_history[i] % ring_records()) == (longint'(env.probe.ring_tail) % ring_records())) tail_known = 1;
    end
    if (!tail_known && env.cycles_since_release > 2) begin
      env.fail($sformatf("the block's tail is %0d, the answered records end at ring index %0d", env.probe.ring_tail,
                         tail_count % ring_records()));
    end
  endfunction

  function void on_address();
    cq_burst burst = new();
    longint to_page, to_end, room, room_seen, count;
    bit ends_round = 0;
    bit late = 0;
    env.progress();
    burst.number = bursts++;
    bursts_ever++;
    burst.addr = vif.awaddr;
    burst.records = (int'(vif.awlen) + 1) / RECORD_BEATS;
    burst.aw_cycle = env.cycle;
    last_address_cycle = env.cycle;

    // Fixed fields
    if (vif.awid !== DMA_AWID || vif.awsize !== 3'd3 || vif.awburst !== AXI_BURST_INCR ||
        vif.awcache !== DMA_AWCACHE || vif.awprot !== DMA_AWPROT) begin
      env.fail($sformatf("burst %0d: id %0d size %0d burst %0d cache %b prot %b", burst.number, vif.awid,
                         vif.awsize, vif.awburst, vif.awcache, vif.awprot));
    end
    if ((int'(vif.awlen) + 1) % RECORD_BEATS != 0 || burst.records == 0 || burst.records > BURST_RECORDS) begin
      env.fail($sformatf("burst %0d: awlen %0d is not 1 to 4 whole records", burst.number, vif.awlen));
      if (burst.records == 0) burst.records = 1;
    end

    // Issue rules; a burst issued in the cycle after a failing answer joins the failed group
    // and takes records that the error discarded
    if (dma_error && one_cycle_after(last_error_time)) begin
      late = 1;
      burst.stale = 1;
      stale_left++;
      late_group_bursts++;
      buffered = discarded;
      buffered_last = discarded_last;
      $display("[tb] %0d: burst %0d issued in the cycle after a failing answer joins the failed group", env.cycle,
               burst.number);
    end else if (dma_error) begin
      env.fail($sformatf("burst %0d issued while the response error is set", burst.number));
    end
    if (restart_wait) begin
      env.fail($sformatf("burst %0d issued before the %0d bursts of the failed group answered", burst.number,
                         stale_left));
    end

    // A burst decided in the cycle of the CTRL write that starts a soft clear raises its address
    // in the next cycle, and it completes like any issued burst with the records it took
    if (env.clear_running() && one_cycle_after(env.clear_request_time)) begin
      clear_edge_bursts++;
      $display("[tb] %0d: burst %0d issued in the cycle after the soft clear write completes as issued", env.cycle,
               burst.number);
    end else if (env.clear_running()) begin
      env.fail($sformatf("burst %0d issued during a soft clear", burst.number));
    end
    if (flight.size() >= DMA_MAX_BURSTS) env.fail($sformatf("burst %0d is a fifth burst in flight", burst.number));

    // Address and limits
    if (burst.addr !== slot_addr(issue_count)) begin
      env.fail($sformatf("burst %0d at %h, expected ring index %0d at %h", burst.number, burst.addr,
                         issue_count % ring_records(), slot_addr(issue_count)));
    end
    to_page = (PAGE_BYTES - (burst.addr % PAGE_BYTES)) / RECORD_BYTES;
    to_end = ring_records() - issue_count % ring_records();
    room = ring_records() - 1 - (issue_count - head_count);
    room_seen = ($time - head_time < 100) ? ring_records() - 1 - (issue_count - head_before) : room;
    count = burst.records;
    if (count > to_page) begin
      env.fail($sformatf("burst %0d at %h of %0d records crosses a 4 KiB boundary", burst.number, burst.addr,
                         burst.records));
    end
    if (count > to_end) env.fail($sformatf("burst %0d runs past the end of the ring", burst.number));
    if (count > room) begin
      env.fail($sformatf("burst %0d of %0d records at ring index %0d overwrites unread records (head %0d, tail %0d)",
                         burst.number, burst.records, issue_count % ring_records(), head_count % ring_records(),
                         tail_count % ring_records()));
    end
    if (to_page < BURST_RECORDS && count == to_page) split_bursts++;
    if (count == to_end) wraps++;
    if (count == room_seen) full_ring_waits++;

    // Records, the oldest buffered first. The port-level mode sees them only in the write data,
    // so it cannot tell a burst that stops short of a round's end.
    if (env.cfg.port_level) begin
      ends_round = 1;
    end else if (buffered.size() < burst.records) begin
      env.fail($sformatf("burst %0d of %0d records with %0d records buffered", burst.number, burst.records,
                         buffered.size()));
    end
    for (int r = 0; r < burst.records && buffered.size() != 0; r++) begin
      burst.expected.push_back(buffered.pop_front());
      ends_round = buffered_last.pop_front();
      if (burst.expected[r].header.record_type == RECORD_END) begin
        end_address_cycle[int'(burst.expected[r].header.experiment)] = env.cycle;
      end
    end
    if (count < BURST_RECORDS && count < to_page && count < to_end && count < room_seen && !ends_round) begin
      env.fail($sformatf("burst %0d stops at %0d records before the end of a round (page %0d, ring end %0d, room %0d, %0d held)",
                         burst.number, burst.records, to_page, to_end, room_seen, buffered.size()));
    end
    if (error_permille != 0 && $urandom_range(999) < error_permille) begin
      planned_response[burst.number] = $urandom_range(1) ? 2'b10 : 2'b11;
    end
    if (late) begin
      buffered.delete();
      buffered_last.delete();
      discarded.delete();
      discarded_last.delete();
    end
    burst.first = issue_count;
    issue_count += burst.records;
    flight.push_back(burst);
    presented = burst;
    if (env.cfg.verbose > 1) begin
      $display("[tb] %0d: burst %0d at %h, %0d records, ring index %0d, %0d in flight", env.cycle,
               burst.number, burst.addr, burst.records, burst.first % ring_records(), flight.size());
    end
  endfunction

  function void on_address_taken();
    if (presented == null) return;
    if (vif.awaddr !== presented.addr || (int'(vif.awlen) + 1) / RECORD_BEATS != presented.records) begin
      env.fail($sformatf("burst %0d changed its address or length before awready", presented.number));
    end
    if (env.cycle != presented.aw_cycle) address_waits++;
    presented.address_taken = 1;
    presented = null;
  endfunction

  function void on_beat();
    cq_burst burst = null;
    env.progress();
    foreach (flight[i]) begin
      if (flight[i].beats < flight[i].records * RECORD_BEATS) begin
        burst = flight[i];
        break;
      end
    end
    if (burst == null) begin
      env.fail("W beat with no burst owing beats");
      return;
    end
    if (vif.wstrb !== '1) env.fail($sformatf("burst %0d: beat with strobes %b", burst.number, vif.wstrb));
    if (vif.wlast !== (burst.beats == burst.records * RECORD_BEATS - 1)) begin
      env.fail($sformatf("burst %0d: wlast %b on beat %0d of %0d", burst.number, vif.wlast, burst.beats,
                         burst.records * RECORD_BEATS));
    end
    memory[burst.addr+8*burst.beats] = vif.wdata;
    burst.data.push_back(vif.wdata);
    burst.beats++;
    if (burst.beats != burst.records * RECORD_BEATS) return;

    // Take the records from the write data in the port-level mode
    if (env.cfg.port_level) begin
      for (int r = 0; r < burst.records; r++) begin
        cq_record_t record;
        for (int w = 0; w < RECORD_BEATS; w++) record[AXI_DATA_W*w+:AXI_DATA_W] = burst.data[RECORD_BEATS*r+w];
        burst.expected.push_back(record);
        env.on_record(record);
      end
    end

    // Compare the whole burst with the records it took
    for (int r = 0; r < burst.records && r < burst.expected.size(); r++) begin
      cq_record_t record;
      for (int w = 0; w < RECORD_BEATS; w++) record[AXI_DATA_W*w+:AXI_DATA_W] = burst.data[RECORD_BEATS*r+w];
      if (record !== burst.expected[r]) begin
        env.fail($sformatf("burst %0d record %0d written as %s, expected %s", burst.number, r,
                           cq_env::record_text(record), cq_env::record_text(burst.expected[r])));
      end
    end
    records += burst.records;
    burst.due = env.cycle + $urandom_range(response_delay);
  endfunction

  function void on_response();
    cq_burst burst;
    env.progress();
    response_taken = 1;
    if (flight.size() == 0) begin
      env.fail("write response with no burst in flight");
      return;
    end
    burst = flight.pop_front();
    last_response_time = $time;
    if (vif.bresp != AXI_RESP_OKAY) error_responses++;

    // Late answers of a failed group move nothing
    if (burst.stale) begin
      stale_left--;
      if (vif.bresp != AXI_RESP_OKAY) enter_error();
      if (stale_left == 0 && restart_wait && !dma_error) begin
        restart_wait = 0;
        issue_count = tail_count;
      end
      return;
    end

    if (vif.bresp != AXI_RESP_OKAY) begin
      env.need_internal("following the records that an error response drops");
      expected_dropped += burst.records;
      foreach (flight[i]) begin
        expected_dropped += flight[i].records;
        flight[i].stale = 1;
      end
      stale_left = flight.size();
      enter_error();
      $display("[tb] %0d: burst %0d answered %s, %0d later bursts outstanding, %0d records dropped so far",
               env.cycle, burst.number, vif.bresp == 2'b10 ? "SLVERR" : "DECERR", stale_left, expected_dropped);
      return;
    end

    // An OKAY answer exposes the records to the host
    for (int r = 0; r < burst.records && r < burst.expected.size(); r++) begin
      written_index[(burst.first+r)%ring_records()] = burst.first + r;
      exposed.push_back(burst.expected[r]);
      if (burst.expected[r].header.record_type == RECORD_END) begin
        end_response_cycle[int'(burst.expected[r].header.experiment)] = env.cycle;
      end
    end
    tail_count += burst.records;
    tail_history.push_back(tail_count);
    expected_written += burst.records;
    if (env.apb_vif.psel === 1'b1 && env.apb_vif.penable === 1'b1 && env.apb_vif.pwrite === 1'b1 &&
        env.apb_vif.paddr === REG_RING_HEAD && env.apb_vif.pready === 1'b1) begin
      coincident_head_writes++;
    end
  endfunction

  // Drop what is buffered, and every record from here until software clears the error
  function void enter_error();
    discarded = buffered;
    discarded_last = buffered_last;
    expected_dropped += buffered.size();
    buffered.delete();
    buffered_last.delete();
    dma_error = 1;
    last_error_cycle = env.cycle;
    last_error_time = $time;
    env.on_dma_error();
  endfunction

  // Records leaving the frame unit, with the model's value
  function void on_record_port(cq_record_t record, bit last);
    records_ever++;
    if (env.clear_running()) env.fail("the DMA took a record from the record queue during a soft clear");
    if (dma_error || error_clear_time == $time) begin
      expected_dropped++;
      return;
    end
    buffered.push_back(record);
    buffered_last.push_back(last);
    last_cross_time = $time;
    if (record.header.record_type == RECORD_END) end_port_cycle[int'(record.header.experiment)] = env.cycle;
  endfunction

  // Register writes that the ring follows
  function void on_error_clear();
    if (!dma_error) return;

    // A clear that completes with or one cycle after a failing answer leaves the error set
    if (last_error_time != 0 && $time - last_error_time <= period) begin
      $display("[tb] %0d: response error clear meets a failing answer %0d cycles earlier, the error stays",
               env.cycle, ($time - last_error_time) / period);
      return;
    end
    dma_error = 0;
    error_clear_time = $time;
    restart_wait = (stale_left != 0);
    if (!restart_wait) issue_count = tail_count;
    $display("[tb] %0d: response error cleared with %0d bursts of the failed group outstanding", env.cycle,
             stale_left);
  endfunction

  function void on_head_write(bit [31:0] value);
    longint step = (longint'(value) - head_count) % ring_records();
    if (step < 0) step += ring_records();
    head_before = head_count;
    head_time = $time;
    head_count += step;
    if (head_count > tail_count) begin
      env.fail($sformatf("host test error: RING_HEAD %0d written past the tail %0d", value,
                         tail_count % ring_records()));
    end
  endfunction

  function void on_ring_setting(bit [15:0] addr, bit [31:0] value);
    if (exposed.size() != 0 && !abandon_allowed) begin
      env.fail($sformatf("ring set up again with %0d records unread", exposed.size()));
    end
    abandoned_records += exposed.size();
    exposed.delete();
    case (addr)
      REG_RING_BASE_LO: ring_base[31:0] = value & 32'hFFFF_FFE0;
      REG_RING_BASE_HI: ring_base[39:32] = value[7:0];
      default: ring_log2 = value[4:0];
    endcase
    tail_count = 0;
    issue_count = 0;
    head_count = 0;
    head_before = 0;
    if (tail_history[$] != 0) tail_history.push_back(0);
    written_index.delete();
  endfunction

  // The soft clear keeps only what issued bursts carry
  function void on_clear_end();
    if (flight.size() != 0) begin
      env.fail($sformatf("soft clear ended with %0d bursts unanswered", flight.size()));
    end
    cleared_records += buffered.size();
    buffered.delete();
    buffered_last.delete();
  endfunction

  // Ring idle in the cycle that a settings write completes: 1 idle, 0 busy, 2 either, because
  // a record or an answer in that cycle or the one before leaves the order open
  function int ring_idle_at_write();
    bit near_cross;
    bit near_answer;
    int unsigned held;

    // Records inside the block are unseen in the port-level mode, so only a ring with none owed is idle
    if (env.cfg.port_level) begin
      if (flight.size() != 0) return 0;
      return env.model.record_expected.size() == 0 && env.rtl_record.size() == 0 ? 1 : 2;
    end
    near_cross = last_cross_time != 0 && $time - last_cross_time <= period;
    near_answer = last_response_time != 0 && $time - last_response_time <= period;
    held = buffered.size();
    if (near_cross && held != 0) held--;
    if (flight.size() != 0 || held != 0) return near_answer && flight.size() == 0 && held == 0 ? 2 : 0;
    return (near_cross || near_answer) ? 2 : 1;
  endfunction

  function bit settled();
    return flight.size() == 0 && buffered.size() == 0 && exposed.size() == 0 && !restart_wait;
  endfunction
endclass
