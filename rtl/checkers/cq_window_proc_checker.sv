// Window processor checker

module cq_window_proc_checker
  import cq_pkg::*;
  import cq_proc_pkg::*;
(
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The reset that clears the design also disables these assertions
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // verilator lint_off UNUSEDSIGNAL
    // Only the fields that the checks need are read

    input cq_seq_proc_t                                seq_proc_ctrl,
    input cq_proc_status_t                             proc_seq_status,
    input logic            [NUM_SIDES-1:0][WINDOW-1:0] commit_proc_fold_hold,
    input logic            [NUM_SIDES-1:0][WINDOW-1:0] commit_proc_post_hold,
    input logic                                        post_enable,

    input logic             [NUM_BANKS-1:0] proc_store_read_banks,
    input cq_var_read_req_t                 proc_store_var_req,
    input logic                             store_proc_var_ready,
    input cq_row_req_t                      proc_store_cmsg_req,
    input cq_row_req_t                      proc_store_syn_req,
    input cq_post_write_t                   proc_store_post_write,
    input cq_cmsg_write_t                   proc_store_cmsg_write,

    input logic                                   issue_top_open,
    input cq_edge_tag_t                           issue_read_tag,
    input logic                                   read_stage_busy,
    input logic                                   soft_priors_built,
    input cq_var_read_data_t                      store_proc_var_data,
    input logic                                   read_edge_write,
    input logic              [   EDGE_ADDR_W-1:0] read_edge_addr,
    input cq_cn_update_t                          read_check_update,
    input cq_cn_finish_t                          read_check_finish,
    input cq_layer_ready_t                        read_writeback_ready,
    input logic                                   read_finish_defer,
    input logic              [FINISH_COUNT_W-1:0] read_finish_pending,
    input logic              [   EDGE_ADDR_W-1:0] writeback_edge_addr,
    input logic              [          CIRC-1:0] writeback_check_acc,
    input logic                                   writeback_top_done,

    input logic [              1:0] drain_count_q,
    input logic [LAYER_COUNT_W-1:0] layers_opened_q,
    input logic [LAYER_COUNT_W-1:0] layers_done_q,
    input logic [LAYER_COUNT_W-1:0] retire_opened_q,
    input logic [LAYER_COUNT_W-1:0] retire_finalized_q,

    input logic [     ROW_W-1:0] walk_row_q,
    input logic [BLOCK_ROWS-1:0] walk_row_select_q
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned WORDS = NUM_BANKS * COL_BLOCKS;

  // Check only once a first reset has cleared the design. The flag starts at zero in
  // simulation, before any reset, so it carries an initial value on purpose.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic checking;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen_q;

  logic                                               read_accept;
  int unsigned                                        read_word;
  int unsigned                                        write_word;
  logic                                               same_word;

  logic        [        WORDS-1:0]                    pending_q;
  logic        [        WORDS-1:0][LAYER_COUNT_W-1:0] pending_layer_q;
  logic        [LAYER_COUNT_W-1:0]                    layer_q;
  logic        [LAYER_COUNT_W-1:0]                    layer_now;
  logic        [   EDGE_DEPTH-1:0]                    edge_full_q;
  logic        [LAYER_COUNT_W-1:0]                    done_q;
  logic        [LAYER_COUNT_W-1:0]                    writeback_layer;
  int unsigned                                        reads_q         [1<<LAYER_COUNT_W];
  int unsigned                                        writes_q;
  int unsigned                                        starts_q;
  int unsigned                                        issued_q;
  int unsigned                                        drained_q;
  logic                                               issue_owed_q;
  logic        [              1:0]                    drain_owed_q;
  int unsigned                                        issue_wait_q;
  int unsigned                                        drain_wait_q;
  logic        [    NUM_SIDES-1:0][       WINDOW-1:0] fold_hold_q;
  logic                                               syn_held;
  int unsigned                                        issue_limit;

  // Look up a fold hold by bank tag, a slot past the window reading as clear
  function automatic logic held(input logic [NUM_SIDES-1:0][WINDOW-1:0] hold, input cq_bank_t bank);
    return (int'(bank.slot) < WINDOW) && hold[bank.side][bank.slot];
  endfunction

  // Look up whether a bank tag is one of the banks claimed for the phase
  function automatic logic claimed(input cq_bank_t bank);
    return (int'(bank.slot) < WINDOW) &&
        proc_store_read_banks[int'(bank.side)*WINDOW+int'(bank.slot)];
  endfunction

  assign read_accept = proc_store_var_req.valid && store_proc_var_ready;
  assign read_word = (int'(proc_store_var_req.bank.side) * WINDOW +
                      int'(proc_store_var_req.bank.slot)) * COL_BLOCKS +
      int'(proc_store_var_req.col_block);
  assign write_word = (int'(proc_store_post_write.bank.side) * WINDOW +
                       int'(proc_store_post_write.bank.slot)) * COL_BLOCKS +
      int'(proc_store_post_write.col_block);
  assign same_word = proc_store_post_write.valid && (read_word == write_word);
  assign layer_now = issue_read_tag.first ? layer_q + 1'b1 : layer_q;
  assign writeback_layer = done_q + 1'b1;

  // Keep the hold of the previous cycle, when the finish was decided
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_hold_q <= '0;
    end else begin
      fold_hold_q <= commit_proc_fold_hold | commit_proc_post_hold;
    end
  end

  assign syn_held = held(
      commit_proc_fold_hold | commit_proc_post_hold, proc_store_syn_req.bank
  ) || held(
      fold_hold_q, proc_store_syn_req.bank
  );

  // Track own reads, edge slots and layers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      pending_layer_q <= '0;
      layer_q <= '0;
      edge_full_q <= '0;
      done_q <= '0;
      for (int l = 0; l < (1 << LAYER_COUNT_W); l++) begin
        reads_q[l] <= 0;
      end
      writes_q  <= 0;
      starts_q  <= 0;
      issued_q  <= 0;
      drained_q <= 0;
    end else begin
      if (issue_top_open) begin
        layer_q <= layer_q + 1'b1;
      end
      if (proc_store_post_write.valid && (write_word < WORDS)) begin
        pending_q[write_word] <= 1'b0;
      end
      if (read_accept && (read_word < WORDS)) begin
        pending_q[read_word] <= 1'b1;
        pending_layer_q[read_word] <= layer_now;
      end
      if (proc_store_post_write.valid) begin
        edge_full_q[writeback_edge_addr] <= 1'b0;
      end
      if (read_edge_write) begin
        edge_full_q[read_edge_addr] <= 1'b1;
      end
      if (read_accept) begin
        reads_q[layer_now] <= (issue_top_open ? 0 : reads_q[layer_now]) + 1;
      end
      if (proc_store_post_write.valid) begin
        writes_q <= writeback_top_done ? 0 : writes_q + 1;
      end
      if (writeback_top_done) begin
        done_q <= done_q + 1'b1;
      end
      if (seq_proc_ctrl.start) begin
        starts_q <= starts_q + 1;
      end
      if (proc_seq_status.issued) begin
        issued_q <= issued_q + 1;
      end
      if (proc_seq_status.drained) begin
        drained_q <= drained_q + 1;
      end
    end
  end

  // Time since the phase start without issued, and since the last drained or issued
  // without drained
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_owed_q <= 1'b0;
      drain_owed_q <= '0;
      issue_wait_q <= 0;
      drain_wait_q <= 0;
    end else begin
      if (seq_proc_ctrl.start) begin
        issue_owed_q <= 1'b1;
      end else if (proc_seq_status.issued) begin
        issue_owed_q <= 1'b0;
      end
      drain_owed_q <= drain_owed_q + 2'(proc_seq_status.issued) - 2'(proc_seq_status.drained);
      issue_wait_q <= (issue_owed_q && !proc_seq_status.issued) ? issue_wait_q + 1 : 0;
      drain_wait_q <= ((drain_owed_q != '0) && !proc_seq_status.drained) ? drain_wait_q + 1 : 0;
    end
  end

  // Reads
  a_read_into_r1 :
  assert property (@(posedge clk) disable iff (!checking) read_accept |=> read_stage_busy)
  else $error("window_proc: accepted read did not enter the read stages");
  a_no_orphan_edge :
  assert property (@(posedge clk) disable iff (!checking)
      (!read_accept ##1 !read_accept) |=> !read_stage_busy)
  else $error("window_proc: read stages hold an edge that no read accepted");
  a_soft_fresh_processor :
  assert property (@(posedge clk) disable iff (!checking)
      (read_accept && issue_read_tag.soft_measurement &&
       (store_proc_var_data.state == BLOCK_FRESH)) |-> soft_priors_built)
  else $error("window_proc: FRESH soft measurement read by a processor without soft priors");
  a_read_word_range :
  assert property (@(posedge clk) disable iff (!checking) read_accept |-> (read_word < WORDS))
  else $error("window_proc: read of a bank or column block out of range");

  a_read_bank_claimed :
  assert property (@(posedge clk) disable iff (!checking) proc_store_var_req.valid |-> claimed(
      proc_store_var_req.bank
  ))
  else $error("window_proc: read request to a bank not claimed at the phase start");
  a_cmsg_bank_claimed :
  assert property (@(posedge clk) disable iff (!checking) proc_store_cmsg_req.valid |-> claimed(
      proc_store_cmsg_req.bank
  ))
  else $error("window_proc: message read from a bank not claimed at the phase start");

  // Own scoreboard protocol, where a read waits for the cycle after its word's write-back
  a_read_not_pending :
  assert property (@(posedge clk) disable iff (!checking) read_accept |-> !pending_q[read_word])
  else $error("window_proc: read of a word that this processor still has to write back");
  a_write_was_read :
  assert property (@(posedge clk) disable iff (!checking)
      proc_store_post_write.valid |-> pending_q[write_word])
  else $error("window_proc: write-back of a word that this processor did not read");
  a_no_repeat_in_layer :
  assert property (@(posedge clk) disable iff (!checking)
      (proc_store_var_req.valid && pending_q[read_word] && !same_word) |->
      (pending_layer_q[read_word] != layer_now))
  else $error("window_proc: layer reads one word twice and waits on itself");

  // Write-back count per layer
  a_layer_written_once :
  assert property (@(posedge clk) disable iff (!checking)
      writeback_top_done |-> (writes_q + 1 == reads_q[writeback_layer]))
  else $error("window_proc: layer wrote back a different number of words than it read");
  a_message_written_at_start :
  assert property (@(posedge clk) disable iff (!checking)
      proc_store_cmsg_write.valid |-> (writes_q == 0))
  else $error("window_proc: check message written after the layer's first write-back");

  // Phase pulses
  a_start_after_issued :
  assert property (@(posedge clk) disable iff (!checking)
      seq_proc_ctrl.start |-> (starts_q == issued_q))
  else $error("window_proc: phase started before the previous phase issued");
  a_issued_once :
  assert property (@(posedge clk) disable iff (!checking)
      proc_seq_status.issued |-> (issued_q < starts_q))
  else $error("window_proc: issued pulse without a started phase");
  a_drained_after_issued :
  assert property (@(posedge clk) disable iff (!checking)
      proc_seq_status.drained |-> (drained_q < issued_q))
  else $error("window_proc: drained pulse before the phase issued");

  // Phase latency, which the chain proofs assume. A bank with the post-processor on can hold a
  // phase-B finish until the correction of the round retired at the shift has landed.
  assign issue_limit = post_enable ? PROC_ISSUE_LIMIT + POST_D_LIMIT : PROC_ISSUE_LIMIT;

  a_issue_latency :
  assert property (@(posedge clk) disable iff (!checking)
      issue_owed_q && !proc_seq_status.issued |-> (issue_wait_q + 1 < issue_limit))
  else $error("window_proc: issued more than %0d cycles after the start pulse", issue_limit);
  a_drain_latency :
  assert property (@(posedge clk) disable iff (!checking)
      (drain_owed_q != '0) && !proc_seq_status.drained |-> (drain_wait_q + 1 < PROC_DRAIN_LIMIT))
  else
    $error(
        "window_proc: drained more than %0d cycles after issued or the last drained",
        PROC_DRAIN_LIMIT
    );

  // Finish against the fold hold
  a_finish_not_held :
  assert property (@(posedge clk) disable iff (!checking) proc_store_syn_req.valid |-> !syn_held)
  else $error("window_proc: layer took its syndrome while a fold to its check round is owed");
  a_finish_queue_room :
  assert property (@(posedge clk) disable iff (!checking)
      read_finish_defer |-> (int'(read_finish_pending) < FINISH_DEPTH))
  else $error("window_proc: more finishes wait than the queue holds");
  a_finish_alone :
  assert property (@(posedge clk) disable iff (!checking)
      (read_check_finish.valid && read_check_update.valid) |->
      (read_check_finish.acc != read_check_update.acc))
  else $error("window_proc: finish and update of one accumulator in a cycle");
  a_finish_after_writeback :
  assert property (@(posedge clk) disable iff (!checking)
      (read_check_finish.valid && proc_store_post_write.valid) |->
      (read_check_finish.acc != writeback_check_acc[0]))
  else $error("window_proc: accumulator finished while it is written back");
  a_one_finish :
  assert property (@(posedge clk) disable iff (!checking)
      read_check_finish.valid |-> !(read_check_update.valid && read_check_update.finish))
  else $error("window_proc: two layers finish in one cycle");
  a_finish_tells_writeback :
  assert property (@(posedge clk) disable iff (!checking)
      (read_check_finish.valid || (read_check_update.valid && read_check_update.finish)) |->
      read_writeback_ready.valid)
  else $error("window_proc: layer finished without telling write-back");

  // Edge buffer
  a_edge_slot_free :
  assert property (@(posedge clk) disable iff (!checking)
      read_edge_write |-> !edge_full_q[read_edge_addr])
  else $error("window_proc: edge buffer slot written while still in use");
  a_edge_slot_full :
  assert property (@(posedge clk) disable iff (!checking)
      proc_store_post_write.valid |-> edge_full_q[writeback_edge_addr])
  else $error("window_proc: write-back from an empty edge buffer slot");

  // Accumulator handover
  a_acc_not_shared :
  assert property (@(posedge clk) disable iff (!checking)
      (read_check_update.valid && proc_store_post_write.valid) |->
      (read_check_update.acc != writeback_check_acc[0]))
  else $error("window_proc: accumulator updated while its layer is written back");

  // Bookkeeping bounds of the processor. A layer may open while the layer two back finishes its
  // last three write-backs on the same accumulator, so one more layer than accumulators can be
  // in flight, which the 3-bit counters still tell apart.
  a_drain_queue_room :
  assert property (@(posedge clk) disable iff (!checking)
      proc_seq_status.issued |-> (drain_count_q < 2'd2) || proc_seq_status.drained)
  else $error("window_proc: a third phase waits for its drain");
  a_layers_outstanding :
  assert property (@(posedge clk) disable iff (!checking)
      (int'(LAYER_COUNT_W'(layers_opened_q - layers_done_q)) <= NUM_ACC + 1))
  else $error("window_proc: more layers in flight than the counters can tell apart");
  a_retiring_outstanding :
  assert property (@(posedge clk) disable iff (!checking)
      (int'(LAYER_COUNT_W'(retire_opened_q - retire_finalized_q)) <= NUM_ACC + 1))
  else $error("window_proc: more oldest-round layers in flight than the counters can tell apart");

  // Walk row copy
  a_walk_row_agrees :
  assert property (@(posedge clk) disable iff (!checking)
      walk_row_select_q == (BLOCK_ROWS'(1) << walk_row_q))
  else $error("window_proc: one-hot walk row differs from the row");

endmodule
