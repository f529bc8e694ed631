// Window processor checker binding

bind cq_window_proc cq_window_proc_checker u_window_proc_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .seq_proc_ctrl        (seq_proc_ctrl),
    .proc_seq_status      (proc_seq_status),
    .commit_proc_fold_busy(commit_proc_fold_busy),
    .proc_store_read_banks(proc_store_read_banks),
    .proc_store_var_req   (proc_store_var_req),
    .store_proc_var_ready (store_proc_var_ready),
    .proc_store_cmsg_req  (proc_store_cmsg_req),
    .proc_store_post_write(proc_store_post_write),
    .proc_store_cmsg_write(proc_store_cmsg_write),
    .issue_top_open       (issue_top_open),
    .issue_read_tag       (issue_read_tag),
    .read_top_busy        (read_top_busy),
    .read_edge_write      (read_edge_write),
    .read_edge_addr       (read_edge_addr),
    .read_check_update    (read_check_update),
    .writeback_edge_addr  (writeback_issue_free_slot),
    .writeback_check_acc  (writeback_check_acc),
    .writeback_top_done   (writeback_top_done),
    .drain_count_q        (drain_count_q),
    .layers_opened_q      (layers_opened_q),
    .layers_done_q        (layers_done_q),
    .retire_opened_q      (retire_opened_q),
    .retire_finalized_q   (retire_finalized_q)
);
