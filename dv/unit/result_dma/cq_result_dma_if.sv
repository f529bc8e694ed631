// Result DMA testbench interface

interface cq_result_dma_if
  import cq_pkg::*;
(
    input logic clk
);

  logic                              rst_n;

  cq_ring_ctrl_t                     regs_dma_ring;
  cq_dma_status_t                    dma_regs_status;
  cq_clear_t                         seq_dma_clear;
  logic                              dma_seq_busy;

  logic                              obs_dma_record_valid;
  logic                              dma_obs_record_ready;
  cq_record_t                        obs_dma_record;
  logic                              obs_dma_record_last;

  logic           [    AXI_ID_W-1:0] m_axi_awid;
  logic           [  AXI_ADDR_W-1:0] m_axi_awaddr;
  logic           [             7:0] m_axi_awlen;
  logic           [             2:0] m_axi_awsize;
  logic           [             1:0] m_axi_awburst;
  logic           [             3:0] m_axi_awcache;
  logic           [             2:0] m_axi_awprot;
  logic                              m_axi_awvalid;
  logic                              m_axi_awready;
  logic           [  AXI_DATA_W-1:0] m_axi_wdata;
  logic           [AXI_DATA_W/8-1:0] m_axi_wstrb;
  logic                              m_axi_wlast;
  logic                              m_axi_wvalid;
  logic                              m_axi_wready;
  logic           [    AXI_ID_W-1:0] m_axi_bid;
  logic           [             1:0] m_axi_bresp;
  logic                              m_axi_bvalid;
  logic                              m_axi_bready;

endinterface
