// Result DMA unit testbench

module tb_result_dma;

  import cq_pkg::*;
  import cq_result_dma_tb_pkg::*;

  localparam int unsigned CYCLE_LIMIT = 400_000;

  logic clk;

  cq_result_dma_if dma_if (.clk(clk));

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Device under test
  cq_result_dma u_result_dma (
      .clk                 (clk),
      .rst_n               (dma_if.rst_n),
      .regs_dma_ring       (dma_if.regs_dma_ring),
      .dma_regs_status     (dma_if.dma_regs_status),
      .seq_dma_clear       (dma_if.seq_dma_clear),
      .dma_seq_busy        (dma_if.dma_seq_busy),
      .obs_dma_record_valid(dma_if.obs_dma_record_valid),
      .dma_obs_record_ready(dma_if.dma_obs_record_ready),
      .obs_dma_record      (dma_if.obs_dma_record),
      .obs_dma_record_last (dma_if.obs_dma_record_last),
      .m_axi_awid          (dma_if.m_axi_awid),
      .m_axi_awaddr        (dma_if.m_axi_awaddr),
      .m_axi_awlen         (dma_if.m_axi_awlen),
      .m_axi_awsize        (dma_if.m_axi_awsize),
      .m_axi_awburst       (dma_if.m_axi_awburst),
      .m_axi_awcache       (dma_if.m_axi_awcache),
      .m_axi_awprot        (dma_if.m_axi_awprot),
      .m_axi_awvalid       (dma_if.m_axi_awvalid),
      .m_axi_awready       (dma_if.m_axi_awready),
      .m_axi_wdata         (dma_if.m_axi_wdata),
      .m_axi_wstrb         (dma_if.m_axi_wstrb),
      .m_axi_wlast         (dma_if.m_axi_wlast),
      .m_axi_wvalid        (dma_if.m_axi_wvalid),
      .m_axi_wready        (dma_if.m_axi_wready),
      .m_axi_bid           (dma_if.m_axi_bid),
      .m_axi_bresp         (dma_if.m_axi_bresp),
      .m_axi_bvalid        (dma_if.m_axi_bvalid),
      .m_axi_bready        (dma_if.m_axi_bready)
  );

  // Test
  initial begin
    dma_env env;
    env = new(dma_if);
    env.run_all();
    if (env.report()) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "tb_result_dma: %0d errors", env.errors);
    end
  end

  // Stop a run that hangs
  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $display("tb_result_dma: no end after %0d cycles", CYCLE_LIMIT);
    $display("TEST FAILED");
    $fatal(1, "tb_result_dma: cycle limit");
  end

endmodule
