// Ingest assertions

module cq_ingest_checker
  import cq_pkg::*;
#(
    localparam int unsigned LEVEL_W = $clog2(ROUND_FIFO_DEPTH + 1)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic            [ AXIS_W-1:0] s_axis_tdata,
    input logic                          s_axis_tvalid,
    input logic                          s_axis_tready,
    input logic                          s_axis_tlast,
    input logic                          clear_active,
    input logic                          clear_flush,
    input logic                          ingest_seq_head_valid,
    input cq_round_entry_t               ingest_seq_head,
    input logic                          seq_ingest_pop,
    input logic                          round_fifo_push,
    input logic                          round_fifo_full,
    input logic            [LEVEL_W-1:0] round_fifo_free,
    input logic            [        1:0] stage_count_q,
    input logic            [        1:0] stage_kept,
    input logic            [        1:0] stage_produced
);

  // Note a flush until its clear ends. The flag is still set in the first cycle after the
  // clear, so that cycle is checked too.
  logic flushed_q;
  logic queue_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed_q <= 1'b0;
    end else begin
      flushed_q <= clear_flush || (flushed_q && clear_active);
    end
  end

  assign queue_empty = (round_fifo_free == LEVEL_W'(ROUND_FIFO_DEPTH)) && (stage_count_q == '0);

`ifdef FORMAL
  // The proofs take the soft clear's properties as immediate assertions
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert_clear_holds_queue :
      assert (!clear_active || (!round_fifo_push && !ingest_seq_head_valid));
      assert_clear_empties : assert (!flushed_q || queue_empty);
    end
  end
`else

  // Check the stream slave
  assert_tready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else $error("tready high in reset");

  assert_tready_low_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear_active |-> !s_axis_tready)
  else $error("tready high during a soft clear");

  assert_tready_needs_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tready |-> round_fifo_free >= LEVEL_W'(2))
  else $error("tready high with fewer than two free entries");

  assert_master_holds_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=>
      s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tlast
  ))
  else $error("stream master changed a beat before tready");

  // Check the round FIFO
  assert_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) round_fifo_push |-> !round_fifo_full)
  else $error("round FIFO pushed when full");

  assert_pop_with_head :
  assert property (@(posedge clk) disable iff (!rst_n) seq_ingest_pop |-> ingest_seq_head_valid)
  else $error("round FIFO popped without a valid head");

  assert_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_seq_head_valid && !seq_ingest_pop |=>
      !ingest_seq_head_valid || $stable(
      ingest_seq_head
  ))
  else $error("round FIFO head changed before its pop");

  assert_marker_without_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_seq_head_valid && ingest_seq_head.abort_marker |-> ingest_seq_head.events == '0)
  else $error("abort marker carries detection events");

  assert_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ({1'b0, stage_kept} + {1'b0, stage_produced}) <= 3'd2)
  else $error("staging registers overflow");

  // Check the soft clear
  assert_clear_holds_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_active |-> !round_fifo_push && !ingest_seq_head_valid)
  else $error("round queue pushed or offered during a soft clear");

  assert_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n) flushed_q |-> queue_empty)
  else $error("round queue or staging not empty from a soft clear flush to the clear's end");
`endif

endmodule
