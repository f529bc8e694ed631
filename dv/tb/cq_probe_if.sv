// Internal observation points

interface cq_probe_if (
    input logic clk
);
  import cq_pkg::*;

  logic       rst_n;
  logic       irq;
  logic       commit_valid;
  logic       commit_ready;
  cq_commit_t commit_data;
  logic       record_valid;
  logic       record_ready;
  cq_record_t record_data;
  logic       record_last;
  logic       shift_valid;
  logic       clear_active;
  logic       clear_flush;
  logic [RING_INDEX_W-1:0] ring_tail;

  logic       memory3;
  logic       drain_z;
  logic       drain_x;
  logic [COUPLING-1:0] fold_valid;

  cq_post_job_t    [NUM_SIDES-1:0] post_job;
  cq_post_result_t [NUM_SIDES-1:0] post_result;
  logic            [NUM_SIDES-1:0] post_busy;
  cq_row_table_t   [NUM_SIDES-1:0][BLOCK_ROWS-1:0] active_row;
  logic            post_enable;
  logic            [NUM_SIDES-1:0][WINDOW-1:0] post_hold;
  logic            [NUM_SIDES-1:0] correction_owed;
endinterface
