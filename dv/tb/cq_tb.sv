// Decoder top-level testbench

// Post-processor instance inside the commit unit
`ifndef CQ_POST_INST
`define CQ_POST_INST dut.u_commit.u_post
`endif

module cq_tb;
  import cq_pkg::*;
  import cq_tb_pkg::*;

  logic clk = 0;

  // Clock, period of ten time units
  always #5 clk = ~clk;

  cq_axis_if axis_if (.clk(clk));
  cq_apb_if apb_if (.clk(clk));
  cq_ff_if ff_if (.clk(clk));
  cq_axi_if axi_if (.clk(clk));
  cq_probe_if probe_if (.clk(clk));

  // Give the power-on reset a falling edge before the first clock edge
  initial begin
    probe_if.rst_n = 1;
    #1 probe_if.rst_n = 0;
  end

  cq_top dut (
      .clk(clk),
      .rst_n(probe_if.rst_n),
      .s_axis_tdata(axis_if.tdata),
      .s_axis_tvalid(axis_if.tvalid),
      .s_axis_tready(axis_if.tready),
      .s_axis_tlast(axis_if.tlast),
      .apb_psel(apb_if.psel),
      .apb_penable(apb_if.penable),
      .apb_pwrite(apb_if.pwrite),
      .apb_paddr(apb_if.paddr),
      .apb_pwdata(apb_if.pwdata),
      .apb_pstrb(apb_if.pstrb),
      .apb_pprot(apb_if.pprot),
      .apb_prdata(apb_if.prdata),
      .apb_pready(apb_if.pready),
      .apb_pslverr(apb_if.pslverr),
      .m_axi_awid(axi_if.awid),
      .m_axi_awaddr(axi_if.awaddr),
      .m_axi_awlen(axi_if.awlen),
      .m_axi_awsize(axi_if.awsize),
      .m_axi_awburst(axi_if.awburst),
      .m_axi_awcache(axi_if.awcache),
      .m_axi_awprot(axi_if.awprot),
      .m_axi_awvalid(axi_if.awvalid),
      .m_axi_awready(axi_if.awready),
      .m_axi_wdata(axi_if.wdata),
      .m_axi_wstrb(axi_if.wstrb),
      .m_axi_wlast(axi_if.wlast),
      .m_axi_wvalid(axi_if.wvalid),
      .m_axi_wready(axi_if.wready),
      .m_axi_bid(axi_if.bid),
      .m_axi_bresp(axi_if.bresp),
      .m_axi_bvalid(axi_if.bvalid),
      .m_axi_bready(axi_if.bready),
      .ff_valid(ff_if.valid),
      .ff_ready(ff_if.ready),
      .ff_payload(ff_if.payload),
      .irq(probe_if.irq)
  );

  // Check the port handshakes from outside the block
  cq_tb_port_checker u_port_checker (
      .clk(clk),
      .rst_n(probe_if.rst_n),
      .s_axis_tready(axis_if.tready),
      .apb_psel(apb_if.psel),
      .apb_pready(apb_if.pready),
      .apb_pslverr(apb_if.pslverr),
      .m_axi_awid(axi_if.awid),
      .m_axi_awaddr(axi_if.awaddr),
      .m_axi_awlen(axi_if.awlen),
      .m_axi_awvalid(axi_if.awvalid),
      .m_axi_awready(axi_if.awready),
      .m_axi_wdata(axi_if.wdata),
      .m_axi_wlast(axi_if.wlast),
      .m_axi_wvalid(axi_if.wvalid),
      .m_axi_wready(axi_if.wready),
      .m_axi_bready(axi_if.bready),
      .ff_valid(ff_if.valid),
      .ff_ready(ff_if.ready),
      .ff_payload(ff_if.payload),
      .irq(probe_if.irq)
  );

`ifdef CQ_TB_PORT_LEVEL
  // Tie off the internal observation points, which the port-level mode never reads
  assign probe_if.commit_valid = 1'b0;
  assign probe_if.commit_ready = 1'b0;
  assign probe_if.commit_data  = '0;
  assign probe_if.record_valid = 1'b0;
  assign probe_if.record_ready = 1'b0;
  assign probe_if.record_data  = '0;
  assign probe_if.record_last  = 1'b0;
  assign probe_if.shift_valid  = 1'b0;
  assign probe_if.clear_active = 1'b0;
  assign probe_if.clear_flush  = 1'b0;
  assign probe_if.ring_tail    = '0;
  assign probe_if.memory3      = 1'b0;
  assign probe_if.drain_z      = 1'b0;
  assign probe_if.drain_x      = 1'b0;
  assign probe_if.fold_valid   = '0;
  assign probe_if.post_job     = '0;
  assign probe_if.post_result  = '0;
  assign probe_if.post_busy    = '0;
  assign probe_if.active_row   = '0;
  assign probe_if.post_enable  = 1'b0;
  assign probe_if.post_hold    = '0;
  assign probe_if.correction_owed = '0;
`else
  // Internal observation points
  assign probe_if.commit_valid = dut.commit_obs_valid;
  assign probe_if.commit_ready = dut.obs_commit_ready;
  assign probe_if.commit_data  = dut.commit_obs_data;
  assign probe_if.record_valid = dut.obs_dma_record_valid;
  assign probe_if.record_ready = dut.dma_obs_record_ready;
  assign probe_if.record_data  = dut.obs_dma_record;
  assign probe_if.record_last  = dut.obs_dma_record_last;
  assign probe_if.shift_valid  = dut.seq_store_shift.valid;
  assign probe_if.clear_active = dut.seq_core_clear.active;
  assign probe_if.clear_flush  = dut.seq_core_clear.flush;
  assign probe_if.ring_tail    = dut.dma_regs_status.tail;
  assign probe_if.memory3      = dut.cfg_core_active.memory3;
  assign probe_if.drain_z      = dut.seq_commit_drain_z;
  assign probe_if.drain_x      = dut.seq_commit_drain_x;
  for (genvar k = 0; k < COUPLING; k++) begin : g_fold_valid
    assign probe_if.fold_valid[k] = dut.commit_store_fold[k].valid;
  end
  assign probe_if.post_job     = `CQ_POST_INST.commit_post_job;
  assign probe_if.post_result  = `CQ_POST_INST.post_commit_result;
  assign probe_if.post_busy    = `CQ_POST_INST.post_commit_busy;
  assign probe_if.active_row   = dut.cfg_core_active.row;
  assign probe_if.post_enable  = dut.cfg_core_active.post.enable;
  assign probe_if.post_hold    = dut.commit_proc_post_hold;
  assign probe_if.correction_owed = dut.u_commit.correction_owed;
`endif

  // Run the selected test
  initial begin
    cq_tb_config cfg;
    cq_env env;
    cq_tests tests;
    cq_ring_tests ring_tests;
    cq_soft_tests soft_tests;
    cq_post_tests post_tests;
    cfg = new();
    cfg.parse();
`ifdef CQ_TB_PORT_LEVEL
    cfg.port_level = 1;
`endif
    env = new(cfg, probe_if, axis_if, apb_if, ff_if, axi_if);
    if (cfg.test.substr(0, 4) == "ring_") begin
      ring_tests = new(env);
      ring_tests.run_ring();
    end else if (cfg.test.substr(0, 4) == "post_") begin
      post_tests = new(env);
      post_tests.run_post();
    end else if (cfg.test.substr(0, 4) == "soft_") begin
      soft_tests = new(env);
      soft_tests.run_soft();
    end else begin
      tests = new(env);
      tests.run();
    end
  end
endmodule
