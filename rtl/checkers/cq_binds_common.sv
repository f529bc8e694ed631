// Common checker binds

bind cq_fifo_ctrl cq_fifo_checker #(
    .DEPTH           (DEPTH),
    .CLEAR_KEEPS_HEAD(CLEAR_KEEPS_HEAD)
) u_fifo_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .push     (push),
    .pop      (pop),
    .not_empty(not_empty),
    .full     (full),
    .free     (free),
    .level    (level)
);
