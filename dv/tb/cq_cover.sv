// Test plan cover points

module cq_cover
  import cq_pkg::*;
  import cq_post_check_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Syndrome stream and register port
    input logic [    AXIS_W-1:0] s_axis_tdata,
    input logic                  s_axis_tvalid,
    input logic                  s_axis_tready,
    input logic                  s_axis_tlast,
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic                  apb_pready,
    input logic                  apb_pslverr,

    // Record write master
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [           7:0] m_axi_awlen,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [           1:0] m_axi_bresp,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,

    // Feed-forward port
    input logic ff_valid,
    input logic ff_ready,

    // Chain entry and swap
    input logic            seq_ingest_pop,
    input cq_round_entry_t ingest_seq_head,
    input logic            seq_cfg_swap,
    input logic            chain_head_held,
    input logic            chain_window_idle,
    input logic            chain_flushing,
    input logic            chain_shift_fire,
    input logic            chain_entry_fire,
    input logic            chain_credit_needed,
    input logic [     2:0] chain_ff_credit,
    input logic [     4:0] chain_record_credit,

    // Store reads
    input cq_var_read_req_t [NUM_PROC-1:0] proc_store_var_req,
    input logic             [NUM_PROC-1:0] store_proc_var_ready,
    input logic             [NUM_PROC-1:0] store_read_pending,
    input logic             [NUM_PROC-1:0] store_read_blocked,

    // Commit results
    input logic       commit_obs_valid,
    input logic       obs_commit_ready,
    input cq_commit_t commit_obs_data,

    // Memory-3 captures, folds and late bin reads
    input logic                                     active_memory3,
    input logic                                     seq_commit_drain_z,
    input logic                                     seq_commit_drain_x,
    input logic              [NUM_SIDES-1:0][WINDOW-1:0] commit_proc_fold_hold,
    input cq_row_req_t       [ NUM_PROC-1:0]        proc_store_cmsg_req,
    input cq_syn_folds_t                            commit_store_fold,
    input cq_store_shift_t                          seq_store_shift,
    input cq_var_read_data_t [ NUM_PROC-1:0]        store_proc_var_data,
    input logic                                     bin_proc_hit,

    // Post-processor jobs and results, and the active bank's rows
    input cq_row_table_t   [NUM_SIDES-1:0][BLOCK_ROWS-1:0] active_row,
    input cq_post_job_t    [NUM_SIDES-1:0]                 commit_post_job,
    input cq_post_result_t [NUM_SIDES-1:0]                 post_commit_result,
    input logic            [NUM_SIDES-1:0]                 post_commit_busy,
    input logic            [NUM_SIDES-1:0][WINDOW-1:0]     commit_proc_post_hold,
    input logic            [NUM_SIDES-1:0]                 commit_correction_owed
);

  logic entry_round;
  logic entry_first;
  logic entry_final;
  logic entry_quiet;
  logic zero_stream_q;
  logic flush_shift_q;
  logic held_busy_q;
  logic commit_abort;
  logic [NUM_PROC-1:0] request_valid;
  logic hazard_stall;
  logic apb_write;
  logic soft_clear_write;
  logic error_clear_write;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic aw_seen_q;
  logic burst_open_q;
  logic error_seen_q;
  logic error_cleared_q;
  logic [AXI_ADDR_W-1:0] ring_base_q;
  logic [RING_SIZE_W-1:0] ring_size_q;
  logic [AXI_ADDR_W-1:0] ring_end;
  logic [AXI_ADDR_W-1:0] burst_end;
  logic entry_soft;
  logic last_soft_q;
  logic beat_fire;
  logic beat_first;
  logic [4:0] beat_index_q;
  logic dropping_q;
  logic round_soft_q;
  logic round_soft;
  logic [4:0] round_length;
  logic round_end;
  logic round_long;
  logic round_short;
  logic header_first;
  logic header_final;
  logic [SEQ_W-1:0] header_seq;
  logic [SEQ_W-1:0] round_seq_q;
  logic round_first_q;
  logic round_final_q;
  logic round_gap_q;
  logic open_q;
  logic [SEQ_W-1:0] last_seq_q;
  logic stream_gap;
  logic [SOFT_BINS-1:0] bin_seen;
  logic memory3_q;
  logic [NUM_PROC-1:0] held_layer;
  logic [NUM_PROC-1:0] post_held_layer;
  logic [WINDOW-1:0] slot_known_q;
  logic [WINDOW-1:0][POS_W:0] slot_position_q;
  logic position3_bin_read;

  // Classify the round entering the chain
  assign entry_round = seq_ingest_pop && !ingest_seq_head.abort_marker;
  assign entry_first = entry_round && ingest_seq_head.first_round;
  assign entry_final = entry_round && ingest_seq_head.final_round;
  assign entry_quiet = entry_round && (ingest_seq_head.events == '0);

  // Track an experiment with no detection event so far
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_stream_q <= 1'b0;
    end else if (entry_first) begin
      zero_stream_q <= entry_quiet;
    end else if (entry_round && !entry_quiet) begin
      zero_stream_q <= 1'b0;
    end
  end

  // Track a flush shift since the last entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_shift_q <= 1'b0;
    end else if (chain_entry_fire) begin
      flush_shift_q <= 1'b0;
    end else if (chain_shift_fire && chain_flushing) begin
      flush_shift_q <= 1'b1;
    end
  end

  // Track a first round held by a swap while the old experiment is in the chain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_busy_q <= 1'b0;
    end else if (seq_cfg_swap) begin
      held_busy_q <= 1'b0;
    end else if (chain_head_held && !chain_window_idle) begin
      held_busy_q <= 1'b1;
    end
  end

  // Chain corner cases
  cov_first_round :
  cover property (@(posedge clk) disable iff (!rst_n) entry_first);

  cov_one_round_experiment :
  cover property (@(posedge clk) disable iff (!rst_n) entry_first && entry_final);

  cov_final_perfect :
  cover property (@(posedge clk) disable iff (!rst_n) entry_final && entry_quiet);

  cov_zero_stream :
  cover property (@(posedge clk) disable iff (!rst_n)
      entry_final && !entry_first && entry_quiet && zero_stream_q);

  cov_swap_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) seq_cfg_swap && held_busy_q);

  cov_first_during_flush :
  cover property (@(posedge clk) disable iff (!rst_n) entry_first && flush_shift_q);

  // Read-after-write hazard between layers on shared columns
  always_comb begin
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      request_valid[proc] = proc_store_var_req[proc].valid;
    end
  end

  assign hazard_stall = |(request_valid & store_read_pending & ~store_read_blocked &
                          ~store_proc_var_ready);

  cov_shared_column_stall :
  cover property (@(posedge clk) disable iff (!rst_n) hazard_stall);

  // Abort causes
  assign commit_abort = commit_obs_valid && obs_commit_ready && commit_obs_data.abort_marker;

  cov_abort_gap :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_abort && (commit_obs_data.cause == CAUSE_GAP));

  cov_abort_short :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_abort && (commit_obs_data.cause == CAUSE_SHORT));

  cov_abort_long :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_abort && (commit_obs_data.cause == CAUSE_LONG));

  cov_abort_early_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_abort && (commit_obs_data.cause == CAUSE_EARLY_FIRST));

  // Output credits and backpressure
  cov_record_credit_out :
  cover property (@(posedge clk) disable iff (!rst_n)
      chain_credit_needed && (chain_record_credit < 5'(RECORDS_PER_ROUND)));

  cov_ff_credit_out :
  cover property (@(posedge clk) disable iff (!rst_n)
      chain_credit_needed && (chain_ff_credit == '0));

  cov_ff_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) ff_valid && !ff_ready);

  cov_stream_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && !s_axis_tready);

  // Register writes seen at the port
  assign apb_write = apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr;
  assign soft_clear_write = apb_write && (apb_paddr == REG_CTRL) && apb_pwdata[3];
  assign error_clear_write = apb_write && (apb_paddr == REG_ERR_STATUS) &&
      apb_pwdata[ERR_DMA_RESPONSE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_base_q <= '0;
      ring_size_q <= '0;
    end else if (apb_write) begin
      if (apb_paddr == REG_RING_BASE_LO) begin
        ring_base_q[31:5] <= apb_pwdata[31:5];
      end
      if (apb_paddr == REG_RING_BASE_HI) begin
        ring_base_q[AXI_ADDR_W-1:32] <= apb_pwdata[AXI_ADDR_W-33:0];
      end
      if (apb_paddr == REG_RING_SIZE) begin
        ring_size_q <= apb_pwdata[RING_SIZE_W-1:0];
      end
    end
  end

  // Result DMA bursts
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign ring_end = ring_base_q + (AXI_ADDR_W'(RECORD_BYTES) << ring_size_q);
  assign burst_end = m_axi_awaddr + ((AXI_ADDR_W'(m_axi_awlen) + 1'b1) << 3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_seen_q <= 1'b0;
      burst_open_q <= 1'b0;
      error_seen_q <= 1'b0;
      error_cleared_q <= 1'b0;
    end else begin
      if (apb_write && (apb_paddr == REG_RING_BASE_LO)) begin
        aw_seen_q <= 1'b0;
      end else if (aw_fire) begin
        aw_seen_q <= 1'b1;
      end
      if (w_fire) begin
        burst_open_q <= !m_axi_wlast;
      end
      if (b_fire && (m_axi_bresp != AXI_RESP_OKAY)) begin
        error_seen_q <= 1'b1;
      end else if (aw_fire && error_cleared_q) begin
        error_seen_q <= 1'b0;
      end
      if (error_clear_write && error_seen_q) begin
        error_cleared_q <= 1'b1;
      end else if (aw_fire) begin
        error_cleared_q <= 1'b0;
      end
    end
  end

  cov_dma_ring_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      aw_fire && aw_seen_q && (m_axi_awaddr == ring_base_q));

  cov_dma_page_split :
  cover property (@(posedge clk) disable iff (!rst_n)
      aw_fire && (m_axi_awlen != 8'(RECORD_BEATS * BURST_RECORDS - 1)) &&
      (burst_end[11:0] == '0) && (burst_end != ring_end));

  cov_dma_error_response :
  cover property (@(posedge clk) disable iff (!rst_n)
      b_fire && (m_axi_bresp != AXI_RESP_OKAY));

  cov_dma_restart :
  cover property (@(posedge clk) disable iff (!rst_n)
      aw_fire && error_seen_q && error_cleared_q);

  cov_soft_clear_mid_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
      soft_clear_write && (burst_open_q || (m_axi_wvalid && !m_axi_wlast)));

  // Soft rounds entering the chain
  assign entry_soft = entry_round && ingest_seq_head.soft_round;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_soft_q <= 1'b0;
    end else if (entry_round) begin
      last_soft_q <= ingest_seq_head.soft_round;
    end
  end

  cov_soft_round :
  cover property (@(posedge clk) disable iff (!rst_n) entry_soft);

  cov_soft_final :
  cover property (@(posedge clk) disable iff (!rst_n) entry_final && entry_soft);

  cov_mixed_experiment :
  cover property (@(posedge clk) disable iff (!rst_n)
      entry_round && !entry_first && (ingest_seq_head.soft_round != last_soft_q));

  cov_mixed_boundary :
  cover property (@(posedge clk) disable iff (!rst_n)
      entry_first && (ingest_seq_head.soft_round != last_soft_q));

  // Follow the rounds of the stream by their own flags, as the ingest rules read them
  assign beat_fire = s_axis_tvalid && s_axis_tready;
  assign beat_first = beat_fire && !dropping_q && (beat_index_q == '0);
  assign header_first = s_axis_tdata[16];
  assign header_final = s_axis_tdata[17];
  assign header_seq = s_axis_tdata[SEQ_W-1:0];
  assign round_soft = beat_first ? s_axis_tdata[18] : round_soft_q;
  assign round_length = round_soft ? 5'(BEATS_PER_SOFT_ROUND) : 5'(BEATS_PER_ROUND);
  assign round_short = beat_fire && !dropping_q && s_axis_tlast && (beat_index_q < round_length - 1'b1);
  assign round_long = beat_fire && !dropping_q && !s_axis_tlast && (beat_index_q == round_length - 1'b1);
  assign round_end = beat_fire && !dropping_q && (s_axis_tlast || (beat_index_q == round_length - 1'b1));
  assign stream_gap = beat_first && !header_first && open_q && (header_seq != last_seq_q + 1'b1);

  // Count the beats of a round, and go on counting the dropped beats of a long one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= '0;
      dropping_q <= 1'b0;
      round_soft_q <= 1'b0;
      round_seq_q <= '0;
      round_first_q <= 1'b0;
      round_final_q <= 1'b0;
      round_gap_q <= 1'b0;
      open_q <= 1'b0;
      last_seq_q <= '0;
    end else if (soft_clear_write) begin
      beat_index_q <= '0;
      dropping_q <= 1'b0;
      open_q <= 1'b0;
    end else if (beat_fire) begin
      if (dropping_q) begin
        dropping_q <= !s_axis_tlast;
        beat_index_q <= s_axis_tlast ? '0 : beat_index_q + 1'b1;
      end else if (round_end) begin
        beat_index_q <= round_long ? beat_index_q + 1'b1 : '0;
        dropping_q <= round_long;
        if (round_short || round_long || (beat_first ? stream_gap : round_gap_q)) begin
          open_q <= 1'b0;
        end else if (beat_first ? header_first : round_first_q) begin
          open_q <= !(beat_first ? header_final : round_final_q);
          last_seq_q <= beat_first ? header_seq : round_seq_q;
        end else if (open_q) begin
          open_q <= !(beat_first ? header_final : round_final_q);
          last_seq_q <= beat_first ? header_seq : round_seq_q;
        end
      end else begin
        beat_index_q <= beat_index_q + 1'b1;
        if (beat_first) begin
          round_soft_q <= s_axis_tdata[18];
          round_seq_q <= header_seq;
          round_first_q <= header_first;
          round_final_q <= header_final;
          round_gap_q <= stream_gap;
        end
      end
    end
  end

  // Bin values in the nibbles that carry a bin
  function automatic logic nibble_carries_bin(logic [4:0] beat_index, int unsigned nibble);
    int unsigned position;
    position = (int'(beat_index) - BEATS_PER_ROUND) * (AXIS_W / SOFT_NIBBLE_W) + nibble;
    return (position % (SOFT_SIDE_BITS / SOFT_NIBBLE_W)) < MEAS_VARS;
  endfunction

  always_comb begin
    bin_seen = '0;
    if (beat_fire && !dropping_q && round_soft_q && (beat_index_q >= 5'(BEATS_PER_ROUND)) &&
        (beat_index_q < 5'(BEATS_PER_SOFT_ROUND))) begin
      for (int unsigned nibble = 0; nibble < AXIS_W / SOFT_NIBBLE_W; nibble++) begin
        if (nibble_carries_bin(beat_index_q, nibble)) begin
          bin_seen[s_axis_tdata[SOFT_NIBBLE_W*nibble+:SOFT_BIN_W]] = 1'b1;
        end
      end
    end
  end

  cov_soft_bin_0 :
  cover property (@(posedge clk) disable iff (!rst_n) bin_seen[0]);

  cov_soft_bin_1 :
  cover property (@(posedge clk) disable iff (!rst_n) bin_seen[1]);

  cov_soft_bin_2 :
  cover property (@(posedge clk) disable iff (!rst_n) bin_seen[2]);

  cov_soft_bin_3 :
  cover property (@(posedge clk) disable iff (!rst_n) bin_seen[3]);

  cov_soft_bin_4 :
  cover property (@(posedge clk) disable iff (!rst_n) bin_seen[4]);

  cov_soft_bin_5 :
  cover property (@(posedge clk) disable iff (!rst_n) bin_seen[5]);

  cov_soft_bin_6 :
  cover property (@(posedge clk) disable iff (!rst_n) bin_seen[6]);

  cov_soft_bin_7 :
  cover property (@(posedge clk) disable iff (!rst_n) bin_seen[7]);

  // Soft rounds that break the ingest rules
  cov_soft_abort_short :
  cover property (@(posedge clk) disable iff (!rst_n) round_short && round_soft);

  cov_soft_abort_long :
  cover property (@(posedge clk) disable iff (!rst_n) round_long && round_soft);

  cov_soft_abort_gap :
  cover property (@(posedge clk) disable iff (!rst_n) stream_gap && s_axis_tdata[18]);

  cov_hard_long_as_soft :
  cover property (@(posedge clk) disable iff (!rst_n)
      beat_fire && dropping_q && !round_soft_q && s_axis_tlast &&
      (beat_index_q == 5'(BEATS_PER_SOFT_ROUND - 1)));

  // Late captures of a memory-3 bank
  cov_m3_late_captures :
  cover property (@(posedge clk) disable iff (!rst_n)
      active_memory3 && seq_commit_drain_z && seq_commit_drain_x);

  // Check rows read for a layer on a check round that still owes its fold
  always_comb begin
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      held_layer[proc] = proc_store_cmsg_req[proc].valid &&
          commit_proc_fold_hold[proc_store_cmsg_req[proc].bank.side][proc_store_cmsg_req[proc].bank.slot];
    end
  end

  cov_m3_fold_hold_layer :
  cover property (@(posedge clk) disable iff (!rst_n) |held_layer);

  cov_m3_fold_position_8 :
  cover property (@(posedge clk) disable iff (!rst_n) commit_store_fold[COUPLING-1].valid);

  // Follow the window position of every slot from the shifts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_known_q <= '0;
      slot_position_q <= '0;
    end else if (seq_store_shift.valid) begin
      for (int slot = 0; slot < WINDOW; slot++) begin
        if (SLOT_W'(slot) == seq_store_shift.slot) begin
          slot_known_q[slot] <= 1'b1;
          slot_position_q[slot] <= '0;
        end else if (slot_position_q[slot] != (POS_W + 1)'(WINDOW)) begin
          slot_position_q[slot] <= slot_position_q[slot] + 1'b1;
        end
      end
    end
  end

  assign position3_bin_read = proc_store_var_req[0].valid && store_proc_var_ready[0] && bin_proc_hit &&
      (store_proc_var_data[0].state == BLOCK_FRESH) && slot_known_q[proc_store_var_req[0].bank.slot] &&
      (slot_position_q[proc_store_var_req[0].bank.slot] == (POS_W + 1)'(COUPLING));

  cov_m3_bin_position_3 :
  cover property (@(posedge clk) disable iff (!rst_n) position3_bin_read);

  // Swaps that change the capture mode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      memory3_q <= 1'b0;
    end else begin
      memory3_q <= active_memory3;
    end
  end

  cov_m3_swap_to_memory3 :
  cover property (@(posedge clk) disable iff (!rst_n) active_memory3 && !memory3_q);

  cov_m3_swap_to_memory2 :
  cover property (@(posedge clk) disable iff (!rst_n) !active_memory3 && memory3_q);

  // Classify each post-processor result by the elimination of its job
  cq_post_job_t [NUM_SIDES-1:0] post_job_q;
  logic post_solved_q;
  logic post_solved_measurement_q;
  logic post_unsolved_q;
  logic post_unsolved_final_q;
  logic post_limit_q;
  logic post_limit_changes_q;
  logic post_dependent_q;
  logic post_tie_q;
  logic post_mixed_levels_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_job_q <= '0;
      post_solved_q <= 1'b0;
      post_solved_measurement_q <= 1'b0;
      post_unsolved_q <= 1'b0;
      post_unsolved_final_q <= 1'b0;
      post_limit_q <= 1'b0;
      post_limit_changes_q <= 1'b0;
      post_dependent_q <= 1'b0;
      post_tie_q <= 1'b0;
      post_mixed_levels_q <= 1'b0;
    end else begin
      post_solved_q <= 1'b0;
      post_solved_measurement_q <= 1'b0;
      post_unsolved_q <= 1'b0;
      post_unsolved_final_q <= 1'b0;
      post_limit_q <= 1'b0;
      post_limit_changes_q <= 1'b0;
      post_dependent_q <= 1'b0;
      post_tie_q <= 1'b0;
      post_mixed_levels_q <= 1'b0;
      for (int side = 0; side < NUM_SIDES; side++) begin
        if (commit_post_job[side].valid) post_job_q[side] <= commit_post_job[side];
        if (post_commit_result[side].valid) begin
          cq_post_outcome_t outcome;
          outcome = eliminate(columns_of_rows(active_row[side]), post_job_q[side].residual, post_job_q[side].level,
                              post_job_q[side].final_round);
          post_solved_q <= post_commit_result[side].solved;
          post_solved_measurement_q <= post_commit_result[side].solved &&
              (post_commit_result[side].correction[VARS-1:DATA_VARS] != '0);
          post_unsolved_q <= !post_commit_result[side].solved;
          post_unsolved_final_q <= !post_commit_result[side].solved && post_job_q[side].final_round;
          post_limit_q <= outcome.limit_reached;
          post_limit_changes_q <= outcome.limit_changes;
          post_dependent_q <= outcome.skipped != 0;
          post_tie_q <= outcome.tie;
          post_mixed_levels_q <= outcome.mixed_levels;
        end
      end
    end
  end

  cov_post_solved :
  cover property (@(posedge clk) disable iff (!rst_n) post_solved_q);

  cov_post_solved_measurement :
  cover property (@(posedge clk) disable iff (!rst_n) post_solved_measurement_q);

  cov_post_unsolved :
  cover property (@(posedge clk) disable iff (!rst_n) post_unsolved_q);

  cov_post_unsolved_final :
  cover property (@(posedge clk) disable iff (!rst_n) post_unsolved_final_q);

  cov_post_dependent :
  cover property (@(posedge clk) disable iff (!rst_n) post_dependent_q);

  cov_post_tie :
  cover property (@(posedge clk) disable iff (!rst_n) post_tie_q);

  cov_post_mixed_levels :
  cover property (@(posedge clk) disable iff (!rst_n) post_mixed_levels_q);

  cov_post_both_sides :
  cover property (@(posedge clk) disable iff (!rst_n) &post_commit_busy);

  cov_post_limit :
  cover property (@(posedge clk) disable iff (!rst_n) post_limit_q);

  cov_post_limit_changes :
  cover property (@(posedge clk) disable iff (!rst_n) post_limit_changes_q);

  // Check rows read for a layer on a check round that still owes its correction
  always_comb begin
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      post_held_layer[proc] = proc_store_cmsg_req[proc].valid &&
          commit_proc_post_hold[proc_store_cmsg_req[proc].bank.side][proc_store_cmsg_req[proc].bank.slot];
    end
  end

  cov_post_owed_hold :
  cover property (@(posedge clk) disable iff (!rst_n) |post_held_layer);

  // A memory-2 Z drain that finds the round before still owing its Z correction walk, so the
  // capture that it triggers must wait for that walk
  cov_post_z_capture_behind_correction :
  cover property (@(posedge clk) disable iff (!rst_n)
      MEM2_Z_AFTER_A && !active_memory3 && seq_commit_drain_z && commit_correction_owed[SIDE_Z]);

endmodule

// Leave the block untouched in the port-level mode
`ifndef CQ_TB_PORT_LEVEL

// Post-processor instance, seen from the top
`ifndef CQ_POST_SCOPE
`define CQ_POST_SCOPE u_commit.u_post
`endif

// Watch the top from inside, with the chain and store internals taken by name
bind cq_top cq_cover u_cover (
    .clk                 (clk),
    .rst_n               (rst_n_sync),
    .s_axis_tdata        (s_axis_tdata),
    .s_axis_tvalid       (s_axis_tvalid),
    .s_axis_tready       (s_axis_tready),
    .s_axis_tlast        (s_axis_tlast),
    .apb_psel            (apb_psel),
    .apb_penable         (apb_penable),
    .apb_pwrite          (apb_pwrite),
    .apb_paddr           (apb_paddr),
    .apb_pwdata          (apb_pwdata),
    .apb_pready          (apb_pready),
    .apb_pslverr         (apb_pslverr),
    .m_axi_awaddr        (m_axi_awaddr),
    .m_axi_awlen         (m_axi_awlen),
    .m_axi_awvalid       (m_axi_awvalid),
    .m_axi_awready       (m_axi_awready),
    .m_axi_wlast         (m_axi_wlast),
    .m_axi_wvalid        (m_axi_wvalid),
    .m_axi_wready        (m_axi_wready),
    .m_axi_bresp         (m_axi_bresp),
    .m_axi_bvalid        (m_axi_bvalid),
    .m_axi_bready        (m_axi_bready),
    .ff_valid            (ff_valid),
    .ff_ready            (ff_ready),
    .seq_ingest_pop      (seq_ingest_pop),
    .ingest_seq_head     (ingest_seq_head),
    .seq_cfg_swap        (seq_cfg_swap),
    .chain_head_held     (u_chain_seq.head_held),
    .chain_window_idle   (u_chain_seq.window_idle),
    .chain_flushing      (u_chain_seq.flushing_q),
    .chain_shift_fire    (u_chain_seq.shift_fire),
    .chain_entry_fire    (u_chain_seq.entry_fire),
    .chain_credit_needed (u_chain_seq.credit_needed),
    .chain_ff_credit     (u_chain_seq.ff_credit_q),
    .chain_record_credit (u_chain_seq.record_credit_q),
    .proc_store_var_req  (proc_store_var_req),
    .store_proc_var_ready(store_proc_var_ready),
    .store_read_pending  (u_store.read_pending),
    .store_read_blocked  (u_store.read_blocked),
    .commit_obs_valid    (commit_obs_valid),
    .obs_commit_ready    (obs_commit_ready),
    .commit_obs_data     (commit_obs_data),
    .active_memory3      (cfg_core_active.memory3),
    .seq_commit_drain_z  (seq_commit_drain_z),
    .seq_commit_drain_x  (seq_commit_drain_x),
    .commit_proc_fold_hold(commit_proc_fold_hold),
    .proc_store_cmsg_req (proc_store_cmsg_req),
    .commit_store_fold   (commit_store_fold),
    .seq_store_shift     (seq_store_shift),
    .store_proc_var_data (store_proc_var_data),
    .bin_proc_hit        (bin_proc_hit),
    .active_row          (cfg_core_active.row),
    .commit_post_job     (`CQ_POST_SCOPE.commit_post_job),
    .post_commit_result  (`CQ_POST_SCOPE.post_commit_result),
    .post_commit_busy    (`CQ_POST_SCOPE.post_commit_busy),
    .commit_proc_post_hold(commit_proc_post_hold),
    .commit_correction_owed(u_commit.correction_owed)
);
`endif
