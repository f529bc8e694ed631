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

  for (genvar proc = 0; proc < NUM_PROC; proc++) begin : g_proc
    logic [CLASS_W-1:0] prior_class;

    // Look up the class of the column block
    always_comb begin
      prior_class = '0;
      for (int unsigned block = 0; block < COL_BLOCKS; block++) begin
        if (proc_prior_var_req[proc].col_block == CB_W'(block)) begin
          prior_class = cfg_prior_active.prior_class[block];
        end
      end
    end

    assign prior_proc_value[proc] =
        cfg_prior_active.prior_value[proc_prior_var_req[proc].bank.side][prior_class];
  end

endmodule
