// Chain, commit and observable checker bindings

bind cq_chain_seq cq_chain_seq_checker u_chain_seq_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ingest_seq_head_valid (ingest_seq_head_valid),
    .ingest_seq_head       (ingest_seq_head),
    .seq_ingest_pop        (seq_ingest_pop),
    .cfg_seq_swap_pending  (cfg_seq_swap_pending),
    .seq_cfg_swap          (seq_cfg_swap),
    .seq_proc_ctrl         (seq_proc_ctrl),
    .proc_seq_status       (proc_seq_status),
    .seq_store_shift       (seq_store_shift),
    .seq_commit_retire_push(seq_commit_retire_push),
    .seq_commit_retire     (seq_commit_retire),
    .commit_seq_idle       (commit_seq_idle),
    .obs_seq_idle          (obs_seq_idle),
    .obs_seq_ff_taken      (obs_seq_ff_taken),
    .obs_seq_records_taken (obs_seq_records_taken),
    .shift_fire            (shift_fire),
    .ff_credit_q           (ff_credit_q),
    .record_credit_q       (record_credit_q)
);

// Bound at the top, where the processors' syndrome reads are visible
bind cq_top cq_commit_checker u_commit_checker (
    .clk                      (clk),
    .rst_n                    (rst_n_sync),
    .seq_commit_retire_push   (seq_commit_retire_push),
    .seq_commit_retire        (seq_commit_retire),
    .seq_commit_drain_z       (seq_commit_drain_z),
    .seq_commit_drain_x       (seq_commit_drain_x),
    .commit_seq_shift_ready   (commit_seq_shift_ready),
    .commit_proc_fold_busy    (commit_proc_fold_busy),
    .commit_store_capture_bank(commit_store_capture_bank),
    .commit_store_fold        (commit_store_fold),
    .commit_store_block_valid (commit_store_block_valid),
    .commit_store_block_slot  (commit_store_block_slot),
    .commit_obs_valid         (commit_obs_valid),
    .obs_commit_ready         (obs_commit_ready),
    .commit_obs_data          (commit_obs_data),
    .proc_store_syn_req       (proc_store_syn_req),
    .capture_z                (u_commit.capture_z),
    .capture_x                (u_commit.capture_x)
);

bind cq_obs_frame cq_obs_frame_checker u_obs_frame_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .commit_obs_valid     (commit_obs_valid),
    .obs_commit_ready     (obs_commit_ready),
    .commit_obs_data      (commit_obs_data),
    .ff_valid             (ff_valid),
    .ff_ready             (ff_ready),
    .ff_payload           (ff_payload),
    .obs_dma_record_valid (obs_dma_record_valid),
    .dma_obs_record_ready (dma_obs_record_ready),
    .obs_dma_record       (obs_dma_record),
    .obs_seq_ff_taken     (obs_seq_ff_taken),
    .obs_seq_records_taken(obs_seq_records_taken),
    .ff_wanted            (ff_wanted),
    .ff_full              (ff_full),
    .ff_push              (ff_push),
    .record_wanted        (record_wanted),
    .record_full          (record_full),
    .record_push          (record_push),
    .record_push_last     (record_push_last)
);
