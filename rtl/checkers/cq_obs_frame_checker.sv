// Observable and frame unit checker

module cq_obs_frame_checker
  import cq_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input cq_clear_t      seq_obs_clear,
    input logic           commit_obs_valid,
    input logic           obs_commit_ready,
    input cq_commit_t     commit_obs_data,
    input logic           ff_valid,
    input logic           ff_ready,
    input cq_ff_payload_t ff_payload,
    input logic           obs_dma_record_valid,
    input logic           dma_obs_record_ready,
    input cq_record_t     obs_dma_record,
    input logic           obs_seq_ff_taken,
    input logic           obs_seq_records_taken,
    input logic           obs_seq_idle,
    input logic           ff_wanted,
    input logic           ff_full,
    input logic           ff_push,
    input logic           record_wanted,
    input logic           record_full,
    input logic           record_push,
    input logic           record_push_last,

    // Post-processing flags of the pushed record, the held result and the event
    input cq_record_type_e                 push_record_type,
    input logic            [NUM_SIDES-1:0] push_post_processed,
    input logic            [NUM_SIDES-1:0] push_unsolved,
    input logic            [NUM_SIDES-1:0] result_post_processed,
    input logic            [NUM_SIDES-1:0] result_unsolved,
    input logic            [NUM_SIDES-1:0] event_post_processed,
    input logic            [NUM_SIDES-1:0] event_unsolved
);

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

  int unsigned accepted_q;
  int unsigned ff_pushed_q;
  int unsigned groups_pushed_q;
  int unsigned groups_taken_q;
  int unsigned records_in_group_q;
  int unsigned records_queued_q;
  logic        accept;
  logic        unused_data;

  assign accept = commit_obs_valid && obs_commit_ready;
  assign unused_data = ^{commit_obs_data};

  // Count results, transfers and records
  always_ff @(posedge clk) begin
    if (!rst_n || seq_obs_clear.flush) begin
      accepted_q <= 0;
      ff_pushed_q <= 0;
      groups_pushed_q <= 0;
      groups_taken_q <= 0;
      records_in_group_q <= 0;
      records_queued_q <= 0;
    end else begin
      if (accept) begin
        accepted_q <= accepted_q + 1;
      end
      if (ff_push) begin
        ff_pushed_q <= ff_pushed_q + 1;
      end
      if (record_push_last) begin
        groups_pushed_q <= groups_pushed_q + 1;
        records_in_group_q <= 0;
      end else if (record_push) begin
        records_in_group_q <= records_in_group_q + 1;
      end
      if (obs_seq_records_taken) begin
        groups_taken_q <= groups_taken_q + 1;
      end
      records_queued_q <= records_queued_q + (record_push ? 1 : 0) -
          ((obs_dma_record_valid && dma_obs_record_ready) ? 1 : 0);
    end
  end

  a_ff_held :
  assert property (@(posedge clk) disable iff (!checking)
      ff_valid && !ff_ready |=> ff_valid && $stable(
      ff_payload
  ))
  else $error("obs_frame: feed-forward transfer dropped or changed before ready");

  a_record_held :
  assert property (@(posedge clk) disable iff (!checking)
      obs_dma_record_valid && !dma_obs_record_ready |=>
      seq_obs_clear.active || (obs_dma_record_valid && $stable(
      obs_dma_record
  )))
  else $error("obs_frame: record dropped or changed before ready, outside a soft clear");

  a_ff_room :
  assert property (@(posedge clk) disable iff (!checking) ff_wanted |-> !ff_full)
  else $error("obs_frame: feed-forward queue full although a credit was reserved");

  a_record_room :
  assert property (@(posedge clk) disable iff (!checking) record_wanted |-> !record_full)
  else $error("obs_frame: record queue full although credits were reserved");

  a_record_depth :
  assert property (@(posedge clk) disable iff (!checking) records_queued_q <= RECORD_QUEUE_DEPTH)
  else $error("obs_frame: record queue overflow");

  a_one_transfer_per_result :
  assert property (@(posedge clk) disable iff (!checking)
      (ff_pushed_q <= accepted_q) && (accepted_q <= ff_pushed_q + 1))
  else $error("obs_frame: feed-forward transfers differ from commit results");

  a_group_size :
  assert property (@(posedge clk) disable iff (!checking)
      record_push |-> records_in_group_q < RECORDS_PER_ROUND)
  else $error("obs_frame: more records for one result than reserved");

  a_group_taken :
  assert property (@(posedge clk) disable iff (!checking)
      obs_seq_records_taken |-> groups_taken_q < groups_pushed_q)
  else $error("obs_frame: record credits returned for a result not yet queued");

  a_abort_payload :
  assert property (@(posedge clk) disable iff (!checking)
      ff_valid && ff_payload.aborted |-> (ff_payload.flips == '0) && !ff_payload.final_round)
  else $error("obs_frame: abort transfer carries flips or a final flag");

  a_ff_taken :
  assert property (@(posedge clk) disable iff (!checking)
      obs_seq_ff_taken == (ff_valid && ff_ready))
  else $error("obs_frame: feed-forward credit return without a transfer");

  a_clear_holds_records :
  assert property (@(posedge clk) disable iff (!checking)
      seq_obs_clear.active |-> !obs_dma_record_valid && !accept && !ff_push && !record_push)
  else
    $error("obs_frame: result taken, or transfer or record formed or offered during a soft clear");

  // Check the post-processing flags
  a_unsolved_post_processed :
  assert property (@(posedge clk) disable iff (!checking)
      commit_obs_valid |-> (commit_obs_data.unsolved & ~commit_obs_data.post_processed) == '0)
  else $error("obs_frame: unsolved side that was not post-processed");

  a_post_flags_round :
  assert property (@(posedge clk) disable iff (!checking)
      record_push && (push_record_type inside {RECORD_ROUND, RECORD_FAULT}) |->
      (push_post_processed == result_post_processed) && (push_unsolved == result_unsolved))
  else $error("obs_frame: round or fault record without its round's post-processing flags");

  a_post_flags_closing :
  assert property (@(posedge clk) disable iff (!checking)
      obs_dma_record_valid && (obs_dma_record.header.record_type inside {RECORD_END, RECORD_ERROR})
      |-> (obs_dma_record.header.post_processed == '0) && (obs_dma_record.header.unsolved == '0))
  else $error("obs_frame: end or error record with post-processing flags");

  a_post_event :
  assert property (@(posedge clk) disable iff (!checking)
      accept && commit_obs_data.round_valid |=>
      (event_post_processed == $past(
      commit_obs_data.post_processed
  )) && (event_unsolved == $past(
      commit_obs_data.unsolved
  )))
  else $error("obs_frame: post-processing events differ from the accepted round");

  a_post_event_idle :
  assert property (@(posedge clk) disable iff (!checking)
      !(accept && commit_obs_data.round_valid) |=>
      (event_post_processed == '0) && (event_unsolved == '0))
  else $error("obs_frame: post-processing event without an accepted round");

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!checking)
      seq_obs_clear.flush |=> obs_seq_idle && !obs_dma_record_valid && (records_queued_q == 0))
  else $error("obs_frame: unit not idle and empty after a soft clear flush");

endmodule
