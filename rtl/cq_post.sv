// Post-processor

module cq_post
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input cq_row_table_t [NUM_SIDES-1:0][BLOCK_ROWS-1:0] cfg_post_row,

    input  logic                            commit_post_flush,
    input  cq_post_job_t    [NUM_SIDES-1:0] commit_post_job,
    output logic            [NUM_SIDES-1:0] post_commit_busy,
    output cq_post_result_t [NUM_SIDES-1:0] post_commit_result
);

  // One engine per side, so that both sides run at once
  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_side
    cq_post_engine u_engine (
        .clk                 (clk),
        .rst_n               (rst_n),
        .cfg_engine_row      (cfg_post_row[side]),
        .commit_engine_flush (commit_post_flush),
        .commit_engine_job   (commit_post_job[side]),
        .engine_commit_busy  (post_commit_busy[side]),
        .engine_commit_result(post_commit_result[side])
    );
  end

endmodule
