// Processor, store and commit boundary checker

module cq_boundary_props_checker
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sequencer window
    input logic                     clear_flush,
    input logic                     shift_fire,
    input logic        [SLOT_W-1:0] next_slot,
    input cq_seq_pos_t [WINDOW-1:0] window,

    // Processor accesses
    input cq_var_read_req_t  [NUM_PROC-1:0] proc_store_var_req,
    input logic              [NUM_PROC-1:0] store_proc_var_ready,
    // verilator lint_off UNUSEDSIGNAL
    // Only the block state of the read data is checked
    input cq_var_read_data_t [NUM_PROC-1:0] store_proc_var_data,
    // verilator lint_on UNUSEDSIGNAL
    input cq_chan_write_t    [NUM_PROC-1:0] proc_store_chan_write,
    input cq_post_write_t    [NUM_PROC-1:0] proc_store_post_write,
    input cq_row_req_t       [NUM_PROC-1:0] proc_store_cmsg_req,
    input cq_cmsg_write_t    [NUM_PROC-1:0] proc_store_cmsg_write,
    input cq_row_req_t       [NUM_PROC-1:0] proc_store_syn_req,

    // Store scoreboard
    input logic [NUM_BANKS-1:0][COL_BLOCKS-1:0] pending,

    // Bin buffer
    input logic                     store_shift_valid,
    input logic                     bin_proc_hit,
    input logic [BIN_POSITIONS-1:0] bin_entry_match,

    // Commit unit
    input logic                                      capture_z,
    input logic                                      capture_x,
    input cq_bank_t                                  commit_store_capture_bank,
    input logic                                      commit_round_valid,
    input logic          [    EXP_W-1:0]             commit_experiment,
    input logic          [    SEQ_W-1:0]             commit_seq,
    input cq_syn_folds_t                             commit_store_fold,
    input logic          [NUM_SIDES-1:0][WINDOW-1:0] commit_proc_fold_hold
);

  localparam int unsigned SLOT_SPAN = 1 << SLOT_W;

  // Round held by one physical slot
  typedef struct packed {
    logic             round;
    logic             valid;
    logic             soft_round;
    logic [POS_W-1:0] position;
    logic [EXP_W-1:0] experiment;
    logic [SEQ_W-1:0] seq;
  } cq_slot_round_t;

  // Check only once a first reset has cleared the design. The flag starts at zero before
  // any reset, so it carries an initial value on purpose.
  /* verilator lint_off PROCASSINIT */
  logic                                               reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic                                               checking;

  // Slot generations, flipped by every round that enters the slot
  logic           [    SLOT_SPAN-1:0]                 generation_q;
  cq_slot_round_t [    SLOT_SPAN-1:0]                 slot_round;

  // Reads not yet written back, and check rows whose layer has read its syndrome. Each 2-bit
  // count is kept as a low and a high bit plane, so that a cycle moves every count with
  // word-wide operations.
  logic           [    NUM_BANKS-1:0][COL_BLOCKS-1:0] read_count_low_q;
  logic           [    NUM_BANKS-1:0][COL_BLOCKS-1:0] read_count_high_q;
  logic           [    NUM_BANKS-1:0][COL_BLOCKS-1:0] read_generation_q;
  logic           [    NUM_BANKS-1:0][BLOCK_ROWS-1:0] row_count_low_q;
  logic           [    NUM_BANKS-1:0][BLOCK_ROWS-1:0] row_count_high_q;
  logic           [    NUM_BANKS-1:0][BLOCK_ROWS-1:0] row_generation_q;
  logic           [    NUM_BANKS-1:0]                 captured_q;
  logic           [    NUM_BANKS-1:0]                 owed_q;

  // Accepted reads, checked against their check row a cycle later
  logic           [     NUM_PROC-1:0]                 accepted_q;
  cq_bank_t       [     NUM_PROC-1:0]                 accepted_bank_q;

  // Rounds whose bins each bin buffer entry took at its shift, and FRESH soft reads
  cq_slot_round_t [BIN_POSITIONS-1:0]                 loaded_q;
  logic           [     NUM_PROC-1:0]                 soft_fresh_read;
  logic                                               soft_fresh_q;

  logic           [     NUM_PROC-1:0]                 read_accept;
  logic           [    NUM_BANKS-1:0][COL_BLOCKS-1:0] read_hit;
  logic           [    NUM_BANKS-1:0][COL_BLOCKS-1:0] write_hit;
  logic           [    NUM_BANKS-1:0][BLOCK_ROWS-1:0] syn_hit;
  logic           [    NUM_BANKS-1:0][BLOCK_ROWS-1:0] row_write_hit;
  logic           [    NUM_BANKS-1:0][COL_BLOCKS-1:0] read_up;
  logic           [    NUM_BANKS-1:0][COL_BLOCKS-1:0] read_down;
  logic           [    NUM_BANKS-1:0][BLOCK_ROWS-1:0] row_up;
  logic           [    NUM_BANKS-1:0][BLOCK_ROWS-1:0] row_down;
  logic           [    NUM_BANKS-1:0][COL_BLOCKS-1:0] block_generation;
  logic           [    NUM_BANKS-1:0][BLOCK_ROWS-1:0] row_slot_generation;

  // Property terms
  logic                                               read_isolated;
  logic                                               row_isolated;
  logic                                               read_not_pending;
  logic                                               write_after_read;
  logic                                               write_isolated;
  logic                                               row_write_isolated;
  logic                                               capture_complete;
  logic                                               committed_untouched;
  logic                                               fold_isolated;
  logic                                               pending_agrees;
  logic                                               soft_read_bins;
  logic                                               soft_read_layer;
  logic                                               finish_not_held;
  logic                                               write_after_capture;
  logic                                               z_bank_held;

  // Banks captured and not yet read again by the round that claims the slot
  logic           [    NUM_BANKS-1:0]                 sealed_q;
  logic           [    NUM_BANKS-1:0]                 row_read_hit;
  logic           [    NUM_BANKS-1:0]                 bank_read;
  logic           [    NUM_BANKS-1:0]                 refill_read_q;
  logic           [    NUM_BANKS-1:0]                 refill_banks;
  logic           [    NUM_BANKS-1:0]                 capture_banks;

  function automatic int unsigned bank_index(input cq_bank_t bank);
    return int'(bank.side) * WINDOW + int'(bank.slot);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen_q;

  // Find the round in each slot, positions not yet filled holding none
  always_comb begin
    slot_round = '0;
    for (int pos = 0; pos < WINDOW; pos++) begin
      if (window[pos].occupied && !window[pos].abort_marker) begin
        slot_round[window[pos].slot].round = 1'b1;
        slot_round[window[pos].slot].valid = window[pos].valid;
        slot_round[window[pos].slot].soft_round = window[pos].soft_round;
        slot_round[window[pos].slot].position = POS_W'(pos);
        slot_round[window[pos].slot].experiment = window[pos].experiment;
        slot_round[window[pos].slot].seq = window[pos].seq;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      generation_q <= '0;
    end else if (shift_fire) begin
      generation_q[next_slot] <= !generation_q[next_slot];
    end
  end

  // Decode accesses per bank
  always_comb begin
    read_hit = '0;
    write_hit = '0;
    syn_hit = '0;
    row_write_hit = '0;
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      read_accept[proc] = proc_store_var_req[proc].valid && store_proc_var_ready[proc];
      if (read_accept[proc]) begin
        read_hit[bank_index(proc_store_var_req[proc].bank)][proc_store_var_req[proc].col_block] =
            1'b1;
      end
      if (proc_store_post_write[proc].valid) begin
        write_hit[bank_index(proc_store_post_write[proc].bank)][
            proc_store_post_write[proc].col_block] = 1'b1;
      end
      if (proc_store_syn_req[proc].valid) begin
        syn_hit[bank_index(proc_store_syn_req[proc].bank)][proc_store_syn_req[proc].row] = 1'b1;
      end
      if (proc_store_cmsg_write[proc].valid) begin
        row_write_hit[bank_index(proc_store_cmsg_write[proc].bank)][
            proc_store_cmsg_write[proc].row] = 1'b1;
      end
    end
  end

  // Spread the generation of each bank's slot over its blocks and rows
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      block_generation[bank] = {COL_BLOCKS{generation_q[bank%WINDOW]}};
      row_slot_generation[bank] = {BLOCK_ROWS{generation_q[bank%WINDOW]}};
    end
  end

  // Count reads less write-backs per block, and layers open per check row. A count steps up
  // or down only where one of its two events comes alone.
  assign read_up = read_hit & ~write_hit;
  assign read_down = write_hit & ~read_hit;
  assign row_up = syn_hit & ~row_write_hit;
  assign row_down = row_write_hit & ~syn_hit;

  always_ff @(posedge clk) begin
    if (!rst_n || clear_flush) begin
      read_count_low_q  <= '0;
      read_count_high_q <= '0;
      row_count_low_q   <= '0;
      row_count_high_q  <= '0;
    end else begin
      read_count_low_q <= read_count_low_q ^ read_up ^ read_down;
      read_count_high_q <= read_count_high_q ^ (read_up & read_count_low_q) ^
          (read_down & ~read_count_low_q);
      read_generation_q <= (read_generation_q & ~read_hit) | (block_generation & read_hit);
      row_count_low_q <= row_count_low_q ^ row_up ^ row_down;
      row_count_high_q <= row_count_high_q ^ (row_up & row_count_low_q) ^
          (row_down & ~row_count_low_q);
      row_generation_q <= (row_generation_q & ~syn_hit) | (row_slot_generation & syn_hit);
    end
  end

  // Mark a bank captured while its round still holds the slot. A valid round that leaves its
  // slot before a capture keeps that bank until the capture.
  always_ff @(posedge clk) begin
    if (!rst_n || clear_flush) begin
      captured_q <= '0;
      owed_q <= '0;
    end else begin
      if ((capture_z || capture_x) && commit_round_valid &&
          slot_round[commit_store_capture_bank.slot].round &&
          (slot_round[commit_store_capture_bank.slot].experiment == commit_experiment) &&
          (slot_round[commit_store_capture_bank.slot].seq == commit_seq)) begin
        captured_q[bank_index(commit_store_capture_bank)] <= 1'b1;
      end
      if (capture_z || capture_x) begin
        owed_q[bank_index(commit_store_capture_bank)] <= 1'b0;
      end
      if (shift_fire) begin
        for (int side = 0; side < NUM_SIDES; side++) begin
          captured_q[side*WINDOW+int'(next_slot)] <= 1'b0;
          owed_q[side*WINDOW+int'(next_slot)] <= slot_round[next_slot].valid &&
              !captured_q[side*WINDOW+int'(next_slot)] && !((capture_z || capture_x) &&
              (bank_index(
              commit_store_capture_bank
          ) == side * WINDOW + int'(next_slot)));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_q <= '0;
      accepted_bank_q <= '0;
    end else begin
      accepted_q <= read_accept;
      for (int proc = 0; proc < NUM_PROC; proc++) begin
        if (read_accept[proc]) begin
          accepted_bank_q[proc] <= proc_store_var_req[proc].bank;
        end
      end
    end
  end

  // A read joins a valid check round and a valid variable round of its experiment, at most
  // the coupling memory older
  always_comb begin
    read_isolated = 1'b1;
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      cq_slot_round_t check_round;
      cq_slot_round_t var_round;
      check_round = slot_round[proc_store_cmsg_req[proc].bank.slot];
      var_round   = slot_round[accepted_bank_q[proc].slot];
      if (accepted_q[proc]) begin
        read_isolated &= proc_store_cmsg_req[proc].valid &&
            (proc_store_cmsg_req[proc].bank.side == accepted_bank_q[proc].side) &&
            check_round.valid && var_round.valid &&
            (check_round.experiment == var_round.experiment) &&
            (var_round.position >= check_round.position) &&
            (int'(var_round.position) - int'(check_round.position) <= COUPLING);
      end
    end
  end

  // Check-row and syndrome reads name a valid round
  always_comb begin
    row_isolated = 1'b1;
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      if (proc_store_cmsg_req[proc].valid) begin
        row_isolated &= slot_round[proc_store_cmsg_req[proc].bank.slot].valid;
      end
      if (proc_store_syn_req[proc].valid) begin
        row_isolated &= slot_round[proc_store_syn_req[proc].bank.slot].valid;
      end
    end
  end

  // No read passes a read of the same block whose write-back is still to come
  always_comb begin
    read_not_pending = 1'b1;
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      int unsigned index;
      index = bank_index(proc_store_var_req[proc].bank);
      if (read_accept[proc]) begin
        read_not_pending &= ({read_count_high_q[index][proc_store_var_req[proc].col_block],
                              read_count_low_q[index][proc_store_var_req[proc].col_block]} == 2'd0);
        for (int other = 0; other < proc; other++) begin
          read_not_pending &= !read_accept[other] ||
              (proc_store_var_req[other].bank != proc_store_var_req[proc].bank) ||
              (proc_store_var_req[other].col_block != proc_store_var_req[proc].col_block);
        end
      end
    end
  end

  // Posterior and channel writes follow a read of their block that is still owed them
  always_comb begin
    write_after_read = 1'b1;
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      int unsigned post_index;
      int unsigned chan_index;
      post_index = bank_index(proc_store_post_write[proc].bank);
      chan_index = bank_index(proc_store_chan_write[proc].bank);
      if (proc_store_post_write[proc].valid) begin
        write_after_read &= ({read_count_high_q[post_index][proc_store_post_write[proc].col_block],
                              read_count_low_q[post_index][proc_store_post_write[proc].col_block]}
                             == 2'd1);
      end
      if (proc_store_chan_write[proc].valid) begin
        write_after_read &= ({read_count_high_q[chan_index][proc_store_chan_write[proc].col_block],
                              read_count_low_q[chan_index][proc_store_chan_write[proc].col_block]}
                             == 2'd1);
      end
    end
  end

  // Writes land in the round that was read, which is not yet captured. A write-back may land
  // in a reused slot only while the round that left it still owes that bank its capture.
  always_comb begin
    write_isolated = 1'b1;
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      cq_bank_t post_bank;
      cq_bank_t chan_bank;
      int unsigned post_index;
      int unsigned chan_index;
      post_bank  = proc_store_post_write[proc].bank;
      post_index = bank_index(post_bank);
      chan_bank  = proc_store_chan_write[proc].bank;
      chan_index = bank_index(chan_bank);
      if (proc_store_post_write[proc].valid) begin
        write_isolated &= (read_generation_q[post_index][proc_store_post_write[proc].col_block] ==
                           generation_q[post_bank.slot]) ?
            !captured_q[post_index] : owed_q[post_index];
      end
      if (proc_store_chan_write[proc].valid) begin
        write_isolated &= (read_generation_q[chan_index][proc_store_chan_write[proc].col_block] ==
                           generation_q[chan_bank.slot]) && !captured_q[chan_index];
      end
    end
  end

  // Check messages land in the round whose syndrome their layer read
  always_comb begin
    row_write_isolated = 1'b1;
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      cq_bank_t bank;
      int unsigned index;
      bank  = proc_store_cmsg_write[proc].bank;
      index = bank_index(bank);
      if (proc_store_cmsg_write[proc].valid) begin
        row_write_isolated &= ({row_count_high_q[index][proc_store_cmsg_write[proc].row],
                                row_count_low_q[index][proc_store_cmsg_write[proc].row]} != 2'd0) &&
            (row_generation_q[index][proc_store_cmsg_write[proc].row] ==
             generation_q[bank.slot]);
      end
    end
  end

  // A capture finds every read of its bank written back
  assign capture_complete = (read_count_high_q[bank_index(
      commit_store_capture_bank
  )] == '0) && (read_count_low_q[bank_index(
      commit_store_capture_bank
  )] == '0) && (read_hit[bank_index(
      commit_store_capture_bank
  )] == '0);

  // No read reaches a captured round, or a bank that the round before still keeps, and no
  // check message lands in a captured round
  always_comb begin
    committed_untouched = 1'b1;
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      if (read_accept[proc]) begin
        committed_untouched &= !captured_q[bank_index(proc_store_var_req[proc].bank)] &&
            !owed_q[bank_index(proc_store_var_req[proc].bank)];
      end
      if (proc_store_cmsg_req[proc].valid) begin
        committed_untouched &= !captured_q[bank_index(proc_store_cmsg_req[proc].bank)];
      end
      if (proc_store_syn_req[proc].valid) begin
        committed_untouched &= !captured_q[bank_index(proc_store_syn_req[proc].bank)];
      end
      if (proc_store_cmsg_write[proc].valid) begin
        committed_untouched &= !captured_q[bank_index(proc_store_cmsg_write[proc].bank)];
      end
    end
  end

  // Element k - 1 of a fold lands in the round of the committing round's experiment k rounds
  // younger, before that round is captured
  always_comb begin
    fold_isolated = 1'b1;
    for (int k = 1; k <= COUPLING; k++) begin
      cq_slot_round_t target;
      target = slot_round[commit_store_fold[k-1].bank.slot];
      if (commit_store_fold[k-1].valid) begin
        fold_isolated &= commit_round_valid && target.round &&
            (target.experiment == commit_experiment) && (target.seq == commit_seq + SEQ_W'(k)) &&
            !captured_q[bank_index(commit_store_fold[k-1].bank)];
      end
    end
  end

  // No layer takes the syndrome of a round that a retired round still owes a fold
  always_comb begin
    finish_not_held = 1'b1;
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      if (proc_store_syn_req[proc].valid) begin
        finish_not_held &= !commit_proc_fold_hold[proc_store_syn_req[proc].bank.side][
            proc_store_syn_req[proc].bank.slot];
      end
    end
  end

  // Note the reads of each bank, check-row and syndrome reads apart
  always_comb begin
    row_read_hit = '0;
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      if (proc_store_cmsg_req[proc].valid) begin
        row_read_hit[bank_index(proc_store_cmsg_req[proc].bank)] = 1'b1;
      end
      if (proc_store_syn_req[proc].valid) begin
        row_read_hit[bank_index(proc_store_syn_req[proc].bank)] = 1'b1;
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_read[bank] = (read_hit[bank] != '0) || row_read_hit[bank];
    end
  end

  // Mark the banks of the slot that a shift refills and the bank that a capture takes
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      refill_banks[bank] = shift_fire && (bank % WINDOW == int'(next_slot));
      capture_banks[bank] = (capture_z || capture_x) &&
          (bank_index(commit_store_capture_bank) == bank);
    end
  end

  // Note the banks read since the shift that refilled their slot
  always_ff @(posedge clk) begin
    if (!rst_n || clear_flush) begin
      refill_read_q <= '0;
    end else begin
      refill_read_q <= (refill_read_q | bank_read) & ~refill_banks;
    end
  end

  // Seal a bank at its capture until the next read of it, which only the round that claims the
  // slot may make. Leave a late capture unsealed once the new round has read the bank. That
  // round's own write-back may follow the capture, which takes only the retired round's signs.
  always_ff @(posedge clk) begin
    if (!rst_n || clear_flush) begin
      sealed_q <= '0;
    end else begin
      sealed_q <= (capture_banks & ~(owed_q & (refill_read_q | bank_read))) |
          (sealed_q & ~capture_banks & ~bank_read);
    end
  end

  // No write-back lands in a bank after its capture and before the next round reads it
  always_comb begin
    write_after_capture = 1'b1;
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      if (proc_store_post_write[proc].valid) begin
        write_after_capture &= !sealed_q[bank_index(proc_store_post_write[proc].bank)];
      end
      if (proc_store_chan_write[proc].valid) begin
        write_after_capture &= !sealed_q[bank_index(proc_store_chan_write[proc].bank)];
      end
      if (proc_store_cmsg_write[proc].valid) begin
        write_after_capture &= !sealed_q[bank_index(proc_store_cmsg_write[proc].bank)];
      end
    end
  end

  // A refilled slot's Z bank takes no write of the new round before the Z capture of the round
  // that left it
  always_comb begin
    z_bank_held = 1'b1;
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      cq_post_write_t post;
      cq_chan_write_t chan;
      cq_cmsg_write_t cmsg;
      post = proc_store_post_write[proc];
      chan = proc_store_chan_write[proc];
      cmsg = proc_store_cmsg_write[proc];
      if (post.valid && (post.bank.side == 1'(SIDE_Z)) && owed_q[bank_index(post.bank)]) begin
        z_bank_held &= (read_generation_q[bank_index(post.bank)][post.col_block] !=
                        generation_q[post.bank.slot]);
      end
      if (chan.valid && (chan.bank.side == 1'(SIDE_Z)) && owed_q[bank_index(chan.bank)]) begin
        z_bank_held &= (read_generation_q[bank_index(chan.bank)][chan.col_block] !=
                        generation_q[chan.bank.slot]);
      end
      if (cmsg.valid && (cmsg.bank.side == 1'(SIDE_Z)) && owed_q[bank_index(cmsg.bank)]) begin
        z_bank_held &=
            (row_generation_q[bank_index(cmsg.bank)][cmsg.row] != generation_q[cmsg.bank.slot]);
      end
    end
  end

  // The store's scoreboard holds exactly the reads still owed a write-back. With no count
  // above one, a block owes one exactly where its low bit is set.
  assign pending_agrees = (read_count_high_q == '0) && (pending == read_count_low_q);

  // Note the round that enters position 0 at each shift of the bin buffer
  always_ff @(posedge clk) begin
    if (!rst_n || clear_flush) begin
      loaded_q <= '0;
    end else if (store_shift_valid) begin
      loaded_q[0] <= '0;
      if (window[0].occupied && !window[0].abort_marker) begin
        loaded_q[0].round <= 1'b1;
        loaded_q[0].valid <= window[0].valid;
        loaded_q[0].soft_round <= window[0].soft_round;
        loaded_q[0].experiment <= window[0].experiment;
        loaded_q[0].seq <= window[0].seq;
      end
      for (int pos = 1; pos < BIN_POSITIONS; pos++) begin
        loaded_q[pos] <= loaded_q[pos-1];
      end
    end
  end

  // Find the FRESH reads of measurement blocks of soft rounds
  always_comb begin
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      cq_slot_round_t var_round;
      var_round = slot_round[proc_store_var_req[proc].bank.slot];
      soft_fresh_read[proc] = read_accept[proc] &&
          (store_proc_var_data[proc].state == BLOCK_FRESH) && var_round.valid &&
          var_round.soft_round && (int'(proc_store_var_req[proc].col_block) >= DATA_BLOCKS);
    end
  end

  // A FRESH soft read is processor 0's and finds the bins that its own round brought, in the
  // entry of its position
  always_comb begin
    soft_read_bins = 1'b1;
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      cq_slot_round_t var_round;
      var_round = slot_round[proc_store_var_req[proc].bank.slot];
      if (soft_fresh_read[proc]) begin
        soft_read_bins &= (proc == 0) && bin_proc_hit && (int'(var_round.position) < BIN_POSITIONS);
        for (int pos = 0; pos < BIN_POSITIONS; pos++) begin
          soft_read_bins &= (bin_entry_match[pos] == (int'(var_round.position) == pos));
          if (bin_entry_match[pos]) begin
            soft_read_bins &= loaded_q[pos].round && loaded_q[pos].soft_round &&
                (loaded_q[pos].experiment == var_round.experiment) &&
                (loaded_q[pos].seq == var_round.seq);
          end
        end
      end
    end
  end

  // Its layer belongs to the check round at position 0, seen at the row read a cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_fresh_q <= 1'b0;
    end else begin
      soft_fresh_q <= soft_fresh_read[0];
    end
  end

  assign soft_read_layer = !soft_fresh_q || (proc_store_cmsg_req[0].valid &&
      slot_round[proc_store_cmsg_req[0].bank.slot].valid &&
      (slot_round[proc_store_cmsg_req[0].bank.slot].position == '0));

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (checking) begin
      a_read_isolated : assert (read_isolated);
      a_row_isolated : assert (row_isolated);
      a_read_not_pending : assert (read_not_pending);
      a_write_after_read : assert (write_after_read);
      a_write_isolated : assert (write_isolated);
      a_row_write_isolated : assert (row_write_isolated);
      a_capture_complete : assert (!(capture_z || capture_x) || capture_complete);
      a_committed_untouched : assert (committed_untouched);
      a_fold_isolated : assert (fold_isolated);
      a_pending_agrees : assert (pending_agrees);
      a_finish_not_held : assert (finish_not_held);
      a_write_after_capture : assert (write_after_capture);
      a_z_bank_held : assert (z_bank_held);
    end
  end
`else
  a_read_isolated :
  assert property (@(posedge clk) disable iff (!checking) read_isolated)
  else $error("boundary props: read joins rounds that are invalid, captured or of two experiments");

  a_row_isolated :
  assert property (@(posedge clk) disable iff (!checking) row_isolated)
  else $error("boundary props: check row read of an invalid or captured round");

  a_read_not_pending :
  assert property (@(posedge clk) disable iff (!checking) read_not_pending)
  else $error("boundary props: read passes a pending write-back of its block");

  a_write_after_read :
  assert property (@(posedge clk) disable iff (!checking) write_after_read)
  else $error("boundary props: write without a read owed a write-back");

  a_write_isolated :
  assert property (@(posedge clk) disable iff (!checking) write_isolated)
  else $error("boundary props: write into a captured round or a reused slot");

  a_row_write_isolated :
  assert property (@(posedge clk) disable iff (!checking) row_write_isolated)
  else $error("boundary props: check message written to a round its layer did not read");

  a_capture_complete :
  assert property (@(posedge clk) disable iff (!checking)
      (capture_z || capture_x) |-> capture_complete)
  else $error("boundary props: capture before every write-back of its bank");

  a_committed_untouched :
  assert property (@(posedge clk) disable iff (!checking) committed_untouched)
  else $error("boundary props: access to a captured round");

  a_fold_isolated :
  assert property (@(posedge clk) disable iff (!checking) fold_isolated)
  else $error("boundary props: fold outside the committing round's experiment");

  a_finish_not_held :
  assert property (@(posedge clk) disable iff (!checking) finish_not_held)
  else $error("boundary props: layer takes a syndrome while its fold is owed");

  a_write_after_capture :
  assert property (@(posedge clk) disable iff (!checking) write_after_capture)
  else $error("boundary props: write-back into a bank after its capture");

  a_z_bank_held :
  assert property (@(posedge clk) disable iff (!checking) z_bank_held)
  else $error("boundary props: new round writes the Z bank before the old round's Z capture");

  a_pending_agrees :
  assert property (@(posedge clk) disable iff (!checking) pending_agrees)
  else $error("boundary props: scoreboard differs from the reads owed a write-back");

  // The proofs state the bin part in their own harness, because the schedule part is not
  // proven there
  a_soft_read_bins :
  assert property (@(posedge clk) disable iff (!checking) soft_read_bins)
  else $error("boundary props: FRESH soft read outside processor 0 or without its own bins");

  a_soft_read_layer :
  assert property (@(posedge clk) disable iff (!checking) soft_read_layer)
  else $error("boundary props: FRESH soft read from a check round past position 0");
`endif

endmodule
