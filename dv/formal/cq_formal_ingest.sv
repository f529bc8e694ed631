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

  logic            s_axis_tready;
  logic            ingest_seq_head_valid;
  cq_round_entry_t ingest_seq_head;
  cq_event_t       ingest_regs_event;

  cq_ingest u_ingest (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axis_tdata         (s_axis_tdata),
      .s_axis_tvalid        (s_axis_tvalid),
      .s_axis_tready        (s_axis_tready),
      .s_axis_tlast         (s_axis_tlast),
      .seq_ingest_clear     (seq_ingest_clear),
      .ingest_seq_head_valid(ingest_seq_head_valid),
      .ingest_seq_head      (ingest_seq_head),
      .seq_ingest_pop       (seq_ingest_pop),
      .ingest_regs_event    (ingest_regs_event)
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

endmodule
