// Store unit testbench interface

interface cq_store_if
  import cq_pkg::*;
(
    input logic clk
);

  logic                                           rst_n;
  cq_clear_t                                      seq_store_clear;

  logic               [ NUM_PROC-1:0][NUM_BANKS-1:0] proc_store_read_banks;
  cq_var_read_req_t   [ NUM_PROC-1:0]             proc_store_var_req;
  logic               [ NUM_PROC-1:0]             store_proc_var_ready;
  cq_var_read_data_t  [ NUM_PROC-1:0]             store_proc_var_data;
  cq_chan_write_t     [ NUM_PROC-1:0]             proc_store_chan_write;
  cq_post_write_t     [ NUM_PROC-1:0]             proc_store_post_write;
  cq_row_req_t        [ NUM_PROC-1:0]             proc_store_cmsg_req;
  cq_cmsg_read_data_t [ NUM_PROC-1:0]             store_proc_cmsg_data;
  cq_cmsg_write_t     [ NUM_PROC-1:0]             proc_store_cmsg_write;
  cq_row_req_t        [ NUM_PROC-1:0]             proc_store_syn_req;
  logic               [ NUM_PROC-1:0][  CIRC-1:0] store_proc_syn_data;
  cq_store_shift_t                                seq_store_shift;
  cq_bank_t                                       commit_store_capture_bank;
  logic               [     VARS-1:0]             store_commit_capture_faults;
  logic               [   SLOT_W-1:0]             commit_store_syn_slot;
  logic               [NUM_SIDES-1:0][CHECKS-1:0] store_commit_syn;
  cq_syn_folds_t                                  commit_store_fold;
  logic               [NUM_SIDES-1:0]             commit_store_block_valid;
  logic               [NUM_SIDES-1:0][SLOT_W-1:0] commit_store_block_slot;

endinterface
