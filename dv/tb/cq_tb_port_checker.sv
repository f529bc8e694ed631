// Port handshake checker for the decoder top

module cq_tb_port_checker
  import cq_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    s_axis_tready,
    input logic                    apb_psel,
    input logic                    apb_pready,
    input logic                    apb_pslverr,
    input logic [  AXI_ID_W-1:0]   m_axi_awid,
    input logic [AXI_ADDR_W-1:0]   m_axi_awaddr,
    input logic [           7:0]   m_axi_awlen,
    input logic                    m_axi_awvalid,
    input logic                    m_axi_awready,
    input logic [AXI_DATA_W-1:0]   m_axi_wdata,
    input logic                    m_axi_wlast,
    input logic                    m_axi_wvalid,
    input logic                    m_axi_wready,
    input logic                    m_axi_bready,
    input logic                    ff_valid,
    input logic                    ff_ready,
    input cq_ff_payload_t          ff_payload,
    input logic                    irq
);

  // Outputs known out of reset
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({s_axis_tready, apb_pready, m_axi_awvalid, m_axi_wvalid, m_axi_bready, ff_valid, irq}))
  else $error("tb port checker: a control output is unknown");

  a_pslverr_known :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_pready |-> !$isunknown(apb_pslverr))
  else $error("tb port checker: pslverr is unknown at a completed access");

  // Feed-forward held until taken
  a_ff_held :
  assert property (@(posedge clk) disable iff (!rst_n) ff_valid && !ff_ready |=> ff_valid && $stable(ff_payload))
  else $error("tb port checker: feed-forward transfer changed before ff_ready");

  a_ff_known :
  assert property (@(posedge clk) disable iff (!rst_n) ff_valid |-> !$isunknown(ff_payload))
  else $error("tb port checker: feed-forward payload is unknown");

  // Write address and data held until taken
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable({m_axi_awid, m_axi_awaddr, m_axi_awlen}))
  else $error("tb port checker: write address changed before awready");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable({m_axi_wdata, m_axi_wlast}))
  else $error("tb port checker: write data changed before wready");
endmodule
