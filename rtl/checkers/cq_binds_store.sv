// Store checker binding

bind cq_store cq_store_checker u_store_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .proc_store_read_banks   (proc_store_read_banks),
    .proc_store_var_req      (proc_store_var_req),
    .store_proc_var_ready    (store_proc_var_ready),
    .proc_store_chan_write   (proc_store_chan_write),
    .proc_store_post_write   (proc_store_post_write),
    .proc_store_cmsg_req     (proc_store_cmsg_req),
    .proc_store_cmsg_write   (proc_store_cmsg_write),
    .proc_store_syn_req      (proc_store_syn_req),
    .shift_valid             (seq_store_shift.valid),
    .shift_slot              (seq_store_shift.slot),
    .commit_store_fold       (commit_store_fold),
    .commit_store_block_valid(commit_store_block_valid),
    .commit_store_block_slot (commit_store_block_slot),
    .pending                 (pending),
    .clear_flush             (seq_store_clear.flush),
    .kept_mask_valid         (u_state.retired_valid_q),
    .capture_fresh           (capture_fresh),
    .capture_posts           (capture_posts),
    .threshold               (cfg_store_threshold),
    .capture_levels          (store_commit_capture_levels)
);

// Bin buffer checker binding

bind cq_bin_buffer cq_bin_buffer_checker u_bin_buffer_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_bin_active  (cfg_bin_active),
    .seq_bin_shift   (seq_bin_shift),
    .seq_bin_clear   (seq_bin_clear),
    .ingest_bin_bins (ingest_bin_bins),
    .proc_bin_var_req(proc_bin_var_req),
    .bin_proc_prior  (bin_proc_prior),
    .bin_proc_hit    (bin_proc_hit),
    .entries         (entry_q),
    .entry_match     (entry_match)
);
