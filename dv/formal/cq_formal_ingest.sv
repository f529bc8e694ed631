// Ingest proof harness

module cq_formal_ingest
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [AXIS_W-1:0] s_axis_tdata,
    input logic              s_axis_tvalid,
    input logic              s_axis_tlast,

    input cq_clear_t seq_ingest_clear,
    input logic      seq_ingest_pop
);

  logic ingest_seq_head_valid;

  cq_ingest u_ingest (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axis_tdata         (s_axis_tdata),
      .s_axis_tvalid        (s_axis_tvalid),
      .s_axis_tready        (),
      .s_axis_tlast         (s_axis_tlast),
      .seq_ingest_clear     (seq_ingest_clear),
      .ingest_seq_head_valid(ingest_seq_head_valid),
      .ingest_seq_head      (),
      .seq_ingest_pop       (seq_ingest_pop),
      .ingest_bin_bins      (),
      .ingest_regs_event    ()
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // The sequencer pops only a valid head and flushes only inside an active clear
  always_comb begin
    assume (rst_n == started_q);
    assume (!seq_ingest_pop || ingest_seq_head_valid);
    assume (!seq_ingest_clear.flush || seq_ingest_clear.active);
  end

  // Invariants for the induction, each a fact of the ingest that the task proves as well
  localparam int unsigned QUEUE_LEVEL_W = $clog2(ROUND_FIFO_DEPTH + 1);
  localparam int unsigned ADDR_W = $clog2(ROUND_FIFO_DEPTH);
  localparam int unsigned BEAT_W = $clog2(BEATS_PER_SOFT_ROUND);

  logic [ADDR_W-1:0] read_ptr;
  logic [QUEUE_LEVEL_W-1:0] level;
  logic [1:0] stage_count;
  cq_round_entry_t [1:0] stage_entry;
  logic [BEAT_W-1:0] beat_index;
  cq_round_entry_t [ROUND_FIFO_DEPTH-1:0] queue_entry;
  logic pointers_agree;
  logic room_kept;
  logic staging_formed;
  logic queue_formed;
  logic experiment_formed;

  assign read_ptr = u_ingest.u_round_queue.read_ptr_q;
  assign level = u_ingest.u_round_queue.level_q;
  assign stage_count = u_ingest.stage_count_q;
  assign stage_entry = u_ingest.stage_entry_q;
  assign beat_index = u_ingest.beat_index_q;

  // Give the bin array's pointer copy and the checker's copy the round queue's pointers
  assign pointers_agree =
      (u_ingest.round_queue_read_copy_q == read_ptr) &&
      (u_ingest.u_ingest_checker.queue_read_q == read_ptr) &&
      (u_ingest.u_ingest_checker.queue_write_q == u_ingest.u_round_queue.write_ptr_q) &&
      (u_ingest.u_round_queue.write_ptr_q == read_ptr + ADDR_W'(level));

  // Keep room in the round queue for the staging and a registered beat's two entries
  assign room_kept = (QUEUE_LEVEL_W + 1)'(ROUND_FIFO_DEPTH) >= (QUEUE_LEVEL_W + 1)'(level) +
      (QUEUE_LEVEL_W + 1)'(stage_count) + (QUEUE_LEVEL_W + 1)'({u_ingest.beat_valid_q, 1'b0});

  // Only a beat that aborts an open experiment twice fills the staging, and it closes the
  // experiment, so the next beat adds at most one entry
  assign experiment_formed = (!u_ingest.round_live_q || u_ingest.experiment_open_q) &&
      ((stage_count != 2'd2) || !u_ingest.experiment_open_q);

  // A staged marker is hard and carries no events, and a staged soft round holds the checker's
  // bins and leaves before the next bin beat
  always_comb begin
    staging_formed = (stage_count <= 2'd2);
    for (int slot = 0; slot < 2; slot++) begin
      if (2'(slot) < stage_count) begin
        if (stage_entry[slot].abort_marker &&
            (stage_entry[slot].soft_round || (stage_entry[slot].events != '0))) begin
          staging_formed = 1'b0;
        end
        if (stage_entry[slot].soft_round &&
            ((u_ingest.bins_q != u_ingest.u_ingest_checker.round_bins_q) ||
             u_ingest.skip_to_last_q || (beat_index > BEAT_W'(1 - slot)))) begin
          staging_formed = 1'b0;
        end
      end
    end
  end

  // Every live marker of the round queue is hard and carries no events, and every live entry
  // has the soft flag and bins of the checker's copy
  always_comb begin
    for (int slot = 0; slot < ROUND_FIFO_DEPTH; slot++) begin
      queue_entry[slot] = cq_round_entry_t'(u_ingest.u_round_ram.mem_q[slot]);
    end
  end

  always_comb begin
    queue_formed = 1'b1;
    for (int slot = 0; slot < ROUND_FIFO_DEPTH; slot++) begin
      if (ADDR_W'(ADDR_W'(slot) - read_ptr) < ADDR_W'(level) ||
          (level == QUEUE_LEVEL_W'(ROUND_FIFO_DEPTH))) begin
        if (queue_entry[slot].abort_marker &&
            (queue_entry[slot].soft_round || (queue_entry[slot].events != '0))) begin
          queue_formed = 1'b0;
        end
        if (queue_entry[slot].soft_round != u_ingest.u_ingest_checker.queue_soft_q[slot]) begin
          queue_formed = 1'b0;
        end
        if (u_ingest.u_ingest_checker.queue_soft_q[slot] &&
            (u_ingest.u_bin_ram.g_flops.u_array.mem_q[slot] !=
             u_ingest.u_ingest_checker.queue_bins_q[slot])) begin
          queue_formed = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started_q) begin
      i_pointers_agree : assert (pointers_agree);
      i_room_kept : assert (room_kept);
      i_staging_formed : assert (staging_formed);
      i_queue_formed : assert (queue_formed);
      i_experiment_formed : assert (experiment_formed);
    end
  end

endmodule
