// Control outputs after reset

module cq_gate_reset_checker (
    input logic clk,
    input logic rst_n,
    input logic s_axis_tready,
    input logic apb_pready,
    input logic apb_pslverr,
    input logic m_axi_awvalid,
    input logic m_axi_wvalid,
    input logic m_axi_bready,
    input logic ff_valid,
    input logic irq
);

  // Edges the reset synchronizer takes to release the core
  localparam int unsigned SyncEdges = 2;

  logic [1:0] released_edges_q;
  logic       synchronized;
  logic       reported_q;
  logic [7:0] controls;

  assign synchronized = (released_edges_q == 2'(SyncEdges));
  assign controls = {
    s_axis_tready, apb_pready, apb_pslverr, m_axi_awvalid, m_axi_wvalid, m_axi_bready, ff_valid, irq
  };

  // Count edges since the reset input rose
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_edges_q <= '0;
    end else if (!synchronized) begin
      released_edges_q <= released_edges_q + 2'd1;
    end
  end

  // Every control output known once the core leaves reset
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) synchronized |-> !$isunknown(controls))
  else
    $error(
        "gate reset checker: control output unknown (tready pready pslverr awvalid wvalid bready ff_valid irq = %b)",
        controls
    );

  // Report the first check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reported_q <= 1'b0;
    end else if (synchronized && !reported_q) begin
      reported_q <= 1'b1;
      if (!$isunknown(controls)) begin
        $display("gate reset checker: control outputs known after reset (%b)", controls);
      end
    end
  end
endmodule

bind cq_top cq_gate_reset_checker u_gate_reset_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tready(s_axis_tready),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_bready(m_axi_bready),
    .ff_valid(ff_valid),
    .irq(irq)
);
