// Post-processor checker binding

bind cq_post cq_post_checker u_post_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg_post_row      (cfg_post_row),
    .commit_post_flush (commit_post_flush),
    .commit_post_job   (commit_post_job),
    .post_commit_busy  (post_commit_busy),
    .post_commit_result(post_commit_result),
    .examined          ({g_side[1].u_engine.pick_count_q, g_side[0].u_engine.pick_count_q})
);
