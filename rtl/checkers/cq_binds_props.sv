// Chain property checker binding

bind cq_top cq_chain_props_checker u_chain_props_checker (
    .clk(clk),
    .rst_n(rst_n_sync),
    .enable(regs_core_ctrl.enable),
    .soft_clear(regs_core_ctrl.soft_clear),
    .clear_busy(u_chain_seq.clear_busy),
    .clear_active(seq_core_clear.active),
    .clear_flush(seq_core_clear.flush),
    .seq_window(u_chain_seq.window_q),
    .commit_queue_count(u_commit.count_q),
    .frame_state(u_obs_frame.state_q),
    .ff_level(u_obs_frame.u_ff_fifo.u_ctrl.level_q),
    .record_level(u_obs_frame.u_record_fifo.u_ctrl.level_q),
    .record_tag_level(u_obs_frame.u_record_tag_fifo.u_ctrl.level_q),
    .ingest_seq_head(ingest_seq_head),
    .seq_ingest_pop(seq_ingest_pop),
    .shift_fire(u_chain_seq.shift_fire),
    .seq_proc_ctrl(seq_proc_ctrl),
    .commit_obs_valid(commit_obs_valid),
    .obs_commit_ready(obs_commit_ready),
    .commit_obs_data(commit_obs_data),
    .commit_state(u_commit.state_q),
    .capture_z(u_commit.capture_z),
    .capture_x(u_commit.capture_x),
    .commit_store_capture_bank(commit_store_capture_bank),
    .commit_store_syn_slot(commit_store_syn_slot),
    .commit_store_fold(commit_store_fold),
    .commit_store_block_valid(commit_store_block_valid),
    .commit_store_block_slot(commit_store_block_slot),
    .commit_proc_fold_hold(commit_proc_fold_hold),
    .memory3(cfg_core_active.memory3),
    .proc_seq_status(proc_seq_status),
    .record_push(u_obs_frame.record_push),
    .record_push_data(u_obs_frame.record_push_data),
    .obs_dma_record_valid(obs_dma_record_valid),
    .dma_obs_record_ready(dma_obs_record_ready),
`ifdef FORMAL
    // The proofs cut the processors
    .issue_accept('0),
    .issue_var_bank('0),
    .issue_check_bank('0),
`elsif CQ_REDUCED
    .issue_accept({g_proc[1].u_window_proc.u_issue.accept, g_proc[0].u_window_proc.u_issue.accept}),
    .issue_var_bank({
      g_proc[1].u_window_proc.u_issue.choice_q.var_bank,
      g_proc[0].u_window_proc.u_issue.choice_q.var_bank
    }),
    .issue_check_bank({
      g_proc[1].u_window_proc.u_issue.choice_q.check_bank,
      g_proc[0].u_window_proc.u_issue.choice_q.check_bank
    }),
`else
    .issue_accept({
      g_proc[3].u_window_proc.u_issue.accept,
      g_proc[2].u_window_proc.u_issue.accept,
      g_proc[1].u_window_proc.u_issue.accept,
      g_proc[0].u_window_proc.u_issue.accept
    }),
    .issue_var_bank({
      g_proc[3].u_window_proc.u_issue.choice_q.var_bank,
      g_proc[2].u_window_proc.u_issue.choice_q.var_bank,
      g_proc[1].u_window_proc.u_issue.choice_q.var_bank,
      g_proc[0].u_window_proc.u_issue.choice_q.var_bank
    }),
    .issue_check_bank({
      g_proc[3].u_window_proc.u_issue.choice_q.check_bank,
      g_proc[2].u_window_proc.u_issue.choice_q.check_bank,
      g_proc[1].u_window_proc.u_issue.choice_q.check_bank,
      g_proc[0].u_window_proc.u_issue.choice_q.check_bank
    }),
`endif
    .ff_valid(ff_valid),
    .ff_ready(ff_ready),
    .ff_payload(ff_payload)
);
