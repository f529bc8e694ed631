// Prior lookup

module cq_prior
  import cq_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    // Only the prior fields of the active bank are read here
    input  cq_cfg_active_t                  cfg_prior_active,
    // verilator lint_on UNUSEDSIGNAL
    input  cq_var_read_req_t [NUM_PROC-1:0] proc_prior_var_req,
    output cq_prior_t        [NUM_PROC-1:0] prior_proc_value
);

  localparam int unsigned BLOCK_SPAN = 1 << CB_W;

  logic [BLOCK_SPAN-1:0][CLASS_W-1:0] block_class;

  // Pad the classes to every column block index, so that the lookup needs no default
  assign block_class = (BLOCK_SPAN * CLASS_W)'(cfg_prior_active.prior_class);

  for (genvar proc = 0; proc < NUM_PROC; proc++) begin : g_proc
    logic [CLASS_W-1:0] prior_class;

    assign prior_class = block_class[proc_prior_var_req[proc].col_block];
    assign prior_proc_value[proc] =
        cfg_prior_active.prior_value[proc_prior_var_req[proc].bank.side][prior_class];
  end

endmodule
