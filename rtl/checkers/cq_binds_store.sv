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
    .fold_valid              (commit_store_fold.valid),
    .fold_slot               (commit_store_fold.bank.slot),
    .fold_row                (commit_store_fold.row),
    .commit_store_block_valid(commit_store_block_valid),
    .commit_store_block_slot (commit_store_block_slot),
    .pending                 (pending)
);
