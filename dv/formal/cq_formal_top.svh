// Proof harness block instance

  cq_top u_top (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(),
      .s_axis_tlast (s_axis_tlast),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (apb_pwrite),
      .apb_paddr    (apb_paddr),
      .apb_pwdata   (apb_pwdata),
      .apb_pstrb    (apb_pstrb),
      .apb_pprot    (apb_pprot),
      .apb_prdata   (),
      .apb_pready   (),
      .apb_pslverr  (),
      .m_axi_awid   (),
      .m_axi_awaddr (),
      .m_axi_awlen  (),
      .m_axi_awsize (),
      .m_axi_awburst(),
      .m_axi_awcache(),
      .m_axi_awprot (),
      .m_axi_awvalid(),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (),
      .m_axi_wstrb  (),
      .m_axi_wlast  (),
      .m_axi_wvalid (),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (),
      .ff_valid     (),
      .ff_ready     (ff_ready),
      .ff_payload   (),
      .irq          ()
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // Tables: the active bank changes only with a swap, holds at most LAYER_MAX entries a row,
  // and is a memory-3 bank exactly when a live entry has coupling 3
  cq_cfg_active_t active_q;
  logic           swap_q;
  logic           pending_q;
  logic           memory3_entries;

  always_comb begin
    memory3_entries = 1'b0;
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int row = 0; row < BLOCK_ROWS; row++) begin
        for (int entry = 0; entry < LAYER_MAX; entry++) begin
          if ((COUNT_W'(entry) < u_top.cfg_core_active.row[side][row].count) &&
              (u_top.cfg_core_active.row[side][row].entry[entry].coupling == COUPLING_W'(3))) begin
            memory3_entries = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    active_q <= u_top.cfg_core_active;
    swap_q <= u_top.seq_cfg_swap;
    pending_q <= u_top.cfg_seq_swap_pending;
  end

  always_comb begin
    if (started_q && !swap_q) begin
      assume (u_top.cfg_core_active == active_q);
      assume (!pending_q || u_top.cfg_seq_swap_pending);
    end
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int row = 0; row < BLOCK_ROWS; row++) begin
        assume (u_top.cfg_core_active.row[side][row].count <= COUNT_W'(LAYER_MAX));
      end
    end
    assume (u_top.cfg_core_active.memory3 == memory3_entries);
  end
