// Configuration table assertions

module cq_cfg_tables_checker
  import cq_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           table_req_write,
    input logic           table_rsp_ready,
    input logic           table_rsp_error,
    input cq_cfg_status_t cfg_regs_status,
    input logic           cfg_seq_swap_pending,
    input logic           seq_cfg_swap,
    input cq_cfg_active_t cfg_core_active,
    input logic           table_write_q
);

  // Check swap control
  assert_swap_when_pending :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cfg_swap |-> cfg_seq_swap_pending)
  else $error("swap without a pending validated table");

  assert_active_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(seq_cfg_swap && cfg_seq_swap_pending) |=> $stable(
      cfg_core_active
  ))
  else $error("active bank changed outside a swap");

  assert_pending_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cfg_regs_status.swap_pending && cfg_regs_status.check_busy))
  else $error("swap pending while the check runs");

  assert_refused_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_regs_status.refused |-> !cfg_regs_status.swap_pending)
  else $error("table refused and pending together");

  // Check table writes
  assert_write_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_write_q |-> !cfg_regs_status.swap_pending && !cfg_regs_status.check_busy)
  else $error("table write landed while a swap is pending or checked");

  assert_refusal_only_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_rsp_ready && table_rsp_error |-> table_req_write)
  else $error("table read answered with an error");

endmodule
