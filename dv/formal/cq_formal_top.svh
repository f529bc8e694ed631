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

  // Post-processor cut: a job only reaches an idle side, its result comes once within
  // POST_RESULT_LIMIT cycles, and a flush cancels it. The post-processor checker asserts
  // this contract in simulation.
  localparam int unsigned POST_AGE_W = $clog2(POST_RESULT_LIMIT + 1);

  logic [NUM_SIDES-1:0]                 post_job_q;
  logic [NUM_SIDES-1:0][POST_AGE_W-1:0] post_age_q;

  always_ff @(posedge clk) begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      if (!u_top.rst_n_sync || u_top.seq_core_clear.flush ||
          u_top.u_commit.post_commit_result[side].valid) begin
        post_job_q[side] <= 1'b0;
        post_age_q[side] <= '0;
      end else if (u_top.u_commit.commit_post_job[side].valid) begin
        post_job_q[side] <= 1'b1;
        post_age_q[side] <= POST_AGE_W'(1);
      end else if (post_job_q[side]) begin
        post_age_q[side] <= post_age_q[side] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      if (!post_job_q[side] || u_top.seq_core_clear.flush) begin
        assume (!u_top.u_commit.post_commit_result[side].valid);
      end
      if (!post_job_q[side]) begin
        assume (!u_top.u_commit.post_commit_busy[side]);
      end
      if (post_job_q[side] && (post_age_q[side] >= POST_AGE_W'(POST_RESULT_LIMIT))) begin
        assume (u_top.u_commit.post_commit_result[side].valid || u_top.seq_core_clear.flush);
      end
      if (!u_top.u_commit.post_commit_result[side].solved) begin
        assume (u_top.u_commit.post_commit_result[side].correction == '0);
      end
    end
`ifdef CQ_FORMAL_POST_OFF
    assume (!u_top.cfg_core_active.post.enable);
`endif
  end
