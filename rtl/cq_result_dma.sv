// Result DMA

module cq_result_dma
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  cq_ring_ctrl_t  regs_dma_ring,
    output cq_dma_status_t dma_regs_status,

    input  cq_clear_t seq_dma_clear,
    output logic      dma_seq_busy,

    input  logic       obs_dma_record_valid,
    output logic       dma_obs_record_ready,
    input  cq_record_t obs_dma_record,
    input  logic       obs_dma_record_last,

    output logic [    AXI_ID_W-1:0] m_axi_awid,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic [             3:0] m_axi_awcache,
    output logic [             2:0] m_axi_awprot,
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    input  logic [    AXI_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready
);

  logic unused_inputs;

  // Take and drop every record until the ring engine is in place
  assign unused_inputs = ^{regs_dma_ring, seq_dma_clear, obs_dma_record, obs_dma_record_last,
                           obs_dma_record_valid, m_axi_awready, m_axi_wready, m_axi_bid,
                           m_axi_bresp, m_axi_bvalid, clk, rst_n};

  assign dma_obs_record_ready = 1'b1;
  assign dma_seq_busy = 1'b0;
  assign dma_regs_status = '{idle: 1'b1, default: '0};

  assign m_axi_awid = DMA_AWID;
  assign m_axi_awaddr = '0;
  assign m_axi_awlen = '0;
  assign m_axi_awsize = 3'd3;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = DMA_AWCACHE;
  assign m_axi_awprot = DMA_AWPROT;
  assign m_axi_awvalid = 1'b0;
  assign m_axi_wdata = '0;
  assign m_axi_wstrb = '0;
  assign m_axi_wlast = 1'b0;
  assign m_axi_wvalid = 1'b0;
  assign m_axi_bready = 1'b0;

endmodule
