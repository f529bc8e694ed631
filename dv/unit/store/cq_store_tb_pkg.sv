// Store unit testbench classes

package cq_store_tb_pkg;

  import cq_pkg::*;
  import cq_store_model_pkg::*;

  localparam int unsigned OUTSTANDING_MAX = 16;
  localparam int unsigned ERROR_PRINT_MAX = 20;

  // Read waiting for its channel write and write-back
  typedef struct packed {
    cq_bank_t        tag;
    logic [CB_W-1:0] block;
    logic [63:0]     chan_due;
    logic [63:0]     due;
    logic            chan_wanted;
    logic [31:0]     phase_id;
  } read_record_t;

  // Check-message write waiting to be sent
  typedef struct packed {
    cq_bank_t         tag;
    logic [ROW_W-1:0] row;
    logic [63:0]      due;
  } cmsg_record_t;

  // Random settings of one phase
  class store_phase_plan;
    rand int unsigned              reads              [NUM_PROC];
    rand int unsigned              issue_percent;
    rand bit                       focus;
    rand int unsigned              hot_blocks;
    rand int unsigned              delay_max;
    rand int unsigned              long_delay_percent;
    rand bit                       slow_tail;
    rand bit          [WINDOW-1:0] slot_used;
    rand bit          [WINDOW-1:0] owner_even;
    rand bit          [WINDOW-1:0] owner_odd;

    constraint reads_c {
      foreach (reads[i])
      reads[i] inside {[0 : 48]};
    }
    constraint issue_c {issue_percent inside {[25 : 100]};}
    constraint hot_c {
      hot_blocks inside {[1 : COL_BLOCKS]};
      focus -> hot_blocks <= 3;
    }
    constraint delay_c {
      delay_max inside {[1 : 10]};
      long_delay_percent inside {[0 : 10]};
    }
    constraint slots_c {slot_used != '0;}
  endclass

  // One window processor seen from the store
  class store_proc_agent;
    int unsigned      index;
    logic             side;
    cq_bank_t         allowed            [$];
    cq_bank_t         cmsg_allowed       [$];
    int unsigned      reads_left;
    int unsigned      issue_percent;
    int unsigned      hot_blocks;
    int unsigned      hot_base;
    int unsigned      delay_min;
    int unsigned      delay_max;
    int unsigned      long_delay_percent;
    bit               slow_tail;
    int unsigned      phase_id;
    bit               force_issue;
    bit               request_active;
    cq_var_read_req_t request;
    read_record_t     outstanding        [$];
    cmsg_record_t     cmsg_queue         [$];

    function new(int unsigned index);
      this.index = index;
      flush();
    endfunction

    // Drop everything in flight, as a reset does
    function void flush();
      request_active = 1'b0;
      request = '0;
      reads_left = 0;
      outstanding.delete();
      cmsg_queue.delete();
      allowed.delete();
      cmsg_allowed.delete();
      force_issue = 1'b0;
    endfunction

    // Lose the reads in flight but keep the phase, so reads start again right after reset
    function void restart();
      request_active = 1'b0;
      outstanding.delete();
      cmsg_queue.delete();
      force_issue = 1'b1;
    endfunction

    // Take the banks of this phase: one side, and the slots that the plan gives this processor
    function void start_phase(store_phase_plan plan, cq_phase_e phase, int unsigned id,
                              bit newest_valid, int unsigned newest_slot);
      side = proc_side(index, phase);
      phase_id = id;
      allowed.delete();
      cmsg_allowed.delete();
      for (int slot = 0; slot < WINDOW; slot++) begin
        bit owner = (index % 2 == 0) ? plan.owner_even[slot] : plan.owner_odd[slot];
        if (plan.slot_used[slot] && (NUM_PROC <= 2 || owner == 1'(index / 2))) begin
          allowed.push_back('{side: side, slot: SLOT_W'(slot)});
          // Only processor 0 owns check rows of the newest round
          if (index == 0 || !newest_valid || slot != int'(newest_slot)) begin
            cmsg_allowed.push_back('{side: side, slot: SLOT_W'(slot)});
          end
        end
      end
      reads_left = (allowed.size() != 0) ? plan.reads[index] : 0;
      issue_percent = plan.issue_percent;
      hot_blocks = plan.hot_blocks;
      hot_base = $urandom_range(COL_BLOCKS - 1);
      delay_min = 1;
      delay_max = plan.delay_max;
      long_delay_percent = plan.long_delay_percent;
      slow_tail = plan.slow_tail;
    endfunction

    function logic [CB_W-1:0] pick_block();
      return CB_W'((hot_base + $urandom_range(hot_blocks - 1)) % COL_BLOCKS);
    endfunction

    static function cq_post_word_t random_post();
      cq_post_word_t word;
      for (int lane = 0; lane < CIRC; lane++) begin
        word[lane] = cq_post_t'(int'($urandom_range(2 * POST_MAX)) - int'(POST_MAX));
      end
      return word;
    endfunction

    static function cq_chan_word_t random_chan();
      cq_chan_word_t word;
      for (int lane = 0; lane < CIRC; lane++) begin
        word[lane] = cq_prior_t'(int'($urandom_range(2 * PRIOR_MAX)) - int'(PRIOR_MAX));
      end
      return word;
    endfunction

    static function cq_cmsg_word_t random_cmsg();
      cq_cmsg_word_t word;
      for (int lane = 0; lane < CIRC; lane++) begin
        word[lane] = CMSG_W'({$urandom(), $urandom()});
      end
      return word;
    endfunction

    // Fields of an idle port carry junk, which the store must ignore
    static function cq_bank_t random_tag();
      return cq_bank_t'($urandom());
    endfunction

    // Choose this cycle's requests
    function void drive(longint unsigned now, output cq_var_read_req_t var_req,
                        output cq_post_write_t post_write, output cq_chan_write_t chan_write,
                        output cq_row_req_t cmsg_req, output cq_cmsg_write_t cmsg_write,
                        output cq_row_req_t syn_req);
      int chosen;

      // Write back the oldest read that is due and past its read stage
      post_write = '0;
      post_write.bank = random_tag();
      chosen = -1;
      foreach (outstanding[i]) begin
        if (outstanding[i].due <= now && !outstanding[i].chan_wanted &&
            (chosen < 0 || outstanding[i].due < outstanding[chosen].due)) begin
          chosen = i;
        end
      end
      if (chosen >= 0) begin
        post_write.valid = 1'b1;
        post_write.bank = outstanding[chosen].tag;
        post_write.col_block = outstanding[chosen].block;
        post_write.post = random_post();
        outstanding.delete(chosen);
      end

      // Write the channel term in the read stage
      chan_write = '0;
      chan_write.bank = random_tag();
      foreach (outstanding[i]) begin
        if (outstanding[i].chan_wanted && outstanding[i].chan_due <= now) begin
          chan_write.valid = 1'b1;
          chan_write.bank = outstanding[i].tag;
          chan_write.col_block = outstanding[i].block;
          chan_write.chan = random_chan();
          outstanding[i].chan_wanted = 1'b0;
          break;
        end
      end

      // Present a read and hold it until accepted
      if (!request_active && reads_left != 0 && outstanding.size() < OUTSTANDING_MAX &&
          (force_issue || $urandom_range(
              99
          ) < issue_percent)) begin
        request.valid = 1'b1;
        request.bank = allowed[$urandom_range(allowed.size()-1)];
        request.col_block = pick_block();
        request_active = 1'b1;
      end
      force_issue = 1'b0;
      if (request_active) begin
        var_req = request;
      end else begin
        var_req = '0;
        var_req.bank = random_tag();
        var_req.col_block = CB_W'($urandom());
      end

      // Read and write check rows
      cmsg_req = '0;
      cmsg_req.bank = random_tag();
      if (allowed.size() != 0 && $urandom_range(99) < 30) begin
        cmsg_req.valid = 1'b1;
        cmsg_req.bank  = allowed[$urandom_range(allowed.size()-1)];
        cmsg_req.row   = ROW_W'($urandom_range(BLOCK_ROWS - 1));
      end
      if ((reads_left != 0 || request_active) && cmsg_allowed.size() != 0 && $urandom_range(
              99
          ) < 10) begin
        cmsg_queue.push_back('{tag: cmsg_allowed[$urandom_range(cmsg_allowed.size()-1)],
                             row: ROW_W'($urandom_range(BLOCK_ROWS - 1)),
                             due: now + 64'($urandom_range(1, 4))});
      end
      cmsg_write = '0;
      cmsg_write.bank = random_tag();
      if (cmsg_queue.size() != 0 && cmsg_queue[0].due <= now) begin
        cmsg_write.valid = 1'b1;
        cmsg_write.bank  = cmsg_queue[0].tag;
        cmsg_write.row   = cmsg_queue[0].row;
        cmsg_write.word  = random_cmsg();
        void'(cmsg_queue.pop_front());
      end

      // Read any syndrome row
      syn_req = '0;
      syn_req.bank = random_tag();
      if ($urandom_range(99) < 30) begin
        syn_req.valid = 1'b1;
        syn_req.bank  = '{side: 1'($urandom()), slot: SLOT_W'($urandom_range(WINDOW - 1))};
        syn_req.row   = ROW_W'($urandom_range(BLOCK_ROWS - 1));
      end
    endfunction

    // Record an accepted read with its channel write and write-back times
    function void observe(bit accepted, longint unsigned now);
      read_record_t record;
      if (!(request_active && accepted)) begin
        return;
      end
      record.tag = request.bank;
      record.block = request.col_block;
      record.chan_due = now + 64'($urandom_range(1, 2));
      record.chan_wanted = ($urandom_range(99) < 70);
      record.due = record.chan_due + 64'($urandom_range(delay_min, delay_max));
      if ($urandom_range(99) < long_delay_percent) begin
        record.due += 64'($urandom_range(10, 40));
      end

      // Keep the last write-backs of a phase in flight past the barrier
      if (slow_tail && reads_left <= 4) begin
        record.due += 64'($urandom_range(4, 24));
      end
      record.phase_id = phase_id;
      outstanding.push_back(record);
      request_active = 1'b0;
      reads_left--;
    endfunction

    // Every read of the phase accepted and its read stage and message writes done
    function bit issued();
      if (reads_left != 0 || request_active || cmsg_queue.size() != 0) begin
        return 1'b0;
      end
      foreach (outstanding[i]) begin
        if (outstanding[i].chan_wanted) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    function bit drained_through(int id);
      foreach (outstanding[i]) begin
        if (int'(outstanding[i].phase_id) <= id) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    function bit holds_read(cq_bank_t tag, logic [CB_W-1:0] block);
      foreach (outstanding[i]) begin
        if (outstanding[i].tag == tag && outstanding[i].block == block) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function bit writes_pending_into(cq_bank_t tag, int unsigned before_phase);
      foreach (outstanding[i]) begin
        if (outstanding[i].tag == tag && outstanding[i].phase_id < before_phase) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction
  endclass

  // Stimulus, reference model and comparison
  class store_env;
    virtual cq_store_if vif;
    cq_store_model      model;
    store_proc_agent    agents              [NUM_PROC];
    store_phase_plan    plan;

    longint unsigned    now;
    int unsigned        checks;
    int unsigned        errors;
    int unsigned        phase_id;
    int unsigned        slot_count;
    int unsigned        next_slot;
    bit                 newest_valid;
    int unsigned        newest_slot;
    bit                 shift_request;
    bit                 reset_request;
    bit                 clear_request;
    bit                 triple_request;
    int unsigned        triple_slots_left;
    cq_bank_t           triple_bank;

    // Capture interlock of the reused slot, per side
    bit                 block_active        [NUM_SIDES];
    int unsigned        block_slot;
    int unsigned        block_phase;
    longint unsigned    block_release_min   [NUM_SIDES];
    longint unsigned    block_last_write    [NUM_SIDES];

    // Scenario counters
    int unsigned        count_write_cycle_stall;
    int unsigned        count_pending_stall;
    int unsigned        count_cross_parity;
    int unsigned        count_block_stall;
    int unsigned        count_blocked_drain [NUM_SIDES];
    int unsigned        count_both_held;
    int unsigned        count_dual_port;
    int unsigned        count_snapshot      [NUM_SIDES];
    int unsigned        count_state_read    [       3];
    int unsigned        count_fresh_row;
    int unsigned        count_fresh_kept;
    int unsigned        count_fresh_masked;
    int unsigned        count_fold;
    int unsigned        count_fold_triple;
    int unsigned        count_triple_copy;
    int unsigned        count_clear;
    int unsigned        count_clear_kept;
    int unsigned        count_shift;
    int unsigned        count_reset;
    int unsigned        count_reads;
    int unsigned        count_writes;

    function new(virtual cq_store_if vif);
      this.vif = vif;
      model = new();
      plan = new();
      for (int proc = 0; proc < NUM_PROC; proc++) begin
        agents[proc] = new(proc);
      end
      now = 0;
      checks = 0;
      errors = 0;
      phase_id = 0;
      next_slot = 0;
      newest_valid = 1'b0;
      newest_slot = 0;
      shift_request = 1'b0;
      reset_request = 1'b0;
      clear_request = 1'b0;
      triple_request = 1'b0;
      triple_slots_left = 0;
      block_active = '{1'b0, 1'b0};
      block_last_write = '{0, 0};
      count_write_cycle_stall = 0;
      count_pending_stall = 0;
      count_cross_parity = 0;
      count_block_stall = 0;
      count_blocked_drain = '{0, 0};
      count_both_held = 0;
      count_dual_port = 0;
      count_snapshot = '{0, 0};
      count_state_read = '{0, 0, 0};
      count_fresh_row = 0;
      count_fresh_kept = 0;
      count_fresh_masked = 0;
      count_fold = 0;
      count_fold_triple = 0;
      count_triple_copy = 0;
      count_clear = 0;
      count_clear_kept = 0;
      count_shift = 0;
      count_reset = 0;
      count_reads = 0;
      count_writes = 0;
    endfunction

    function void fail(string message);
      errors++;
      if (errors <= ERROR_PRINT_MAX) begin
        $display("tb_store: cycle %0d: %s", now, message);
      end
    endfunction

    static function cq_bank_t random_bank();
      return '{side: 1'($urandom()), slot: SLOT_W'($urandom_range(WINDOW - 1))};
    endfunction

    // Drive idle inputs
    function void drive_idle();
      vif.proc_store_read_banks = '0;
      vif.proc_store_var_req = '0;
      vif.proc_store_chan_write = '0;
      vif.proc_store_post_write = '0;
      vif.proc_store_cmsg_req = '0;
      vif.proc_store_cmsg_write = '0;
      vif.proc_store_syn_req = '0;
      vif.seq_store_shift = '0;
      vif.seq_store_clear = '0;
      vif.commit_store_capture_bank = '0;
      vif.commit_store_syn_slot = '0;
      vif.commit_store_fold = '0;
      vif.commit_store_block_valid = '0;
      vif.commit_store_block_slot = '0;
    endfunction

    // Form the commit and sequencer inputs of this cycle
    function void drive_commit(ref store_inputs_t in);
      if (shift_request) begin
        in.shift.valid = 1'b1;
        in.shift.slot  = SLOT_W'(next_slot);
        for (int side = 0; side < NUM_SIDES; side++) begin
          for (int check = 0; check < CHECKS; check++) begin
            in.shift.events[side][check] = 1'($urandom());
          end
        end
      end

      in.clear.active = clear_request;
      in.clear.flush  = clear_request;

      // Fold one row of one side into the three rounds after a committed one, as the walk does.
      // A directed request sends all three elements in one cycle.
      for (int k = 0; k < COUPLING; k++) begin
        in.fold[k].bank = random_bank();
        in.fold[k].row  = ROW_W'($urandom());
        in.fold[k].mask = CIRC'($urandom());
      end
      if (triple_request || $urandom_range(99) < 10) begin
        cq_bank_t         base = random_bank();
        logic [ROW_W-1:0] row = ROW_W'($urandom_range(BLOCK_ROWS - 1));
        if (triple_request) begin
          base = triple_bank;
        end
        for (int k = 0; k < COUPLING; k++) begin
          in.fold[k].valid = triple_request || ($urandom_range(99) < 60);
          in.fold[k].bank.side = base.side;
          in.fold[k].bank.slot = SLOT_W'((int'(base.slot) + k + 1) % WINDOW);
          in.fold[k].row = row;
          if (in.shift.valid && in.fold[k].bank.slot == in.shift.slot) begin
            in.fold[k].valid = 1'b0;
          end
        end
      end
      if (triple_request) begin
        triple_request = 1'b0;
        triple_slots_left = COUPLING;
      end

      // Look at the bank that waits for capture, Z first, else at the retired slot or any bank
      if (block_active[SIDE_Z]) begin
        in.capture_bank = '{side: 1'(SIDE_Z), slot: SLOT_W'(block_slot)};
      end else if (block_active[SIDE_X]) begin
        in.capture_bank = '{side: 1'(SIDE_X), slot: SLOT_W'(block_slot)};
      end else if (newest_valid && $urandom_range(99) < 40) begin
        in.capture_bank = '{side: 1'($urandom()), slot: SLOT_W'(newest_slot)};
      end else begin
        in.capture_bank = random_bank();
      end

      // Copy the syndromes of each slot that a directed triple fold hit
      if (triple_slots_left != 0) begin
        in.syn_slot = SLOT_W'((int'(triple_bank.slot) + COUPLING + 1 - triple_slots_left) % WINDOW);
        triple_slots_left--;
        count_triple_copy++;
      end else begin
        in.syn_slot = SLOT_W'($urandom_range(WINDOW - 1));
      end

      for (int side = 0; side < NUM_SIDES; side++) begin
        if (block_active[side]) begin
          in.block_valid[side] = 1'b1;
          in.block_slot[side]  = SLOT_W'(block_slot);
        end else begin
          in.block_slot[side] = SLOT_W'($urandom());
        end
      end
    endfunction

    function void apply(store_inputs_t in);
      vif.proc_store_read_banks = '0;
      for (int proc = 0; proc < NUM_PROC; proc++) begin
        foreach (agents[proc].allowed[i]) begin
          vif.proc_store_read_banks[proc][model.bank_of(agents[proc].allowed[i])] = 1'b1;
        end
      end
      vif.proc_store_var_req = in.var_req;
      vif.proc_store_chan_write = in.chan_write;
      vif.proc_store_post_write = in.post_write;
      vif.proc_store_cmsg_req = in.cmsg_req;
      vif.proc_store_cmsg_write = in.cmsg_write;
      vif.proc_store_syn_req = in.syn_req;
      vif.seq_store_shift = in.shift;
      vif.seq_store_clear = in.clear;
      vif.commit_store_capture_bank = in.capture_bank;
      vif.commit_store_syn_slot = in.syn_slot;
      vif.commit_store_fold = in.fold;
      vif.commit_store_block_valid = in.block_valid;
      vif.commit_store_block_slot = in.block_slot;
    endfunction

    // Compare every output with the model
    function void compare(store_inputs_t in);
      for (int proc = 0; proc < NUM_PROC; proc++) begin
        if (in.var_req[proc].valid) begin
          cq_var_read_data_t expected;
          cq_var_read_data_t seen;
          bit                post_valid;
          bit                chan_valid;
          bit                ready;

          ready = model.ready(in, proc);
          checks++;
          if (vif.store_proc_var_ready[proc] !== ready) begin
            fail($sformatf(
                 "processor %0d ready %b, model %b (bank %0d.%0d block %0d)",
                 proc,
                 vif.store_proc_var_ready[proc],
                 ready,
                 in.var_req[proc].bank.side,
                 in.var_req[proc].bank.slot,
                 in.var_req[proc].col_block
                 ));
          end
          model.var_data(in, proc, expected, post_valid, chan_valid);
          seen = vif.store_proc_var_data[proc];
          if (seen.state !== expected.state) begin
            fail($sformatf("processor %0d state %0d, model %0d", proc, seen.state, expected.state));
          end
          if (post_valid && seen.post !== expected.post) begin
            fail($sformatf("processor %0d posterior %h, model %h", proc, seen.post, expected.post));
          end
          if (chan_valid && seen.chan !== expected.chan) begin
            fail($sformatf("processor %0d channel %h, model %h", proc, seen.chan, expected.chan));
          end

          // Scenario counts
          if (model.blocked(in, proc)) begin
            count_block_stall++;
          end else if (model.is_pending(in, proc)) begin
            count_pending_stall++;
            if (model.written_now(in, proc)) begin
              count_write_cycle_stall++;
            end
            for (int other = 0; other < NUM_PROC; other++) begin
              if ((other % 2) != (proc % 2) && agents[other].holds_read(
                      in.var_req[proc].bank, in.var_req[proc].col_block
                  )) begin
                count_cross_parity++;
              end
            end
          end
          if (ready) begin
            count_reads++;
            count_state_read[expected.state]++;
            if (expected.state == BLOCK_FRESH && newest_valid &&
                int'(in.var_req[proc].bank.slot) != int'(newest_slot)) begin
              count_fresh_kept++;
            end
          end
        end

        if (in.cmsg_req[proc].valid) begin
          cq_cmsg_read_data_t expected;
          cq_cmsg_read_data_t seen;
          bit                 word_valid;
          model.cmsg_data(in, proc, expected, word_valid);
          seen = vif.store_proc_cmsg_data[proc];
          checks++;
          if (seen.fresh !== expected.fresh) begin
            fail($sformatf("processor %0d row flag %b, model %b", proc, seen.fresh, expected.fresh
                 ));
          end
          if (word_valid && seen.word !== expected.word) begin
            fail($sformatf("processor %0d message row differs from the model", proc));
          end
          if (expected.fresh) begin
            count_fresh_row++;
          end
        end

        if (in.syn_req[proc].valid) begin
          logic [CIRC-1:0] expected;
          bit              data_valid;
          model.syn_data(in, proc, expected, data_valid);
          checks++;
          if (data_valid && vif.store_proc_syn_data[proc] !== expected) begin
            fail(
                $sformatf(
                "processor %0d syndrome %h, model %h", proc, vif.store_proc_syn_data[proc], expected
                ));
          end
        end
      end

      // Capture
      begin
        logic [VARS-1:0] expected;
        logic [VARS-1:0] known;
        logic [VARS-1:0] seen;
        bit              differs;
        model.capture(in, expected, known);
        seen = vif.store_commit_capture_faults;
        checks++;
        for (int bit_index = 0; bit_index < VARS; bit_index++) begin
          if (known[bit_index] && seen[bit_index] !== expected[bit_index]) begin
            fail($sformatf(
                 "capture of bank %0d.%0d bit %0d is %b, model %b",
                 in.capture_bank.side,
                 in.capture_bank.slot,
                 bit_index,
                 seen[bit_index],
                 expected[bit_index]
                 ));
            break;
          end
        end
        for (int block = 0; block < COL_BLOCKS; block++) begin
          int unsigned bank = cq_store_model::bank_of(in.capture_bank);
          if (model.capture_fresh(
                  in.capture_bank, block
              ) && model.post_known[bank][block] && model.post[bank][block] != '0) begin
            count_fresh_masked++;
          end
        end
        differs = 1'b0;
        if (model.retired_valid && int'(in.capture_bank.slot) == model.retired_slot) begin
          for (int block = 0; block < COL_BLOCKS; block++) begin
            differs |= model.retired_state[in.capture_bank.side][block] !=
                model.state[cq_store_model::bank_of(in.capture_bank)][block];
          end
        end
        if (differs) begin
          count_snapshot[in.capture_bank.side]++;
        end
      end

      // Syndrome copy
      begin
        logic [NUM_SIDES-1:0][CHECKS-1:0] expected;
        logic [NUM_SIDES-1:0][CHECKS-1:0] known;
        model.commit_syn(in, expected, known);
        checks++;
        for (int side = 0; side < NUM_SIDES; side++) begin
          for (int check = 0; check < CHECKS; check++) begin
            logic seen;
            seen = vif.store_commit_syn[side][check];
            if (known[side][check] && seen !== expected[side][check]) begin
              fail($sformatf(
                   "syndrome copy of slot %0d side %0d check %0d differs", in.syn_slot, side, check
                   ));
              break;
            end
          end
        end
      end

      // Both write ports of one bank in one cycle
      for (int even = 0; even < NUM_PROC; even += 2) begin
        for (int odd = 1; odd < NUM_PROC; odd += 2) begin
          if (in.post_write[even].valid && in.post_write[odd].valid &&
              in.post_write[even].bank == in.post_write[odd].bank) begin
            count_dual_port++;
          end
        end
      end
      for (int proc = 0; proc < NUM_PROC; proc++) begin
        logic side = in.post_write[proc].bank.side;
        count_writes += in.post_write[proc].valid;
        if (in.post_write[proc].valid && in.block_valid[side] &&
            in.block_slot[side] == in.post_write[proc].bank.slot) begin
          count_blocked_drain[side]++;
          block_last_write[side] = now;
        end
      end
      if (in.block_valid == '1) begin
        count_both_held++;
      end
      begin
        int unsigned live = 0;
        for (int k = 0; k < COUPLING; k++) begin
          live += in.fold[k].valid;
        end
        count_fold += live;
        count_fold_triple += (live == COUPLING);
      end
      count_shift += in.shift.valid;
    endfunction

    // Release each side's interlock once the old round's writes into its bank have landed. The
    // capture may take the cycle after the last write, so the hold lasts one cycle longer.
    function void update_block();
      for (int side = 0; side < NUM_SIDES; side++) begin
        bit pending_write = 1'b0;
        if (!block_active[side] || now < block_release_min[side] ||
            now <= block_last_write[side] + 1) begin
          continue;
        end
        for (int proc = 0; proc < NUM_PROC; proc++) begin
          pending_write |= agents[proc].writes_pending_into(
              '{side: 1'(side), slot: SLOT_W'(block_slot)}, block_phase);
        end
        if (!pending_write) begin
          block_active[side] = 1'b0;
        end
      end
    endfunction

    // One clock cycle: drive, let the logic settle, compare, then take the edge
    task cycle();
      store_inputs_t in;
      bit            accepted[NUM_PROC];

      update_block();
      in = '0;
      for (int proc = 0; proc < NUM_PROC; proc++) begin
        agents[proc].drive(now, in.var_req[proc], in.post_write[proc], in.chan_write[proc],
                           in.cmsg_req[proc], in.cmsg_write[proc], in.syn_req[proc]);
      end
      drive_commit(in);
      apply(in);
      #1;
      compare(in);
      for (int proc = 0; proc < NUM_PROC; proc++) begin
        accepted[proc] = in.var_req[proc].valid && vif.store_proc_var_ready[proc];
      end
      model.step(in);
      for (int proc = 0; proc < NUM_PROC; proc++) begin
        agents[proc].observe(accepted[proc], now);
      end
      if (reset_request) begin
        mid_reset();
      end
      @(posedge vif.clk);
      #1;
      now++;
    endtask

    // Assert reset in the middle of a cycle with traffic in flight, then restart at once
    task mid_reset();
      reset_request = 1'b0;
      count_reset++;
      #1;
      vif.rst_n = 1'b0;
      vif.seq_store_clear = '0;
      model.reset();
      for (int proc = 0; proc < NUM_PROC; proc++) begin
        agents[proc].restart();
      end
      block_active = '{1'b0, 1'b0};
      newest_valid = 1'b0;
      @(posedge vif.clk);
      #1;
      drive_idle();
      repeat (3) begin
        @(posedge vif.clk);
        #1;
      end
      vif.rst_n = 1'b1;
      $display("tb_store: cycle %0d: reset released, traffic resumes in the next cycle", now);
    endtask

    // Every agent done with its phase
    function bit all_issued();
      foreach (agents[proc]) begin
        if (!agents[proc].issued()) return 1'b0;
      end
      return 1'b1;
    endfunction

    task wait_cycles_until_drained(int id);
      bit drained;
      do begin
        drained = 1'b1;
        for (int proc = 0; proc < NUM_PROC; proc++) begin
          drained &= agents[proc].drained_through(id);
        end
        if (!drained) begin
          cycle();
        end
      end while (!drained);
    endtask

    // One phase: every processor issues its reads; the previous phase may still drain
    task run_phase(cq_phase_e phase, bit reset_inside);
      longint unsigned reset_cycle;

      wait_cycles_until_drained(int'(phase_id) - 1);
      if (plan.randomize() == 0) begin
        fail("phase plan could not be randomized");
      end

      // Give the two oldest processors both banks that the next shift reuses, as processors 2
      // and 3 hold position 11 with a memory-3 bank
      if (phase == PHASE_B && $urandom_range(99) < 70) begin
        plan.slot_used[next_slot] = 1'b1;
        plan.owner_odd[next_slot] = 1'b1;
        plan.owner_even[next_slot] = 1'b1;
        plan.slow_tail = 1'b1;
      end
      phase_id++;
      for (int proc = 0; proc < NUM_PROC; proc++) begin
        agents[proc].start_phase(plan, phase, phase_id, newest_valid, newest_slot);
        if (reset_inside && agents[proc].reads_left < 8) begin
          agents[proc].reads_left = agents[proc].allowed.size() != 0 ? 8 : 0;
        end
      end
      reset_cycle = now + 6;
      do begin
        if (reset_inside && now == reset_cycle) begin
          reset_request = 1'b1;
        end
        cycle();
      end while (!all_issued());
    endtask

    // Let an odd processor drain into a bank that an even processor reads in the next phase
    task directed_drain_overlap();
      cq_bank_t tag;

      $display("tb_store: cycle %0d: directed drain overlap on one bank", now);
      tag = '{side: 1'(SIDE_Z), slot: SLOT_W'(newest_slot)};
      for (int step = 0; step < 2; step++) begin
        cq_phase_e   phase = (step == 0) ? PHASE_A : PHASE_B;
        int unsigned reader = (step == 0) ? 1 : 0;
        wait_cycles_until_drained(int'(phase_id) - 1);
        phase_id++;
        for (int proc = 0; proc < NUM_PROC; proc++) begin
          agents[proc].start_phase(plan, phase, phase_id, newest_valid, newest_slot);
          agents[proc].reads_left = 0;
          agents[proc].allowed.delete();
          agents[proc].cmsg_allowed.delete();
        end
        agents[reader].allowed.push_back(tag);
        if (reader == 0) begin
          agents[reader].cmsg_allowed.push_back(tag);
        end
        agents[reader].reads_left = 2 * COL_BLOCKS;
        agents[reader].issue_percent = 100;
        agents[reader].hot_base = 0;
        agents[reader].hot_blocks = COL_BLOCKS;
        agents[reader].delay_min = (step == 0) ? 12 : 1;
        agents[reader].delay_max = (step == 0) ? 30 : 3;
        agents[reader].long_delay_percent = 0;
        agents[reader].slow_tail = 1'b0;
        do begin
          cycle();
        end while (!all_issued());
      end
    endtask

    // Shift a new round into the next slot, optionally with a soft clear before the captures
    task shift(bit clear_inside);
      bit block_wanted[NUM_SIDES];
      bit block_early;
      bit both_sides;

      while (block_active[SIDE_X] || block_active[SIDE_Z]) begin
        cycle();
      end

      // Hold reads of each reused bank until its capture, as the commit unit does. A side that
      // still owes write-backs of the retired round is always held. Both sides are held as with
      // a memory-3 bank, or one side as with a memory-2 bank. The block normally rises in the
      // cycle after the shift and sometimes in the shift cycle itself.
      both_sides  = clear_inside || ($urandom_range(99) < 40);
      block_early = ($urandom_range(99) < 30);
      block_slot  = next_slot;
      block_phase = phase_id + 1;
      for (int side = 0; side < NUM_SIDES; side++) begin
        bit owed = 1'b0;
        for (int proc = 0; proc < NUM_PROC; proc++) begin
          owed |= agents[proc].writes_pending_into(
              '{side: 1'(side), slot: SLOT_W'(next_slot)}, block_phase);
        end
        block_wanted[side] = owed || both_sides || ($urandom_range(99) < 30);
        block_release_min[side] = now + 64'($urandom_range(1, 30));
        if (clear_inside) begin
          block_release_min[side] += 64'(1000);
        end
      end
      block_release_min[SIDE_X] += 64'($urandom_range(1, 8));
      for (int side = 0; side < NUM_SIDES; side++) begin
        block_active[side] = block_early && block_wanted[side];
      end
      shift_request = 1'b1;
      cycle();
      shift_request = 1'b0;
      newest_valid  = 1'b1;
      newest_slot   = next_slot;
      block_active  = block_wanted;
      next_slot     = (next_slot + 1) % WINDOW;

      if (clear_inside) begin
        wait_cycles_until_drained(int'(phase_id));
        soft_clear();
      end
    endtask

    // Flush a soft clear while both captures are still owed, then release the holds
    task soft_clear();
      $display("tb_store: cycle %0d: soft clear with the captures of slot %0d owed", now,
               block_slot);
      count_clear++;
      if (model.retired_valid) begin
        count_clear_kept++;
      end
      clear_request = 1'b1;
      cycle();
      clear_request = 1'b0;
      block_active  = '{1'b0, 1'b0};
      repeat (2) cycle();
    endtask

    // Fold one row into the three slots after a retired one in a single cycle, then copy the
    // syndromes of those slots one at a time
    task directed_triple_fold();
      $display("tb_store: cycle %0d: directed triple fold", now);
      triple_bank = '{side: 1'($urandom()), slot: SLOT_W'((next_slot + WINDOW - 1) % WINDOW)};
      triple_request = 1'b1;
      repeat (COUPLING + 2) cycle();
    endtask

    task run(int unsigned slots, int unsigned reset_slot);
      $display("tb_store: %0d processors, %0d banks, %0d slots of traffic", NUM_PROC, NUM_BANKS,
               slots);
      drive_idle();
      vif.rst_n = 1'b0;
      repeat (3) @(posedge vif.clk);
      #1;
      vif.rst_n = 1'b1;

      // Read at once after reset, before any shift
      run_phase(PHASE_A, 1'b0);
      shift(1'b0);
      directed_drain_overlap();
      directed_triple_fold();

      for (slot_count = 0; slot_count < slots; slot_count++) begin
        shift(slot_count % 20 == 11);
        if (slot_count % 10 == 5) begin
          directed_drain_overlap();
        end
        run_phase(PHASE_A, slot_count == reset_slot);
        run_phase(PHASE_B, 1'b0);
        if ($urandom_range(99) < 40) begin
          wait_cycles_until_drained(int'(phase_id));
        end
        if (slot_count % 10 == 9) begin
          $display("tb_store: cycle %0d: %0d slots done, %0d checks, %0d errors", now,
                   slot_count + 1, checks, errors);
        end
      end
      wait_cycles_until_drained(int'(phase_id));
      while (block_active[SIDE_X] || block_active[SIDE_Z]) begin
        cycle();
      end
      repeat (2) cycle();
    endtask

    function void require(string name, int unsigned count);
      string padded = name;
      while (padded.len() < 40) begin
        padded = {padded, " "};
      end
      $display("tb_store:   %s %0d", padded, count);
      if (count == 0) begin
        fail($sformatf("scenario never happened: %s", name));
      end
    endfunction

    function bit report();
      $display("tb_store: scenario counts");
      require("reads accepted", count_reads);
      require("posterior writes", count_writes);
      require("reads of FRESH blocks", count_state_read[BLOCK_FRESH]);
      require("reads of STALE blocks", count_state_read[BLOCK_STALE]);
      require("reads of CURRENT blocks", count_state_read[BLOCK_CURRENT]);
      require("reads refused in their word's write-back cycle", count_write_cycle_stall);
      require("reads stalled on a pending write", count_pending_stall);
      require("stalls on the other parity's drain", count_cross_parity);
      require("reads refused for capture", count_block_stall);
      require("old-round drains into a blocked X bank", count_blocked_drain[SIDE_X]);
      require("old-round drains into a blocked Z bank", count_blocked_drain[SIDE_Z]);
      require("cycles with both sides held", count_both_held);
      require("both write ports on one bank", count_dual_port);
      require("X captures with the kept mask", count_snapshot[SIDE_X]);
      require("Z captures after the shift, kept mask", count_snapshot[SIDE_Z]);
      require("FRESH blocks read after a later shift", count_fresh_kept);
      require("captures with FRESH blocks masked", count_fresh_masked);
      require("reads of FRESH check rows", count_fresh_row);
      require("folds", count_fold);
      require("cycles with three folds", count_fold_triple);
      require("syndrome copies after a triple fold", count_triple_copy);
      require("soft clears", count_clear);
      require("soft clears dropping a kept mask", count_clear_kept);
      require("shifts", count_shift);
      require("resets in traffic", count_reset);
      $display("tb_store: %0d cycles, %0d checks, %0d errors", now, checks, errors);
      return errors == 0;
    endfunction
  endclass

endpackage
