// Ingest assertions

module cq_ingest_checker
  import cq_pkg::*;
#(
    localparam int unsigned QUEUE_LEVEL_W = $clog2(ROUND_FIFO_DEPTH + 1),
    localparam int unsigned BEAT_W = $clog2(BEATS_PER_SOFT_ROUND),
    localparam int unsigned QUEUE_ADDR_W = $clog2(ROUND_FIFO_DEPTH)
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic            [        AXIS_W-1:0] s_axis_tdata,
    input logic                                 s_axis_tvalid,
    input logic                                 s_axis_tready,
    input logic                                 s_axis_tlast,
    input logic                                 clear_active,
    input logic                                 clear_flush,
    input logic                                 ingest_seq_head_valid,
    input cq_round_entry_t                      ingest_seq_head,
    input logic                                 seq_ingest_pop,
    input logic                                 round_fifo_push,
    input logic                                 round_fifo_full,
    input logic            [ QUEUE_LEVEL_W-1:0] round_fifo_free,
    input logic            [ QUEUE_LEVEL_W-1:0] round_fifo_level,
    input logic            [  QUEUE_ADDR_W-1:0] round_queue_read_addr,
    input logic            [  QUEUE_ADDR_W-1:0] round_queue_read_copy,
    input logic            [               1:0] stage_count_q,
    input logic            [               1:0] stage_kept,
    input logic            [               1:0] stage_produced,
    input cq_round_entry_t [               1:0] stage_entry_q,
    input logic                                 beat_accept,
    input logic            [        AXIS_W-1:0] beat_data_q,
    input logic                                 beat_last_q,
    input logic            [        BEAT_W-1:0] beat_index_q,
    input logic                                 last_index_q,
    input logic                                 skip_to_last_q,
    input logic                                 round_soft_q,
    input logic                                 round_end,
    input logic                                 round_short,
    input logic                                 round_long,
    input logic                                 round_good,
    input logic                                 entry_b_soft,
    input logic            [SOFT_BIN_BEATS-1:0] bin_beat_load,
    input cq_round_bins_t                       ingest_bin_bins
);

  // The frame count stops one past the soft round's length, so a dropped tail is never a round
  localparam int unsigned COUNT_MAX = BEATS_PER_SOFT_ROUND + 1;
  localparam int unsigned FRAME_W = $clog2(COUNT_MAX + 1);
  localparam int unsigned ADDR_W = $clog2(ROUND_FIFO_DEPTH);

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

  assign queue_empty = (round_fifo_free == QUEUE_LEVEL_W'(ROUND_FIFO_DEPTH)) &&
      (stage_count_q == '0);

  // Frame the decoded beats by tlast alone
  logic [FRAME_W-1:0] frame_count_q;
  logic frame_soft_q;
  logic frame_soft;
  logic [FRAME_W-1:0] frame_length;
  logic [FRAME_W-1:0] frame_next;
  logic expect_short;
  logic expect_long;
  logic expect_end;
  logic [FRAME_W-1:0] held_length;

  assign frame_soft = (frame_count_q == '0) ? beat_data_q[18] : frame_soft_q;
  assign frame_length = frame_soft ? FRAME_W'(BEATS_PER_SOFT_ROUND) : FRAME_W'(BEATS_PER_ROUND);
  assign held_length = frame_soft_q ? FRAME_W'(BEATS_PER_SOFT_ROUND) : FRAME_W'(BEATS_PER_ROUND);
  assign frame_next = (frame_count_q == FRAME_W'(COUNT_MAX)) ? frame_count_q :
      frame_count_q + FRAME_W'(1);
  assign expect_short = beat_accept && beat_last_q && (frame_next < frame_length);
  assign expect_long = beat_accept && !beat_last_q && (frame_next == frame_length);
  assign expect_end = beat_accept && (frame_next == frame_length || expect_short);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_count_q <= '0;
      frame_soft_q  <= 1'b0;
    end else if (clear_flush) begin
      frame_count_q <= '0;
    end else if (beat_accept) begin
      frame_count_q <= beat_last_q ? '0 : frame_next;
      if (frame_count_q == '0) begin
        frame_soft_q <= beat_data_q[18];
      end
    end
  end

  // Assemble the expected bins of the frame and keep those of the last good soft round
  cq_round_bins_t frame_bins_q;
  cq_round_bins_t frame_bins;
  cq_round_bins_t round_bins_q;

  always_comb begin
    frame_bins = frame_bins_q;
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int var_index = 0; var_index < MEAS_VARS; var_index++) begin
        if (beat_accept && (frame_count_q == FRAME_W'(BEATS_PER_ROUND +
            (side * SOFT_SIDE_BITS + var_index * SOFT_NIBBLE_W) / AXIS_W))) begin
          frame_bins[side][var_index] =
              beat_data_q[(side*SOFT_SIDE_BITS+var_index*SOFT_NIBBLE_W)%AXIS_W+:SOFT_BIN_W];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    frame_bins_q <= frame_bins;
    if (round_good && entry_b_soft) begin
      round_bins_q <= frame_bins;
    end
  end

  // Follow the round queue with the expected bins and soft flag of every entry
  logic [ADDR_W-1:0] queue_write_q;
  logic [ADDR_W-1:0] queue_read_q;
  logic [QUEUE_LEVEL_W-1:0] queue_level_q;
  cq_round_bins_t queue_bins_q[ROUND_FIFO_DEPTH];
  logic [ROUND_FIFO_DEPTH-1:0] queue_soft_q;
  logic popped_soft_q;
  cq_round_bins_t popped_bins_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_level_q <= '0;
      popped_soft_q <= 1'b0;
    end else begin
      popped_soft_q <= seq_ingest_pop && queue_soft_q[queue_read_q];
      if (seq_ingest_pop) begin
        queue_read_q <= queue_read_q + ADDR_W'(1);
      end
      if (clear_flush) begin
        queue_write_q <= queue_read_q + ADDR_W'(seq_ingest_pop);
        queue_level_q <= '0;
      end else begin
        if (round_fifo_push) begin
          queue_write_q <= queue_write_q + ADDR_W'(1);
        end
        queue_level_q <= queue_level_q + QUEUE_LEVEL_W'(round_fifo_push) -
            QUEUE_LEVEL_W'(seq_ingest_pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (round_fifo_push) begin
      queue_bins_q[queue_write_q] <= round_bins_q;
      queue_soft_q[queue_write_q] <= stage_entry_q[0].soft_round;
    end
    if (seq_ingest_pop) begin
      popped_bins_q <= queue_bins_q[queue_read_q];
    end
  end

  // A soft round waits in the staging until its push, and its bins with it
  logic staged_soft;

  assign staged_soft = ((stage_count_q != '0) && stage_entry_q[0].soft_round) ||
      ((stage_count_q == 2'd2) && stage_entry_q[1].soft_round);

`ifdef FORMAL
  // Note the head offered and not taken for the head rule
  logic head_held_q;
  cq_round_entry_t head_q;

  always_ff @(posedge clk) begin
    head_held_q <= rst_n && ingest_seq_head_valid && !seq_ingest_pop;
    head_q <= ingest_seq_head;
  end

  // The proofs take each property as an immediate assertion
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert_tready_low_in_clear : assert (!clear_active || !s_axis_tready);
      assert_tready_needs_room :
      assert (!s_axis_tready || (round_fifo_level <= QUEUE_LEVEL_W'(ROUND_FIFO_DEPTH - 2)));
      assert_push_not_full : assert (!round_fifo_push || !round_fifo_full);
      assert_head_stable :
      assert (!head_held_q || clear_active ||
              (ingest_seq_head_valid && (ingest_seq_head == head_q)));
      assert_marker_without_events :
      assert (!ingest_seq_head_valid || !ingest_seq_head.abort_marker ||
              (ingest_seq_head.events == '0));
      assert_stage_room : assert (({1'b0, stage_kept} + {1'b0, stage_produced}) <= 3'd2);
      assert_clear_holds_queue :
      assert (!clear_active || (!round_fifo_push && !ingest_seq_head_valid));
      assert_clear_empties : assert (!flushed_q || queue_empty);
      assert_round_end_rule : assert (round_end == expect_end);
      assert_short_rule : assert (round_short == expect_short);
      assert_long_rule : assert (round_long == expect_long);
      assert_round_soft_flag : assert (!round_good || (entry_b_soft == frame_soft));
      assert_marker_hard :
      assert (!ingest_seq_head_valid || !ingest_seq_head.abort_marker ||
              !ingest_seq_head.soft_round);
      assert_head_soft_flag :
      assert (!seq_ingest_pop || (ingest_seq_head.soft_round == queue_soft_q[queue_read_q]));
      assert_popped_bins : assert (!popped_soft_q || (ingest_bin_bins == popped_bins_q));
      assert_bins_held : assert ((bin_beat_load == '0) || !staged_soft);
      assert_frame_agrees :
      assert (skip_to_last_q ?
              (frame_count_q >= held_length) && (frame_count_q <= FRAME_W'(COUNT_MAX)) &&
(round_soft_q == frame_soft_q) &&
(beat_index_q == '0) && !last_index_q :
              (frame_count_q == FRAME_W'(beat_index_q)) && (frame_count_q < held_length) &&
              (last_index_q == (frame_count_q + FRAME_W'(1) == held_length)) &&
              ((frame_count_q == '0) || (round_soft_q == frame_soft_q)));
      assert_read_copy_agrees : assert (round_queue_read_copy == round_queue_read_addr);
      assert_queue_agrees : assert (queue_level_q == round_fifo_level);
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
      s_axis_tready |-> round_fifo_level <= QUEUE_LEVEL_W'(ROUND_FIFO_DEPTH - 2))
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
      clear_active || (ingest_seq_head_valid && $stable(
      ingest_seq_head
  )))
  else $error("round FIFO head withdrawn or changed before its pop without a clear");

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

  // Check the round length against the flag of the round's first beat
  assert_round_end_rule :
  assert property (@(posedge clk) disable iff (!rst_n) round_end == expect_end)
  else $error("round ended off the length of its own flag");

  assert_short_rule :
  assert property (@(posedge clk) disable iff (!rst_n) round_short == expect_short)
  else $error("short round not found by the length of its own flag");

  assert_long_rule :
  assert property (@(posedge clk) disable iff (!rst_n) round_long == expect_long)
  else $error("long round not found by the length of its own flag");

  assert_round_soft_flag :
  assert property (@(posedge clk) disable iff (!rst_n) round_good |-> entry_b_soft == frame_soft)
  else $error("round entry soft flag differs from its first beat");

  assert_marker_hard :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_seq_head_valid && ingest_seq_head.abort_marker |-> !ingest_seq_head.soft_round)
  else $error("abort marker flagged soft");

  assert_frame_agrees :
  assert property (@(posedge clk) disable iff (!rst_n)
      skip_to_last_q ? (frame_count_q >= held_length) && (frame_count_q <= FRAME_W'(COUNT_MAX)) &&
(round_soft_q == frame_soft_q) &&
(beat_index_q == '0) && !last_index_q :
      (frame_count_q == FRAME_W'(beat_index_q)) && (frame_count_q < held_length) &&
      (last_index_q == (frame_count_q + FRAME_W'(1) == held_length)) &&
      ((frame_count_q == '0) || (round_soft_q == frame_soft_q)))
  else $error("beat framing differs from the tlast framing");

  assert_read_copy_agrees :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_queue_read_copy == round_queue_read_addr)
  else $error("bin array read pointer differs from the round queue's");

  assert_queue_agrees :
  assert property (@(posedge clk) disable iff (!rst_n) queue_level_q == round_fifo_level)
  else $error("round queue level differs from its pushes and pops");

  assert_head_soft_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_ingest_pop |-> ingest_seq_head.soft_round == queue_soft_q[queue_read_q])
  else $error("popped entry soft flag differs from the pushed one");

  assert_popped_bins :
  assert property (@(posedge clk) disable iff (!rst_n)
      popped_soft_q |-> ingest_bin_bins == popped_bins_q)
  else $error("bins of the popped soft round differ from its bin beats");

  assert_bins_held :
  assert property (@(posedge clk) disable iff (!rst_n) bin_beat_load != '0 |-> !staged_soft)
  else $error("bin beat loaded while a soft round waits for its push");
`endif

endmodule
