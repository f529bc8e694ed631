// Store protocol checker

module cq_store_checker
  import cq_pkg::*;
(
    input logic                                                           clk,
    input logic                                                           rst_n,
    input logic             [        NUM_PROC-1:0][        NUM_BANKS-1:0] proc_store_read_banks,
    input cq_var_read_req_t [        NUM_PROC-1:0]                        proc_store_var_req,
    input logic             [        NUM_PROC-1:0]                        store_proc_var_ready,
    input cq_chan_write_t   [        NUM_PROC-1:0]                        proc_store_chan_write,
    input cq_post_write_t   [        NUM_PROC-1:0]                        proc_store_post_write,
    input cq_row_req_t      [        NUM_PROC-1:0]                        proc_store_cmsg_req,
    input cq_cmsg_write_t   [        NUM_PROC-1:0]                        proc_store_cmsg_write,
    input cq_row_req_t      [        NUM_PROC-1:0]                        proc_store_syn_req,
    input logic                                                           shift_valid,
    input logic             [          SLOT_W-1:0]                        shift_slot,
    input cq_syn_folds_t                                                  commit_store_fold,
    input logic             [       NUM_SIDES-1:0]                        commit_store_block_valid,
    input logic             [       NUM_SIDES-1:0][           SLOT_W-1:0] commit_store_block_slot,
    input logic             [       NUM_BANKS-1:0][       COL_BLOCKS-1:0] pending,
    input logic                                                           clear_flush,
    input logic                                                           kept_mask_valid,
    input logic             [      COL_BLOCKS-1:0]                        capture_fresh,
    input cq_post_word_t    [      COL_BLOCKS-1:0]                        capture_posts,
    input logic             [LEVEL_THRESHOLDS-1:0][LEVEL_THRESHOLD_W-1:0] threshold,
    input cq_side_levels_t                                                capture_levels
);

  logic     [ NUM_PROC-1:0]                 read_accept;
  logic     [ NUM_PROC-1:0]                 write_pending;
  logic     [ NUM_PROC-1:0]                 write_blocked;
  logic     [NUM_BANKS-1:0][COL_BLOCKS-1:0] read_since_shift_q;
  logic     [NUM_BANKS-1:0][COL_BLOCKS-1:0] read_since_shift;
  logic     [NUM_BANKS-1:0][COL_BLOCKS-1:0] read_before_shift_q;
  logic     [NUM_BANKS-1:0][COL_BLOCKS-1:0] read_hit;
  logic     [NUM_BANKS-1:0][COL_BLOCKS-1:0] write_hit;
  logic     [NUM_BANKS-1:0][COL_BLOCKS-1:0] shift_hit;
  logic     [ NUM_PROC-1:0]                 write_retired;
  logic     [ NUM_PROC-1:0]                 write_retired_q;
  cq_bank_t [ NUM_PROC-1:0]                 write_bank_q;
  logic                                     newest_valid_q;
  logic     [   SLOT_W-1:0]                 newest_slot_q;

  function automatic int unsigned bank_index(input cq_bank_t bank);
    return int'(bank.side) * WINDOW + int'(bank.slot);
  endfunction

  // Track the slot that the last shift filled
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_valid_q <= 1'b0;
      newest_slot_q  <= '0;
    end else if (shift_valid) begin
      newest_valid_q <= 1'b1;
      newest_slot_q  <= shift_slot;
    end
  end

  // Decode the accepted reads, the write-backs and the shifted slot per bank and block
  always_comb begin
    read_hit  = '0;
    write_hit = '0;
    shift_hit = '0;
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      if (read_accept[proc] && (int'(proc_store_var_req[proc].bank.slot) < WINDOW) &&
          (int'(proc_store_var_req[proc].col_block) < COL_BLOCKS)) begin
        read_hit[bank_index(proc_store_var_req[proc].bank)][proc_store_var_req[proc].col_block] =
            1'b1;
      end
      if (proc_store_post_write[proc].valid &&
          (int'(proc_store_post_write[proc].bank.slot) < WINDOW) &&
          (int'(proc_store_post_write[proc].col_block) < COL_BLOCKS)) begin
        write_hit[bank_index(proc_store_post_write[proc].bank)][
            proc_store_post_write[proc].col_block] = 1'b1;
      end
    end
    if (shift_valid && (int'(shift_slot) < WINDOW)) begin
      for (int side = 0; side < NUM_SIDES; side++) begin
        shift_hit[side*WINDOW+int'(shift_slot)] = '1;
      end
    end
  end

  // Note blocks read since their slot was last refilled, and keep the reads of the retired
  // round whose write-back is still owed after the shift
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_since_shift_q  <= '0;
      read_before_shift_q <= '0;
    end else begin
      read_since_shift_q <= (read_since_shift_q | read_hit) & ~shift_hit;
      read_before_shift_q <=
          ((pending & shift_hit) | (read_before_shift_q & ~shift_hit)) & ~write_hit;
    end
  end

  // Reads before a shift in this cycle belong to the old round
  assign read_since_shift = read_since_shift_q & ~shift_hit;

  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_side
    // The capture block covers the bank from the cycle after the shift, before any new read
    a_block_before_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_store_block_valid[side] |->
        (read_since_shift[side*WINDOW+int'(commit_store_block_slot[side])] == '0))
    else
      $error(
          "store: bank %0d.%0d was read after its shift before its capture block rose",
          side,
          commit_store_block_slot[side]
      );
  end

  // Per-processor terms
  for (genvar proc = 0; proc < NUM_PROC; proc++) begin : g_proc
    assign read_accept[proc] = proc_store_var_req[proc].valid && store_proc_var_ready[proc];

    int unsigned write_bank;

    assign write_bank = bank_index(proc_store_post_write[proc].bank);
    assign write_pending[proc] = pending[write_bank][proc_store_post_write[proc].col_block];
    assign write_blocked[proc] = commit_store_block_valid[proc_store_post_write[proc].bank.side] &&
        (commit_store_block_slot[proc_store_post_write[proc].bank.side] ==
         proc_store_post_write[proc].bank.slot) &&
        read_since_shift[write_bank][proc_store_post_write[proc].col_block];

    // Requests stay inside the window
    a_read_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        proc_store_var_req[proc].valid |->
        (int'(proc_store_var_req[proc].bank.slot) < WINDOW) &&
        (int'(proc_store_var_req[proc].col_block) < COL_BLOCKS))
    else $error("store: processor %0d reads outside the window", proc);

    a_syn_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        proc_store_syn_req[proc].valid |->
        (int'(proc_store_syn_req[proc].bank.slot) < WINDOW) &&
        (int'(proc_store_syn_req[proc].row) < BLOCK_ROWS))
    else $error("store: processor %0d reads a syndrome row outside the window", proc);

    a_post_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        proc_store_post_write[proc].valid |->
        (int'(proc_store_post_write[proc].bank.slot) < WINDOW) &&
        (int'(proc_store_post_write[proc].col_block) < COL_BLOCKS))
    else $error("store: processor %0d writes outside the window", proc);

    a_cmsg_read_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        proc_store_cmsg_req[proc].valid |->
        (int'(proc_store_cmsg_req[proc].bank.slot) < WINDOW) &&
        (int'(proc_store_cmsg_req[proc].row) < BLOCK_ROWS))
    else $error("store: processor %0d reads a check row outside the window", proc);

    a_cmsg_write_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        proc_store_cmsg_write[proc].valid |->
        (int'(proc_store_cmsg_write[proc].bank.slot) < WINDOW) &&
        (int'(proc_store_cmsg_write[proc].row) < BLOCK_ROWS))
    else $error("store: processor %0d writes a check row outside the window", proc);

    // Reads name a bank that the processor owns in the phase
    a_read_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        proc_store_var_req[proc].valid && (int'(proc_store_var_req[proc].bank.slot) < WINDOW) |->
        proc_store_read_banks[proc][bank_index(
        proc_store_var_req[proc].bank
    )])
    else $error("store: processor %0d reads a bank that it does not own", proc);

    a_cmsg_read_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        proc_store_cmsg_req[proc].valid && (int'(proc_store_cmsg_req[proc].bank.slot) < WINDOW) |->
        proc_store_read_banks[proc][bank_index(
        proc_store_cmsg_req[proc].bank
    )])
    else $error("store: processor %0d reads check rows of a bank that it does not own", proc);

    // A write-back needs the read that set its pending bit
    a_write_after_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        proc_store_post_write[proc].valid |-> write_pending[proc])
    else $error("store: processor %0d writes a block without a pending read", proc);

    // A read of a pending block waits until the cycle after its write-back
    a_read_pending :
    assert property (@(posedge clk) disable iff (!rst_n) read_accept[proc] |-> !pending[bank_index(
        proc_store_var_req[proc].bank
    )][proc_store_var_req[proc].col_block])
    else $error("store: processor %0d read a pending block", proc);

    // The commit capture precedes the first write into a reused bank. Drains of the old round
    // still land while the bank waits, so only a write whose read followed the shift counts.
    a_write_blocked :
    assert property (@(posedge clk) disable iff (!rst_n)
        proc_store_post_write[proc].valid |-> !write_blocked[proc])
    else
      $error(
          "store: processor %0d writes block %0d of bank %0d.%0d before its capture",
          proc,
          proc_store_post_write[proc].col_block,
          proc_store_post_write[proc].bank.side,
          proc_store_post_write[proc].bank.slot
      );

    // A write-back of the retired round into its refilled slot lands while the slot is held
    // and before its capture. The hold lasts through the capture cycle, so a write in the last
    // held cycle would miss the capture.
    assign write_retired[proc] = proc_store_post_write[proc].valid &&
        read_before_shift_q[write_bank][proc_store_post_write[proc].col_block];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_retired_q[proc] <= 1'b0;
        write_bank_q[proc] <= '0;
      end else begin
        write_retired_q[proc] <= write_retired[proc];
        write_bank_q[proc] <= proc_store_post_write[proc].bank;
      end
    end

    a_retired_write_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_retired[proc] |->
        commit_store_block_valid[proc_store_post_write[proc].bank.side] &&
        (commit_store_block_slot[proc_store_post_write[proc].bank.side] ==
         proc_store_post_write[proc].bank.slot))
    else
      $error(
          "store: processor %0d writes retired bank %0d.%0d after its shift while it is not held",
          proc,
          proc_store_post_write[proc].bank.side,
          proc_store_post_write[proc].bank.slot
      );

    a_retired_write_before_capture :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_retired_q[proc] |->
        commit_store_block_valid[write_bank_q[proc].side] &&
        (commit_store_block_slot[write_bank_q[proc].side] == write_bank_q[proc].slot))
    else
      $error(
          "store: processor %0d wrote retired bank %0d.%0d in the cycle of its capture",
          proc,
          write_bank_q[proc].side,
          write_bank_q[proc].slot
      );

    // No channel word of a held bank is written before its capture
    a_chan_write_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        proc_store_chan_write[proc].valid |->
        !commit_store_block_valid[proc_store_chan_write[proc].bank.side] ||
        (commit_store_block_slot[proc_store_chan_write[proc].bank.side] !=
         proc_store_chan_write[proc].bank.slot))
    else
      $error(
          "store: processor %0d writes channel words of held bank %0d.%0d",
          proc,
          proc_store_chan_write[proc].bank.side,
          proc_store_chan_write[proc].bank.slot
      );

    // Only processor 0 owns check rows of the newest round
    if (proc != 0) begin : g_newest
      a_cmsg_newest :
      assert property (@(posedge clk) disable iff (!rst_n)
          proc_store_cmsg_write[proc].valid && newest_valid_q |->
          (proc_store_cmsg_write[proc].bank.slot != newest_slot_q))
      else $error("store: processor %0d writes a check row of the newest round", proc);
    end

    // Pairs of processors
    for (genvar other = proc + 1; other < NUM_PROC; other++) begin : g_other
      a_post_word_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          proc_store_post_write[proc].valid && proc_store_post_write[other].valid |->
          (proc_store_post_write[proc].bank != proc_store_post_write[other].bank) ||
          (proc_store_post_write[proc].col_block != proc_store_post_write[other].col_block))
      else $error("store: processors %0d and %0d write one posterior word", proc, other);

      if ((proc % 2) == (other % 2)) begin : g_same_port
        a_post_port_once :
        assert property (@(posedge clk) disable iff (!rst_n)
            proc_store_post_write[proc].valid && proc_store_post_write[other].valid |->
            (proc_store_post_write[proc].bank != proc_store_post_write[other].bank))
        else $error("store: processors %0d and %0d share one write port", proc, other);
      end

      a_owner_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          (proc_store_read_banks[proc] & proc_store_read_banks[other]) == '0)
      else $error("store: processors %0d and %0d own one bank", proc, other);

      a_read_bank_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          proc_store_var_req[proc].valid && proc_store_var_req[other].valid |->
          (proc_store_var_req[proc].bank != proc_store_var_req[other].bank))
      else $error("store: processors %0d and %0d read one bank", proc, other);

      a_chan_bank_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          proc_store_chan_write[proc].valid && proc_store_chan_write[other].valid |->
          (proc_store_chan_write[proc].bank != proc_store_chan_write[other].bank))
      else $error("store: processors %0d and %0d write one channel bank", proc, other);

      a_cmsg_read_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          proc_store_cmsg_req[proc].valid && proc_store_cmsg_req[other].valid |->
          (proc_store_cmsg_req[proc].bank != proc_store_cmsg_req[other].bank))
      else $error("store: processors %0d and %0d read one message bank", proc, other);

      a_cmsg_write_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          proc_store_cmsg_write[proc].valid && proc_store_cmsg_write[other].valid |->
          (proc_store_cmsg_write[proc].bank != proc_store_cmsg_write[other].bank))
      else $error("store: processors %0d and %0d write one message bank", proc, other);
    end
  end

  // A shift never meets an accepted read
  a_shift_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) shift_valid |-> (read_accept == '0))
  else $error("store: a read was accepted in a shift cycle");

  // Check each fold element
  for (genvar k = 0; k < COUPLING; k++) begin : g_fold
    a_fold_not_shifted :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_store_fold[k].valid && shift_valid |->
        (commit_store_fold[k].bank.slot != shift_slot))
    else $error("store: fold %0d targets the slot of the shift", k + 1);

    a_fold_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_store_fold[k].valid |->
        (int'(commit_store_fold[k].bank.slot) < WINDOW) &&
        (int'(commit_store_fold[k].row) < BLOCK_ROWS))
    else $error("store: fold %0d names a row outside the window", k + 1);

    for (genvar other = k + 1; other < COUPLING; other++) begin : g_other
      a_fold_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
          commit_store_fold[k].valid && commit_store_fold[other].valid |->
          (commit_store_fold[k].bank.slot != commit_store_fold[other].bank.slot) &&
          (commit_store_fold[k].bank.side == commit_store_fold[other].bank.side) &&
          (commit_store_fold[k].row == commit_store_fold[other].row))
      else $error("store: folds %0d and %0d of one cycle collide", k + 1, other + 1);
    end
  end

  // The soft clear's flush drops the kept FRESH mask
  a_clear_drops_kept_mask :
  assert property (@(posedge clk) disable iff (!rst_n) clear_flush |=> !kept_mask_valid)
  else $error("store: the kept FRESH mask outlived a soft clear");

  // Check the captured levels, block by block
  for (genvar block = 0; block < COL_BLOCKS; block++) begin : g_capture
    a_fresh_level_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        capture_fresh[block] |-> (capture_levels[block*CIRC+:CIRC] == '0))
    else $error("store: FRESH block %0d captures a level other than 0", block);

    for (genvar lane = 0; lane < CIRC; lane++) begin : g_lane
      logic [LEVEL_W-1:0] expected_level;
      logic               known;

      assign expected_level = post_level(cq_post_t'(capture_posts[block][lane]), threshold);
      assign known = !$isunknown(capture_posts[block][lane]) && !$isunknown(threshold);

      a_level_of_posterior :
      assert property (@(posedge clk) disable iff (!rst_n)
          !capture_fresh[block] && known |-> (capture_levels[block*CIRC+lane] == expected_level))
      else
        $error("store: block %0d lane %0d captures another level than its posterior", block, lane);
    end
  end

  a_shift_range :
  assert property (@(posedge clk) disable iff (!rst_n) shift_valid |-> (int'(shift_slot) < WINDOW))
  else $error("store: a shift names a slot outside the window");

endmodule
