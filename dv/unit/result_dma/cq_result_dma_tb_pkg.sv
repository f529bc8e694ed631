// Result DMA testbench classes

package cq_result_dma_tb_pkg;

  import cq_pkg::*;
  import cq_result_dma_model_pkg::*;

  localparam int unsigned ERROR_PRINT_MAX = 20;
  localparam int unsigned ERROR_STOP = 200;
  localparam int unsigned DRAIN_LIMIT = 20_000;
  localparam int unsigned ISSUE_WAIT_LIMIT = 16;
  localparam int unsigned W_GAP_LIMIT = 4;
  localparam int unsigned STATUS_LAG = 2;
  localparam int unsigned HEAD_HISTORY = 4;
  localparam int unsigned RESULT_RECORDS_MAX = 5;
  localparam int unsigned TAIL_LAG = 3;
  localparam int unsigned COUNT_LAG = 4;
  localparam int unsigned ISSUE_SPACING = 3;

  // Record source in front of the DMA: results of 1 to 5 records, the last one flagged
  class dma_record_source;
    dma_record_t pending     [$];
    dma_record_t current;
    bit          valid;
    bit          hold;
    int unsigned gap_percent;
    int unsigned serial;

    function new();
      valid = 1'b0;
      hold = 1'b0;
      gap_percent = 0;
      serial = 0;
    endfunction

    function void add_result(int unsigned count);
      for (int unsigned i = 0; i < count; i++) begin
        dma_record_t item;
        for (int word = 0; word < RECORD_W / 32; word++) begin
          item.record[word*32+:32] = $urandom();
        end
        item.record.body[31:0] = serial;
        item.last = (i == count - 1);
        item.serial = serial;
        serial++;
        pending.push_back(item);
      end
    endfunction

    function void add_random_results(int unsigned records);
      int unsigned left = records;
      while (left > 0) begin
        int unsigned count = $urandom_range(RESULT_RECORDS_MAX, 1);
        if (count > left) count = left;
        add_result(count);
        left -= count;
      end
    endfunction

    // Offer the next record; an offered record stays until it is taken
    function void drive(output logic record_valid, output cq_record_t record,
                        output logic record_last);
      if (!valid && !hold && pending.size() != 0 && $urandom_range(99) >= gap_percent) begin
        current = pending.pop_front();
        valid   = 1'b1;
      end
      record_valid = valid;
      record = valid ? current.record : cq_record_t'('0);
      record_last = valid && current.last;
    endfunction

    function void observe(bit ready);
      if (valid && ready) begin
        valid = 1'b0;
      end
    endfunction

    // The record queue is emptied by a soft clear or a reset
    function void empty_queue();
      valid = 1'b0;
      pending.delete();
    endfunction

    function bit idle();
      return !valid && pending.size() == 0;
    endfunction
  endclass

  // AXI4 write slave with random ready, delayed and injected responses, and a memory
  class dma_axi_slave;
    typedef struct {
      longint unsigned address;
      int unsigned     beats;
      int unsigned     beats_done;
      logic [1:0]      resp;
      longint unsigned due;
    } slave_burst_t;

    slave_burst_t                     queue                    [$];
    logic            [AXI_DATA_W-1:0] early_beats              [$];
    bit                               awready_after_w;
    logic            [AXI_DATA_W-1:0] memory[longint unsigned];
    logic            [           1:0] resp_plan[int unsigned];
    int unsigned                      awready_low_percent;
    int unsigned                      wready_low_percent;
    int unsigned                      b_delay_max;
    int unsigned                      error_percent;
    bit                               hold_responses;
    int                               response_credit;
    int unsigned                      bursts_seen;
    bit                               bvalid;
    logic            [           1:0] bresp;
    longint unsigned                  now;

    function new();
      awready_low_percent = 0;
      wready_low_percent = 0;
      b_delay_max = 0;
      error_percent = 0;
      hold_responses = 1'b0;
      awready_after_w = 1'b0;
      response_credit = -1;
      bursts_seen = 0;
      reset();
    endfunction

    function void reset();
      queue.delete();
      early_beats.delete();
      bvalid = 1'b0;
      bresp  = AXI_RESP_OKAY;
    endfunction

    function void drive(output logic awready, output logic wready, output logic out_bvalid,
                        output logic [1:0] out_bresp);
      awready = $urandom_range(99) >= awready_low_percent &&
          (!awready_after_w || early_beats.size() != 0);
      wready = $urandom_range(99) >= wready_low_percent;
      if (!bvalid && queue.size() != 0 && !hold_responses && response_credit != 0) begin
        if (queue[0].beats_done == queue[0].beats && now >= queue[0].due) begin
          bvalid = 1'b1;
          bresp  = queue[0].resp;
        end
      end
      out_bvalid = bvalid;
      out_bresp  = bvalid ? bresp : AXI_RESP_OKAY;
    endfunction

    function void observe(bit aw_fire, longint unsigned awaddr, logic [7:0] awlen, bit w_fire,
                          logic [AXI_DATA_W-1:0] wdata, bit b_fire);
      if (aw_fire) begin
        slave_burst_t burst;
        burst.address = awaddr;
        burst.beats = int'(awlen) + 1;
        burst.beats_done = 0;
        burst.resp = resp_plan.exists(bursts_seen) ? resp_plan[bursts_seen] : AXI_RESP_OKAY;
        if ($urandom_range(99) < error_percent) burst.resp = $urandom_range(1) ? 2'b10 : 2'b11;
        burst.due = 0;
        bursts_seen++;
        queue.push_back(burst);
      end
      // Hold beats that come before their address, then give them to bursts in order
      if (w_fire) early_beats.push_back(wdata);
      foreach (queue[i]) begin
        while (queue[i].beats_done < queue[i].beats && early_beats.size() != 0) begin
          logic [AXI_DATA_W-1:0] data;
          data = early_beats.pop_front();
          if (queue[i].resp == AXI_RESP_OKAY) begin
            memory[queue[i].address+longint'(queue[i].beats_done*(AXI_DATA_W/8))] = data;
          end
          queue[i].beats_done++;
          if (queue[i].beats_done == queue[i].beats) begin
            queue[i].due = now + longint'($urandom_range(b_delay_max));
          end
        end
      end
      if (b_fire) begin
        void'(queue.pop_front());
        bvalid = 1'b0;
        if (response_credit > 0) response_credit--;
      end
      now++;
    endfunction

    function cq_record_t read_record(longint unsigned address);
      cq_record_t record;
      for (int word = 0; word < RECORD_BEATS; word++) begin
        longint unsigned at = address + longint'(word * (AXI_DATA_W / 8));
        record[word*AXI_DATA_W+:AXI_DATA_W] = memory.exists(at) ? memory[at] : 'x;
      end
      return record;
    endfunction

    function bit idle();
      return queue.size() == 0 && early_beats.size() == 0 && !bvalid;
    endfunction
  endclass

  // Test environment: drivers, scoreboard and the test cases
  class dma_env;
    virtual cq_result_dma_if vif;
    cq_result_dma_model      model;
    dma_record_source        source;
    dma_axi_slave            slave;

    longint unsigned         now;
    int unsigned             checks;
    int unsigned             errors;

    // Ring settings and host
    longint unsigned         base_address;
    int unsigned             size_log2;
    int unsigned             head;
    int unsigned             heads                     [              $];
    bit                      restart_request;
    bit                      error_clear_request;
    bit                      clear_on_error;
    bit                      restart_with_record;
    bit                      clear_after_failure;
    bit                      failing_before;
    longint unsigned         ring_base_active;
    int unsigned             ring_size_active;
    int unsigned             read_percent;
    int unsigned             read_hold;
    bit                      chase_tail;
    int unsigned             tail_seen;
    int unsigned             tail_checked;

    // Soft clear
    bit                      clear_active;
    bit                      clear_flushed;
    int                      flush_countdown;
    bit                      clear_active_before;

    // Observed state between cycles
    bit                      awvalid_before;
    bit                      awready_before;
    bit                      busy_before;
    bit                      owed_history              [   STATUS_LAG+1];
    bit                      empty_history             [   STATUS_LAG+1];
    int unsigned             issue_wait;
    longint unsigned         last_issue;
    int unsigned             error_cycles;
    longint unsigned         tail_deadlines            [              $];
    longint unsigned         written_before            [              $];
    longint unsigned         dropped_before            [              $];
    longint unsigned         errors_before             [              $];
    int unsigned             w_gap;
    longint unsigned         written_seen;
    longint unsigned         dropped_seen;
    longint unsigned         response_errors_seen;

    // Scenario counts
    int unsigned             count_burst_size          [BURST_RECORDS+1];
    int unsigned             count_stop                [              6];
    int unsigned             count_page_split          [  BURST_RECORDS];
    int unsigned             count_room_stop           [  BURST_RECORDS];
    int unsigned             count_room_wait;
    int unsigned             count_ring_wrap           [RING_SIZE_MAX+1];
    int unsigned             count_head_with_tail;
    int unsigned             count_four_in_flight;
    int unsigned             count_record_stall;
    int unsigned             count_slverr;
    int unsigned             count_decerr;
    int unsigned             count_error_drop;
    int unsigned             count_restart_wait;
    int unsigned             count_clear_collision;
    int unsigned             count_clear_after_failure;
    int unsigned             count_restart_with_record;
    int unsigned             count_soft_clear;
    int unsigned             count_clear_in_flight;
    int unsigned             count_clear_discard;
    int unsigned             count_clear_with_error;
    int unsigned             count_reset_mid_burst;
    int unsigned             count_reset_in_clear;
    int unsigned             count_clear_presented;
    int unsigned             count_reset_in_error;
    int unsigned             count_ring_restart;
    bit                      single_case;

    function new(virtual cq_result_dma_if vif);
      this.vif = vif;
      model = new();
      source = new();
      slave = new();
      now = 0;
      checks = 0;
      errors = 0;
      base_address = 0;
      size_log2 = 0;
      head = 0;
      restart_request = 1'b0;
      error_clear_request = 1'b0;
      clear_on_error = 1'b0;
      restart_with_record = 1'b0;
      clear_after_failure = 1'b0;
      failing_before = 1'b0;
      ring_base_active = 0;
      ring_size_active = 0;
      read_percent = 0;
      read_hold = 0;
      chase_tail = 1'b0;
      clear_active = 1'b0;
      clear_flushed = 1'b0;
      flush_countdown = -1;
      count_burst_size = '{default: 0};
      count_stop = '{default: 0};
      count_page_split = '{default: 0};
      count_room_stop = '{default: 0};
      count_room_wait = 0;
      count_ring_wrap = '{default: 0};
      count_head_with_tail = 0;
      count_four_in_flight = 0;
      count_record_stall = 0;
      count_slverr = 0;
      count_decerr = 0;
      count_error_drop = 0;
      count_restart_wait = 0;
      count_clear_collision = 0;
      count_clear_after_failure = 0;
      count_restart_with_record = 0;
      count_soft_clear = 0;
      count_clear_in_flight = 0;
      count_clear_discard = 0;
      count_clear_with_error = 0;
      count_reset_mid_burst = 0;
      count_reset_in_clear = 0;
      count_clear_presented = 0;
      count_reset_in_error = 0;
      count_ring_restart = 0;
      single_case = 1'b0;
      forget_history();
    endfunction

    function void fail(string message);
      errors++;
      if (errors <= ERROR_PRINT_MAX) begin
        $display("tb_result_dma: cycle %0d: %s", now, message);
      end
      if (errors == ERROR_STOP) begin
        $display("tb_result_dma: stopped after %0d errors", errors);
        $display("TEST FAILED");
        $fatal(1, "tb_result_dma: %0d errors", errors);
      end
    endfunction

    function void check(bit condition, string message);
      checks++;
      if (!condition) fail(message);
    endfunction

    function void forget_history();
      awvalid_before = 1'b0;
      awready_before = 1'b0;
      busy_before = 1'b0;
      clear_active_before = 1'b0;
      owed_history = '{default: 1'b0};
      empty_history = '{default: 1'b1};
      issue_wait = 0;
      last_issue = 0;
      error_cycles = 0;
      tail_deadlines.delete();
      written_before.delete();
      dropped_before.delete();
      errors_before.delete();
      w_gap = 0;
      written_seen = 0;
      dropped_seen = 0;
      response_errors_seen = 0;
      tail_seen = 0;
      tail_checked = 0;
      heads.delete();
      for (int i = 0; i < HEAD_HISTORY; i++) heads.push_back(head);
    endfunction

    // Read records as the host, up to the tail that the block shows
    function void host_read(int unsigned count);
      for (int unsigned i = 0; i < count; i++) begin
        int unsigned index = model.wrap(head + i);
        cq_record_t  seen;
        seen = slave.read_record(model.address_of(index));
        if (!model.ring_valid.exists(index)) begin
          fail($sformatf("host reads index %0d below the tail, which no OKAY burst wrote", index));
        end else begin
          check(seen === model.ring[index].record, $sformatf(
                "host reads index %0d as %h, expected record %0d %h",
                index,
                seen,
                model.ring[index].serial,
                model.ring[index].record
                ));
        end
      end
      head = model.wrap(head + count);
    endfunction

    // Drive the ring settings for this cycle
    function void drive_ring(output cq_ring_ctrl_t ring);
      int unsigned tail_now;
      int unsigned unread;
      tail_now = int'(vif.dma_regs_status.tail);
      unread   = model.wrap(longint'(tail_now) + model.ring_records() - head);
      if (read_hold != 0 || restart_request) begin
        if (read_hold != 0) read_hold--;
      end else if (chase_tail && tail_now != tail_seen && unread != 0) begin
        host_read(unread);
        count_head_with_tail++;
      end else if (unread != 0 && $urandom_range(99) < read_percent) begin
        host_read($urandom_range(unread, 1));
      end
      tail_seen = tail_now;
      // New settings appear the cycle after the restart pulse, as the register block gives them
      ring = '0;
      ring.base = ring_base_active[AXI_ADDR_W-1:5];
      ring.size = RING_SIZE_W'(ring_size_active);
      ring.head = RING_INDEX_W'(head);
      if (restart_request && (source.valid == restart_with_record)) begin
        ring.restart = 1'b1;
        restart_request = 1'b0;
        read_hold = 3;
        ring_base_active = base_address;
        ring_size_active = size_log2;
      end

      // Clear the error only where software would see the bit clear, unless a meeting is wanted
      if (error_clear_request && !source.valid &&
          (!clear_on_error || slave.bvalid && slave.bresp != AXI_RESP_OKAY) &&
          (failing_before == clear_after_failure)) begin
        ring.error_clear = 1'b1;
        error_clear_request = 1'b0;
      end
    endfunction

    // Drive the soft clear for this cycle: flush after the delay, end once busy falls
    function void drive_clear(output cq_clear_t clear, output bit flush_now);
      flush_now = 1'b0;
      if (clear_active) begin
        if (!clear_flushed && flush_countdown == 0) begin
          flush_now = 1'b1;
          clear_flushed = 1'b1;
        end else if (clear_flushed && flush_countdown < -2 && !busy_before) begin
          clear_active  = 1'b0;
          clear_flushed = 1'b0;
        end
        flush_countdown--;
      end
      clear.active = clear_active;
      clear.flush  = flush_now;
    endfunction

    // One clock cycle: drive, let the block settle, check, then take the edge
    task cycle();
      cq_ring_ctrl_t ring;
      cq_clear_t clear;
      bit flush_now;
      logic record_valid;
      cq_record_t record;
      logic record_last;
      logic awready;
      logic wready;
      logic bvalid;
      logic [1:0] bresp;

      drive_clear(clear, flush_now);
      if (flush_now) source.empty_queue();
      source.hold = clear_flushed || restart_request && !restart_with_record || error_clear_request;
      source.drive(record_valid, record, record_last);
      slave.drive(awready, wready, bvalid, bresp);
      drive_ring(ring);

      vif.regs_dma_ring = ring;
      vif.seq_dma_clear = clear;
      vif.obs_dma_record_valid = record_valid;
      vif.obs_dma_record = record;
      vif.obs_dma_record_last = record_last;
      vif.m_axi_awready = awready;
      vif.m_axi_wready = wready;
      vif.m_axi_bvalid = bvalid;
      vif.m_axi_bresp = bresp;
      vif.m_axi_bid = AXI_ID_W'($urandom());
      #1;
      score(ring, clear);
      @(posedge vif.clk);
      #1;
      now++;
    endtask

    // Check the outputs of this cycle and step the model through its events in order
    function void score(cq_ring_ctrl_t ring, cq_clear_t clear);
      bit             aw_new;
      bit             aw_fire;
      bit             w_fire;
      bit             b_fire;
      bit             record_fire;
      string          message;
      dma_burst       burst;
      dma_burst       owner;
      dma_stop_e      stop;
      int unsigned    ready_count;
      bit             owed_now;
      bit             free_to_issue;
      cq_dma_status_t status;
      int unsigned    tail_before;

      status = vif.dma_regs_status;
      aw_new = vif.m_axi_awvalid && !(awvalid_before && !awready_before);
      aw_fire = vif.m_axi_awvalid && vif.m_axi_awready;
      w_fire = vif.m_axi_wvalid && vif.m_axi_wready;
      b_fire = vif.m_axi_bvalid && vif.m_axi_bready;
      record_fire = vif.obs_dma_record_valid && vif.dma_obs_record_ready;
      heads.push_front(head);
      while (heads.size() > HEAD_HISTORY) void'(heads.pop_back());

      // Check the busy and idle outputs against the state before this cycle
      owed_now = vif.m_axi_awvalid || model.bursts.size() != 0;
      check(!(owed_history[0] && owed_history[1] && !vif.dma_seq_busy),
            "dma_seq_busy low with a burst owed");
      check(
          !(vif.dma_seq_busy && !owed_now && !owed_history[0] && !owed_history[1] &&
              !owed_history[2]),
          "dma_seq_busy high with no burst owed");
      check(!(status.idle && !empty_history[0] && !empty_history[1]),
            "idle high with records buffered or a burst owed");
      check(!(!status.idle && empty_history[0] && empty_history[1] && empty_history[2]),
            "idle low with no record buffered and no burst owed");

      // Present a new address
      if (aw_new) begin
        check(!clear_active_before, "new burst address during a soft clear");
        check(last_issue == 0 || now - last_issue >= ISSUE_SPACING, $sformatf(
              "burst issued %0d cycles after the previous one", now - last_issue));
        last_issue = now;
        message = model.present(vif.m_axi_awaddr, vif.m_axi_awlen, heads, burst);
        check(message == "", message);
        if (burst != null) begin
          count_burst_size[burst.records.size()]++;
          count_stop[burst.stop]++;
          if (burst.stop == STOP_PAGE && burst.records.size() < BURST_RECORDS) begin
            count_page_split[burst.records.size()]++;
          end
          if (burst.stop == STOP_ROOM) count_room_stop[burst.records.size()]++;
        end
      end
      if (aw_fire) begin
        message = model.accept_address();
        check(message == "", message);
        if (model.bursts_accepted() == DMA_MAX_BURSTS) count_four_in_flight++;
      end

      // W beats never pause inside a burst, and start soon after their address
      owner = model.beat_owner();
      if (!vif.m_axi_wvalid && owner != null && owner.beats_sent != 0) begin
        fail($sformatf("W beats paused inside the burst at %h", owner.address));
      end
      if (!vif.m_axi_wvalid && owner != null) begin
        w_gap++;
        check(w_gap <= W_GAP_LIMIT, $sformatf(
              "the W beats of the burst at %h wait %0d cycles", owner.address, w_gap));
      end else begin
        w_gap = 0;
      end
      if (w_fire) begin
        message = model.beat(vif.m_axi_wdata, vif.m_axi_wlast);
        check(message == "", message);
      end

      // Ring settings, then responses, soft clear and records. An error clear in the cycle
      // of a failing response is followed by the error state again.
      if (ring.restart) model.restart(base_address, size_log2);
      // A clear in the cycle after a failing response leaves the error set
      if (ring.error_clear && failing_before) begin
        count_clear_after_failure++;
      end else if (ring.error_clear) begin
        model.error_clear();
      end
      if (ring.error_clear && b_fire && vif.m_axi_bresp != AXI_RESP_OKAY) begin
        count_clear_collision++;
      end
      if (ring.restart && record_fire) count_restart_with_record++;
      // Write responses
      tail_before = model.tail;
      if (b_fire) begin
        if (vif.m_axi_bresp == 2'b10) count_slverr++;
        if (vif.m_axi_bresp == 2'b11) count_decerr++;
        message = model.response(vif.m_axi_bresp);
        check(message == "", message);
        if (model.tail < tail_before) count_ring_wrap[model.size_log2]++;
      end

      if (clear.flush) begin
        if (model.buffer.size() != 0) count_clear_discard++;
        model.flush();
      end
      check(!(record_fire && clear_active_before), "record taken during a soft clear");
      error_cycles = (model.error_set && !clear.active) ? error_cycles + 1 : 0;
      check(!(error_cycles > 2 && vif.obs_dma_record_valid && !vif.dma_obs_record_ready),
            "record held while the response error is set");
      if (record_fire) begin
        dma_record_t item;
        item.record = vif.obs_dma_record;
        item.last   = vif.obs_dma_record_last;
        item.serial = int'(vif.obs_dma_record.body[31:0]);
        if (model.error_set) count_error_drop++;
        model.accept(item);
      end
      if (vif.obs_dma_record_valid && !vif.dma_obs_record_ready) count_record_stall++;
      if (model.restart_wait != 0 && model.buffer.size() != 0) count_restart_wait++;

      // An issuable burst must go out soon once nothing holds the bus
      ready_count = model.ready_burst(head, stop);
      free_to_issue = !vif.m_axi_awvalid && !clear.active && !clear_active_before &&
          model.bursts.size() < DMA_MAX_BURSTS && model.beats_owed() == 0;
      if (free_to_issue && ready_count != 0) begin
        issue_wait++;
        check(issue_wait <= ISSUE_WAIT_LIMIT, $sformatf(
              "a burst of %0d records at index %0d waits %0d cycles with the bus free",
              ready_count,
              model.issue,
              issue_wait
              ));
      end else begin
        issue_wait = 0;
      end
      if (model.buffer.size() != 0 && !model.blocked() && model.room(head) == 0) begin
        count_room_wait++;
      end

      // Counts may lag the model but never lead it
      written_seen += status.records_written;
      dropped_seen += status.records_dropped;
      response_errors_seen += status.response_error;
      check(written_seen <= model.written, $sformatf(
            "records written %0d ahead of the model's %0d", written_seen, model.written));
      check(dropped_seen <= model.dropped, $sformatf(
            "records dropped %0d ahead of the model's %0d", dropped_seen, model.dropped));
      check(response_errors_seen <= model.response_errors, $sformatf(
            "%0d response errors reported, the model has %0d",
            response_errors_seen,
            model.response_errors
            ));
      // Counts catch up with the model within a few cycles
      written_before.push_back(model.written);
      dropped_before.push_back(model.dropped);
      errors_before.push_back(model.response_errors);
      if (written_before.size() > COUNT_LAG) begin
        longint unsigned written_due;
        longint unsigned dropped_due;
        longint unsigned errors_due;
        written_due = written_before.pop_front();
        dropped_due = dropped_before.pop_front();
        errors_due  = errors_before.pop_front();
        check(
            written_seen >= written_due && dropped_seen >= dropped_due &&
              response_errors_seen >= errors_due,
            $sformatf(
            "counts %0d written, %0d dropped, %0d errors still below %0d, %0d, %0d after %0d cycles",
            written_seen,
            dropped_seen,
            response_errors_seen,
            written_due,
            dropped_due,
            errors_due,
            COUNT_LAG
            ));
      end

      // The tail moves only to a value that an OKAY response gave, and soon after it
      while (tail_deadlines.size() < model.tail_steps.size()) begin
        tail_deadlines.push_back(now + TAIL_LAG);
      end
      if (int'(status.tail) != tail_checked) begin
        int position = -1;
        foreach (model.tail_steps[i]) begin
          if (position < 0 && model.tail_steps[i] == int'(status.tail)) position = i;
        end
        check(position >= 0, $sformatf("tail moved to %0d, which no response gave", status.tail));
        for (int i = 0; i <= position; i++) begin
          void'(model.tail_steps.pop_front());
          void'(tail_deadlines.pop_front());
        end
        tail_checked = status.tail;
      end
      if (tail_deadlines.size() != 0 && tail_deadlines[0] <= now) begin
        fail($sformatf(
             "tail not at %0d %0d cycles after its response", model.tail_steps[0], TAIL_LAG));
        void'(model.tail_steps.pop_front());
        void'(tail_deadlines.pop_front());
      end

      // Keep the history for the next cycle
      for (int i = STATUS_LAG; i > 0; i--) begin
        owed_history[i]  = owed_history[i-1];
        empty_history[i] = empty_history[i-1];
      end
      owed_history[0] = vif.m_axi_awvalid && !aw_fire || model.bursts.size() != 0;
      empty_history[0] = model.empty();
      awvalid_before = vif.m_axi_awvalid;
      failing_before = b_fire && vif.m_axi_bresp != AXI_RESP_OKAY;
      awready_before = vif.m_axi_awready;
      busy_before = vif.dma_seq_busy;
      clear_active_before = clear.active;
      source.observe(vif.dma_obs_record_ready);
      slave.observe(aw_fire, vif.m_axi_awaddr, vif.m_axi_awlen, w_fire, vif.m_axi_wdata, b_fire);
    endfunction

    // Compare the tail and the counts once nothing is moving
    function void compare_quiet(string label);
      check(int'(vif.dma_regs_status.tail) == model.tail, $sformatf(
            "%s: tail %0d, expected %0d", label, vif.dma_regs_status.tail, model.tail));
      check(written_seen == model.written, $sformatf(
            "%s: %0d records written, expected %0d", label, written_seen, model.written));
      check(dropped_seen == model.dropped, $sformatf(
            "%s: %0d records dropped, expected %0d", label, dropped_seen, model.dropped));
      check(response_errors_seen == model.response_errors, $sformatf(
            "%s: %0d response errors, expected %0d",
            label,
            response_errors_seen,
            model.response_errors
            ));
      model.tail_steps.delete();
      tail_deadlines.delete();
    endfunction

    task run(int unsigned cycles);
      repeat (cycles) cycle();
    endtask

    // Send everything queued and wait until every burst has answered. With a full ring the
    // records that find no room stay buffered.
    task drain(string label, bit allow_full = 1'b0);
      int unsigned waited = 0;
      int unsigned quiet = 0;
      while (quiet < 4) begin
        cycle();
        waited++;
        if (source.idle() && model.bursts.size() == 0 && slave.idle() &&
            !vif.m_axi_awvalid && (model.buffer.size() == 0 ||
                                   allow_full && model.room(
                head
            ) == 0 || model.error_set)) begin
          quiet++;
        end else begin
          quiet = 0;
        end
        if (waited > DRAIN_LIMIT) begin
          fail($sformatf(
               "%s: not drained after %0d cycles (%0d buffered, %0d bursts owed)",
               label,
               waited,
               model.buffer.size(),
               model.bursts.size()
               ));
          return;
        end
      end
      if (model.buffer.size() == 0) begin
        check(vif.dma_regs_status.idle, $sformatf("%s: idle low after the drain", label));
      end
      compare_quiet(label);
      $display("tb_result_dma: cycle %0d: %s done, tail %0d, %0d written, %0d dropped", now, label,
               model.tail, model.written, model.dropped);
    endtask

    task wait_until_bursts(int unsigned accepted, string label);
      int unsigned waited = 0;
      while (!(model.bursts_accepted() == accepted && model.beats_owed() == 0)) begin
        cycle();
        waited++;
        if (waited > DRAIN_LIMIT) begin
          fail($sformatf("%s: %0d bursts in flight never reached", label, accepted));
          return;
        end
      end
    endtask

    // Set new ring settings while the block is idle, as an accepted register write does
    task set_ring(longint unsigned base, int unsigned size);
      check(vif.dma_regs_status.idle, "ring settings written while not idle");
      check(model.empty(), "ring settings written with records buffered");
      base_address = base;
      size_log2 = size;
      restart_request = 1'b1;
      head = 0;
      while (restart_request) cycle();
      count_ring_restart++;
      run(3);
      check(vif.dma_regs_status.tail == '0, "tail not 0 after a ring restart");
    endtask

    function void set_bus(int unsigned awready_low, int unsigned wready_low, int unsigned b_delay);
      slave.awready_low_percent = awready_low;
      slave.wready_low_percent = wready_low;
      slave.b_delay_max = b_delay;
    endfunction

    task error_clear();
      error_clear_request = 1'b1;
      while (error_clear_request) cycle();
    endtask

    task soft_clear(int unsigned flush_delay);
      clear_active = 1'b1;
      clear_flushed = 1'b0;
      flush_countdown = int'(flush_delay);
      count_soft_clear++;
      if (model.bursts.size() != 0) count_clear_in_flight++;
      if (model.error_set) count_clear_with_error++;
    endtask

    task wait_clear_done(string label);
      int unsigned waited = 0;
      while (clear_active) begin
        cycle();
        waited++;
        if (waited > DRAIN_LIMIT) begin
          fail($sformatf("%s: the soft clear never ended", label));
          return;
        end
      end
      check(model.bursts.size() == 0, $sformatf("%s: clear ended with bursts owed", label));
    endtask

    // Reset in the middle of traffic, then offer a record in the first cycle after it
    task reset_block(int unsigned cycles);
      vif.rst_n = 1'b0;
      model.reset();
      slave.reset();
      source.empty_queue();
      clear_active = 1'b0;
      clear_flushed = 1'b0;
      restart_request = 1'b0;
      error_clear_request = 1'b0;
      head = 0;
      forget_history();
      failing_before = 1'b0;
      repeat (cycles) begin
        vif.regs_dma_ring = '0;
        vif.regs_dma_ring.base = ring_base_active[AXI_ADDR_W-1:5];
        vif.regs_dma_ring.size = RING_SIZE_W'(ring_size_active);
        vif.seq_dma_clear = '0;
        vif.obs_dma_record_valid = 1'b0;
        vif.obs_dma_record = '0;
        vif.obs_dma_record_last = 1'b0;
        vif.m_axi_awready = 1'b0;
        vif.m_axi_wready = 1'b0;
        vif.m_axi_bvalid = 1'b0;
        vif.m_axi_bresp = '0;
        vif.m_axi_bid = '0;
        @(posedge vif.clk);
        #1;
        now++;
      end
      vif.rst_n = 1'b1;
    endtask

    // Test cases
    task case_basic();
      $display("tb_result_dma: random results with bus backpressure");
      set_bus(30, 30, 60);
      set_ring(longint'(64'h12_3456_7000), 6);
      source.gap_percent = 30;
      read_percent = 20;
      source.add_random_results(300);
      drain("random results");
    endtask

    task case_heavy_backpressure();
      $display("tb_result_dma: half the ready cycles low and long response delays");
      set_bus(50, 50, 300);
      set_ring(longint'(64'h0f_0000_0f00), 5);
      source.gap_percent = 5;
      read_percent = 10;
      source.add_random_results(500);
      drain("heavy backpressure");
    endtask

    task case_page_boundary();
      $display("tb_result_dma: 4 KiB boundary at every record offset");
      set_bus(0, 0, 4);
      read_percent = 50;
      source.gap_percent = 0;
      for (int unsigned offset = 0; offset < BURST_RECORDS; offset++) begin
        set_ring(longint'(64'h40_0000_1000) - longint'(RECORD_BYTES * offset), 8);
        source.add_result(4);
        source.add_result(4);
        source.add_result(1);
        drain($sformatf("page boundary %0d records ahead", offset));
      end
      set_bus(40, 40, 30);
      source.gap_percent = 10;
      set_ring(longint'(64'h00_8000_0fe0), 9);
      source.add_random_results(400);
      drain("page boundaries at random offsets");
    endtask

    task case_ring_wrap();
      int unsigned sizes[4] = '{RING_SIZE_MIN, 3, 4, 7};
      $display("tb_result_dma: ring wrap at several sizes");
      foreach (sizes[i]) begin
        set_bus(20, 20, 20);
        read_percent = 40;
        source.gap_percent = 20;
        set_ring(longint'(64'h01_0000_0000) + longint'(i * 8192), sizes[i]);
        source.add_random_results(5 * (1 << sizes[i]) + 7);
        drain($sformatf("ring of 2^%0d records", sizes[i]));
      end
      set_ring(longint'(64'hff_fff0_0000), RING_SIZE_MAX);
      source.add_random_results(40);
      drain("largest ring");
    endtask

    // Leave the given room, then offer a full burst
    task case_room();
      $display("tb_result_dma: free room of 0 to 3 records");
      set_bus(0, 0, 3);
      source.gap_percent = 0;
      for (int room = BURST_RECORDS - 1; room >= 0; room--) begin
        read_percent = 0;
        set_ring(longint'(64'h02_0000_0000), 4);
        source.add_random_results(15 - room);
        drain($sformatf("ring filled to %0d free", room));
        check(model.room(head) == room, $sformatf("room %0d, expected %0d", model.room(head), room
              ));
        source.add_result(4);
        source.add_result(2);
        drain($sformatf("burst against %0d free", room), 1'b1);
        run(40);
        check(model.buffer.size() != 0, "records issued into a full ring");
        read_percent = 30;
        drain($sformatf("room %0d freed", room));
      end
    endtask

    task case_short_results();
      $display("tb_result_dma: results ending inside a burst");
      set_bus(10, 10, 10);
      read_percent = 60;
      set_ring(longint'(64'h03_0000_0000), 6);
      for (int i = 0; i < 40; i++) begin
        source.add_result($urandom_range(3, 1));
        run($urandom_range(30, 1));
      end
      drain("short results");
    endtask

    task case_head_with_tail();
      $display("tb_result_dma: head written in the cycle the tail advances");
      set_bus(20, 20, 40);
      source.gap_percent = 10;
      read_percent = 0;
      chase_tail = 1'b1;
      set_ring(longint'(64'h04_0000_0000), 3);
      source.add_random_results(200);
      drain("head chasing the tail");
      chase_tail = 1'b0;
    endtask

    task case_full_ring();
      $display("tb_result_dma: full ring, then room freed");
      set_bus(10, 10, 10);
      source.gap_percent = 0;
      read_percent = 0;
      set_ring(longint'(64'h05_0000_0000), RING_SIZE_MIN);
      source.add_random_results(40);
      run(400);
      check(model.room(head) == 0, "ring not full");
      check(!source.idle(), "every record taken although the ring and buffer are full");
      for (int i = 0; i < 6; i++) begin
        host_read(model.wrap(longint'(vif.dma_regs_status.tail) + model.ring_records() - head));
        run(60);
      end
      read_percent = 50;
      drain("full ring freed");
    endtask

    // Four bursts in flight, one of them answered with an error
    task case_error(int unsigned failing, logic [1:0] resp);
      int unsigned first_burst;
      int unsigned tail_start;
      longint unsigned dropped_start;
      $display("tb_result_dma: error response on burst %0d of four in flight", failing);
      set_bus(0, 0, 0);
      read_percent = 100;
      source.gap_percent = 0;
      set_ring(longint'(64'h06_0000_0000), 6);
      tail_start = model.tail;
      dropped_start = model.dropped;
      first_burst = slave.bursts_seen;
      slave.hold_responses = 1'b1;
      slave.resp_plan[first_burst+failing] = resp;
      repeat (4) source.add_result(4);
      source.add_result(2);
      wait_until_bursts(4, "error case");
      run(20);
      check(model.buffer.size() == 2, "two records not buffered behind four bursts");
      slave.hold_responses = 1'b0;
      source.add_result(3);
      drain("error response");
      check(model.tail == tail_start + 4 * failing, $sformatf(
            "tail %0d after the error, expected %0d", model.tail, tail_start + 4 * failing));
      check(
          model.dropped - dropped_start == longint'(4 * (4 - failing) + 2 + 3), $sformatf(
          "%0d records dropped, expected %0d", model.dropped - dropped_start, 4 * (4 - failing) + 5
          ));
      error_clear();
      source.add_random_results(30);
      drain("restart after the error");
      slave.resp_plan.delete();
    endtask

    task case_error_clear_outstanding();
      int unsigned first_burst;
      $display("tb_result_dma: error cleared while responses are outstanding");
      set_bus(0, 0, 0);
      read_percent = 100;
      source.gap_percent = 0;
      set_ring(longint'(64'h07_0000_0000), 6);
      first_burst = slave.bursts_seen;
      slave.hold_responses = 1'b1;
      slave.resp_plan[first_burst] = 2'b10;
      repeat (4) source.add_result(4);
      wait_until_bursts(4, "error clear case");
      slave.response_credit = 1;
      slave.hold_responses  = 1'b0;
      while (!model.error_set) cycle();
      error_clear();
      source.add_result(4);
      source.add_result(1);
      run(150);
      check(model.bursts.size() == 3, "older bursts answered while held");
      slave.response_credit = -1;
      drain("restart after the late responses");
      check(model.tail == 5, $sformatf("tail %0d after the restart, expected 5", model.tail));
      source.add_random_results(20);
      drain("traffic after the restart");
      slave.resp_plan.delete();
    endtask

    // Software clears the error in the cycle that a later burst fails
    task case_error_clear_collision();
      int unsigned first_burst;
      $display("tb_result_dma: error clear in the cycle of another failed response");
      set_bus(0, 0, 0);
      read_percent = 100;
      source.gap_percent = 0;
      set_ring(longint'(64'h0e_0000_0000), 6);
      first_burst = slave.bursts_seen;
      slave.hold_responses = 1'b1;
      slave.resp_plan[first_burst] = 2'b10;
      slave.resp_plan[first_burst+1] = 2'b11;
      slave.resp_plan[first_burst+2] = 2'b10;
      repeat (3) source.add_result(4);
      wait_until_bursts(3, "error clear collision");
      slave.response_credit = 1;
      slave.hold_responses  = 1'b0;
      while (!model.error_set) cycle();
      run(5);
      clear_on_error = 1'b1;
      error_clear_request = 1'b1;
      slave.response_credit = 1;
      while (error_clear_request) cycle();
      clear_on_error = 1'b0;
      check(model.error_set, "error state left by a clear that met a failed response");
      run(5);
      clear_after_failure   = 1'b1;
      error_clear_request   = 1'b1;
      slave.response_credit = 1;
      while (error_clear_request) cycle();
      clear_after_failure = 1'b0;
      check(model.error_set, "error state left by a clear in the cycle after a failure");
      source.add_random_results(12);
      slave.response_credit = -1;
      drain("records dropped after the lost clear");
      error_clear();
      source.add_random_results(12);
      drain("records written after the second clear");
      check(model.tail == 12, $sformatf("tail %0d after the second clear, expected 12", model.tail
            ));
      slave.resp_plan.delete();
    endtask

    // A burst from before the error clear fails while new records wait for the restart
    task case_error_after_clear();
      int unsigned first_burst;
      longint unsigned dropped_start;
      $display("tb_result_dma: failure from before an error clear, during the restart wait");
      set_bus(0, 0, 0);
      read_percent = 100;
      source.gap_percent = 0;
      set_ring(longint'(64'h10_0000_0000), 6);
      dropped_start = model.dropped;
      first_burst = slave.bursts_seen;
      slave.hold_responses = 1'b1;
      slave.resp_plan[first_burst] = 2'b10;
      slave.resp_plan[first_burst+2] = 2'b11;
      repeat (4) source.add_result(4);
      wait_until_bursts(4, "error after clear");
      slave.response_credit = 1;
      slave.hold_responses  = 1'b0;
      while (!model.error_set) cycle();
      error_clear();
      source.add_result(4);
      source.add_result(2);
      run(40);
      check(model.buffer.size() == 6, "records since the clear not buffered");
      slave.response_credit = -1;
      drain("failure during the restart wait");
      check(model.error_set, "no error state after a late failure");
      check(model.dropped - dropped_start == 22, $sformatf(
            "%0d records dropped, expected 16 in flight and 6 buffered since the clear",
            model.dropped - dropped_start
            ));
      error_clear();
      source.add_random_results(10);
      drain("records written after the second clear");
      check(model.tail == 10, $sformatf("tail %0d, expected 10", model.tail));
      slave.resp_plan.delete();
    endtask

    // The slave takes an address only after a beat of its burst
    task case_awready_after_w();
      $display("tb_result_dma: awready held until W beats arrive");
      set_bus(20, 20, 20);
      slave.awready_after_w = 1'b1;
      read_percent = 40;
      source.gap_percent = 10;
      set_ring(longint'(64'h11_0000_0f80), 5);
      source.add_random_results(120);
      drain("awready after W");
      slave.awready_after_w = 1'b0;
    endtask

    // A burst frees a place in flight just before the next one fails, with records waiting
    task case_error_issue_race();
      int unsigned first_burst;
      $display("tb_result_dma: failing response as a freed place lets a new burst go");
      set_bus(0, 0, 0);
      read_percent = 100;
      source.gap_percent = 0;
      for (int gap = 0; gap < 6; gap++) begin
        set_ring(longint'(64'h13_0000_0000) + longint'(gap * 4096), 6);
        first_burst = slave.bursts_seen;
        slave.hold_responses = 1'b1;
        slave.resp_plan[first_burst+1] = 2'b11;
        repeat (8) source.add_result(4);
        wait_until_bursts(4, "error issue race");
        run(20);
        slave.hold_responses  = 1'b0;
        slave.response_credit = 1;
        run(gap + 1);
        slave.response_credit = 1;
        run(10);
        slave.response_credit = -1;
        drain($sformatf("failure %0d cycles after a freed place", gap + 1));
        error_clear();
        source.add_random_results(8);
        drain("records after the race");
        slave.resp_plan.delete();
      end
    endtask

    // Random traffic with random failures, error clears and soft clears
    task case_random_mix();
      $display("tb_result_dma: random failures, error clears and soft clears under traffic");
      set_bus(30, 30, 80);
      read_percent = 30;
      source.gap_percent = 20;
      set_ring(longint'(64'h12_0000_0e00), 5);
      slave.error_percent = 3;
      for (int round = 0; round < 40; round++) begin
        source.add_random_results($urandom_range(30, 5));
        run($urandom_range(120, 20));
        if (model.error_set && $urandom_range(1)) error_clear();
        if ($urandom_range(3) == 0 && !clear_active) begin
          soft_clear($urandom_range(12, 1));
          wait_clear_done("soft clear in the mix");
        end
      end
      slave.error_percent = 0;
      drain("random mix");
      if (model.error_set) error_clear();
      source.add_random_results(20);
      drain("after the random mix");
    endtask

    task case_soft_clear();
      longint unsigned discarded_start;
      $display("tb_result_dma: soft clear with bursts in flight");
      set_bus(0, 50, 0);
      read_percent = 50;
      source.gap_percent = 0;
      set_ring(longint'(64'h08_0000_0000), 7);
      slave.hold_responses = 1'b1;
      repeat (4) source.add_result(4);
      source.add_result(3);
      wait_until_bursts(4, "soft clear case");
      run(10);
      discarded_start = model.discarded;
      soft_clear(6);
      source.add_result(2);
      run(40);
      slave.hold_responses = 1'b0;
      slave.b_delay_max = 200;
      wait_clear_done("soft clear");
      check(model.discarded - discarded_start >= 3, "buffered records not discarded by the flush");
      set_bus(30, 30, 100);
      source.add_random_results(60);
      run(100);
      soft_clear($urandom_range(20, 1));
      wait_clear_done("soft clear under traffic");
      source.add_random_results(30);
      drain("traffic after the soft clears");
    endtask

    // The flush meets an address that is presented and not yet accepted
    task case_clear_presented();
      int unsigned waited = 0;
      $display("tb_result_dma: soft clear while an address waits for awready");
      set_bus(100, 0, 10);
      read_percent = 50;
      source.gap_percent = 0;
      set_ring(longint'(64'h14_0000_0000), 6);
      source.add_result(4);
      source.add_result(4);
      source.add_result(3);
      while (!vif.m_axi_awvalid) begin
        cycle();
        waited++;
        if (waited > DRAIN_LIMIT) begin
          fail("no address presented");
          return;
        end
      end
      run(6);
      soft_clear(2);
      run(12);
      check(vif.m_axi_awvalid, "address withdrawn during the clear");
      count_clear_presented++;
      slave.awready_low_percent = 0;
      wait_clear_done("soft clear with an address waiting");
      source.add_random_results(12);
      drain("traffic after the clear with an address waiting");
    endtask

    task case_clear_with_error();
      int unsigned first_burst;
      $display("tb_result_dma: soft clear while a response error is set");
      set_bus(0, 0, 0);
      read_percent = 100;
      set_ring(longint'(64'h09_0000_0000), 5);
      first_burst = slave.bursts_seen;
      slave.resp_plan[first_burst] = 2'b11;
      slave.hold_responses = 1'b1;
      source.add_result(4);
      source.add_result(4);
      wait_until_bursts(2, "clear with error");
      slave.response_credit = 1;
      slave.hold_responses  = 1'b0;
      while (!model.error_set) cycle();
      soft_clear(4);
      run(20);
      slave.response_credit = -1;
      wait_clear_done("soft clear with the error set");
      check(model.error_set, "error cleared by the soft clear");
      source.add_random_results(10);
      drain("records dropped after the clear");
      set_ring(longint'(64'h09_0001_0000), 4);
      check(model.error_set, "error cleared by a ring restart");
      source.add_random_results(5);
      drain("records dropped after a ring restart");
      error_clear();
      source.add_random_results(20);
      drain("records written after the error clear");
      slave.resp_plan.delete();
    endtask

    task case_reset();
      int unsigned waited = 0;
      $display("tb_result_dma: reset in the middle of a burst");
      set_bus(20, 60, 50);
      read_percent = 50;
      source.gap_percent = 0;
      set_ring(longint'(64'h0a_0000_0000), 6);
      source.add_random_results(100);
      while (!(model.beat_owner() != null && model.beat_owner().beats_sent > 1)) begin
        cycle();
        waited++;
        if (waited > DRAIN_LIMIT) begin
          fail("no burst reached its second beat");
          return;
        end
      end
      count_reset_mid_burst++;
      reset_block(3);
      source.add_random_results(30);
      drain("traffic after the reset");

      // Reset during a soft clear with bursts owed
      slave.hold_responses = 1'b1;
      source.add_random_results(20);
      wait_until_bursts(4, "reset in a clear");
      soft_clear(3);
      run(10);
      slave.hold_responses = 1'b0;
      reset_block(2);
      count_reset_in_clear++;
      source.add_random_results(20);
      drain("traffic after a reset in a clear");

      // Reset in the error state with responses owed
      slave.hold_responses = 1'b1;
      slave.resp_plan[slave.bursts_seen] = 2'b10;
      source.add_random_results(24);
      wait_until_bursts(4, "reset in the error state");
      slave.response_credit = 1;
      slave.hold_responses  = 1'b0;
      while (!model.error_set) cycle();
      run(2);
      reset_block(2);
      count_reset_in_error++;
      slave.response_credit = -1;
      slave.resp_plan.delete();
      source.add_random_results(20);
      drain("traffic after a reset in the error state");
    endtask

    task case_restart_idle();
      $display("tb_result_dma: ring restart while idle");
      set_bus(10, 10, 10);
      read_percent = 20;
      set_ring(longint'(64'h0b_0000_0000), 5);
      source.add_random_results(21);
      drain("before the restart");
      set_ring(longint'(64'h0c_0000_0fa0), 3);
      source.add_random_results(21);
      drain("after the restart");
      host_read(model.wrap(longint'(vif.dma_regs_status.tail) + model.ring_records() - head));
      read_percent = 0;
      source.add_random_results(3);
      drain("unread records");
      set_ring(longint'(64'h0d_0000_0000), 4);
      source.add_random_results(10);
      read_percent = 30;
      drain("restart with unread records");
      source.add_result(3);
      restart_with_record = 1'b1;
      set_ring(longint'(64'h0d_0001_0000), 3);
      restart_with_record = 1'b0;
      drain("restart in the cycle a record is taken");
    endtask

    task run_all();
      string name;
      reset_block(4);
      if ($value$plusargs("case=%s", name)) begin
        single_case = 1'b1;
        case (name)
          "error_issue_race": case_error_issue_race();
          default: fail($sformatf("no test case named %s", name));
        endcase
        return;
      end
      case_basic();
      case_page_boundary();
      case_ring_wrap();
      case_room();
      case_short_results();
      case_head_with_tail();
      case_full_ring();
      case_error(0, 2'b10);
      case_error(1, 2'b11);
      case_error(3, 2'b10);
      case_error_clear_outstanding();
      case_soft_clear();
      case_clear_presented();
      case_clear_with_error();
      case_reset();
      case_restart_idle();
      case_error_clear_collision();
      case_error_after_clear();
      case_awready_after_w();
      case_random_mix();
      case_heavy_backpressure();
    endtask

    function void require(string name, int unsigned count);
      string padded = name;
      while (padded.len() < 44) padded = {padded, " "};
      $display("tb_result_dma:   %s %0d", padded, count);
      if (count == 0 && !single_case) fail($sformatf("scenario never happened: %s", name));
    endfunction

    function bit report();
      $display("tb_result_dma: scenario counts");
      for (int n = 1; n <= BURST_RECORDS; n++) begin
        require($sformatf("bursts of %0d records", n), count_burst_size[n]);
      end
      for (int n = 1; n < BURST_RECORDS; n++) begin
        require($sformatf("bursts cut to %0d by a 4 KiB boundary", n), count_page_split[n]);
        require($sformatf("bursts cut to %0d by the free room", n), count_room_stop[n]);
      end
      require("bursts cut by the ring end", count_stop[STOP_RING_END]);
      require("short bursts at the end of a result", count_stop[STOP_RESULT_END]);
      require("cycles with no free room", count_room_wait);
      require("wraps of a ring of 4 records", count_ring_wrap[RING_SIZE_MIN]);
      require("wraps of a ring of 8 records", count_ring_wrap[3]);
      require("head written as the tail moved", count_head_with_tail);
      require("cycles with four bursts in flight", count_four_in_flight);
      require("cycles with the record port stalled", count_record_stall);
      require("SLVERR responses", count_slverr);
      require("DECERR responses", count_decerr);
      require("records dropped on arrival", count_error_drop);
      require("cycles waiting for a restart", count_restart_wait);
      require("error clears meeting a failed response", count_clear_collision);
      require("error clears the cycle after a failure", count_clear_after_failure);
      require("ring restarts meeting a record", count_restart_with_record);
      require("soft clears", count_soft_clear);
      require("soft clears with bursts in flight", count_clear_in_flight);
      require("flushes that discarded records", count_clear_discard);
      require("soft clears with the error set", count_clear_with_error);
      require("flushes with an address waiting", count_clear_presented);
      require("resets in mid-burst", count_reset_mid_burst);
      require("resets during a soft clear", count_reset_in_clear);
      require("resets in the error state", count_reset_in_error);
      require("ring restarts", count_ring_restart);
      $display("tb_result_dma: %0d cycles, %0d checks, %0d errors", now, checks, errors);
      return errors == 0;
    endfunction
  endclass

endpackage
