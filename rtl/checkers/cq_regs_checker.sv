// Register block assertions

module cq_regs_checker
  import cq_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_DATA_W-1:0] apb_prdata,
    input logic                  apb_pready,
    input logic                  apb_pslverr,
    input logic                  table_req_valid,
    input logic                  table_rsp_ready,
    input logic                  soft_clear,
    input logic                  clear_active,
    input logic                  ring_restart,
    input logic                  ring_error_clear,
    input logic                  ring_idle,
    input logic                  dma_response_error,
    input logic                  regs_cfg_swap_req,
    input logic                  active_memory3,
    input logic                  shadow_memory3,
    input logic                  active_post,
    input logic [           1:0] irq_status_q,
    input logic [           1:0] irq_enable_q,
    input logic                  irq
);

  // Check the completer side
  assert_pready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready)
  else $error("pready high in reset");

  assert_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> apb_psel && apb_penable)
  else $error("pready outside the access phase");

  assert_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready)
  else $error("pslverr without pready");

  // Check the requester side
  assert_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && !apb_penable |=> apb_psel && apb_penable)
  else $error("setup phase not followed by an access phase");

  assert_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && !apb_pready |=>
      apb_psel && apb_penable && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ))
  else $error("access changed during wait states");

  // Check table forwarding
  assert_table_req_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) table_req_valid |-> apb_psel && apb_penable)
  else $error("table request outside an access phase");

  assert_table_rsp_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) table_rsp_ready |-> table_req_valid)
  else $error("table response without a request");

  // Check pulses and the interrupt
  assert_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) soft_clear |=> !soft_clear)
  else $error("soft clear longer than one cycle");

  assert_clear_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) soft_clear |-> !$past(
      clear_active
  ) && !$past(
      soft_clear
  ))
  else $error("soft clear requested while a clear runs");

  assert_swap_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) regs_cfg_swap_req |=> !regs_cfg_swap_req)
  else $error("swap request longer than one cycle");

  // Check the ring settings and the DMA error clear
  assert_ring_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pready && apb_pwrite && !ring_idle &&
      (apb_paddr[APB_ADDR_W-1:2] >= REG_RING_BASE_LO[APB_ADDR_W-1:2]) &&
      (apb_paddr[APB_ADDR_W-1:2] <= REG_RING_SIZE[APB_ADDR_W-1:2]) |-> apb_pslverr)
  else $error("ring setting written while the ring is not idle");

  assert_restart_on_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_restart |-> apb_pready && apb_pwrite && !apb_pslverr && ring_idle)
  else $error("ring restart without an accepted ring write");

  assert_error_clear_on_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_error_clear |-> apb_pready && apb_pwrite && !apb_pslverr &&
      (apb_paddr[APB_ADDR_W-1:2] == REG_ERR_STATUS[APB_ADDR_W-1:2]) &&
      apb_pwdata[ERR_DMA_RESPONSE] && !dma_response_error)
  else $error("DMA error clear without a write of ERR_STATUS bit 6");

  // Check the build options and the memory-3 status bits
  assert_features_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pready && !apb_pwrite && (apb_paddr[APB_ADDR_W-1:2] == REG_FEATURES[APB_ADDR_W-1:2]) |->
      !apb_pslverr && (apb_prdata[FEATURE_SOFT] == 1'b1) &&
      (apb_prdata[FEATURE_MEM3] == (COUPLING > COUPLING_MEM2)) &&
      (apb_prdata[FEATURE_POST] == 1'b1) &&
      (apb_prdata[FEATURE_COUPLING_LSB+:4] == 4'(COUPLING)))
  else $error("FEATURES does not read the build options");

  assert_status_memory3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pready && !apb_pwrite && (apb_paddr[APB_ADDR_W-1:2] == REG_STATUS[APB_ADDR_W-1:2]) |->
      apb_prdata[6:5] == $past(
      {shadow_memory3, active_memory3}
  ))
  else $error("STATUS memory-3 bits do not follow the table banks");

  assert_status_post :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pready && !apb_pwrite && (apb_paddr[APB_ADDR_W-1:2] == REG_STATUS[APB_ADDR_W-1:2]) |->
      apb_prdata[7] == $past(
      active_post
  ))
  else $error("STATUS bit 7 does not follow the active bank's post-processor enable");

  assert_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_q & irq_enable_q))
  else $error("irq does not match status and enable");

endmodule
