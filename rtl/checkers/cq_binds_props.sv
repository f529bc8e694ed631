// Chain property checker binding

bind cq_top cq_chain_props_checker u_chain_props_checker (
    .clk                      (clk),
    .rst_n                    (rst_n_sync),
    .enable                   (regs_core_ctrl.enable),
    .clear_flush              (seq_core_clear.flush),
    .ingest_seq_head          (ingest_seq_head),
    .seq_ingest_pop           (seq_ingest_pop),
    .shift_fire               (u_chain_seq.shift_fire),
    .seq_proc_ctrl            (seq_proc_ctrl),
    .commit_obs_valid         (commit_obs_valid),
    .obs_commit_ready         (obs_commit_ready),
    .commit_obs_data          (commit_obs_data),
    .commit_state             (u_commit.state_q),
    .capture_z                (u_commit.capture_z),
    .capture_x                (u_commit.capture_x),
    .commit_store_capture_bank(commit_store_capture_bank),
    .commit_store_syn_slot    (commit_store_syn_slot),
    .commit_store_fold        (commit_store_fold),
    .record_push              (u_obs_frame.record_push),
    .record_push_data         (u_obs_frame.record_push_data),
    .obs_dma_record_valid     (obs_dma_record_valid),
    .dma_obs_record_ready     (dma_obs_record_ready),
    .ff_valid                 (ff_valid),
    .ff_ready                 (ff_ready),
    .ff_payload               (ff_payload)
);
