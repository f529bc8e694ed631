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
    input logic           table_write_q,
    input cq_slot_table_t slot_table,

    // Soft prior tables
    input logic [APB_ADDR_W-1:2]                             table_addr_q,
    input logic [APB_DATA_W-1:0]                             table_wdata_q,
    input logic [ NUM_SIDES-1:0][SOFT_BINS-1:0][PRIOR_W-1:0] shadow_soft_prior_q,
    input logic [ NUM_SIDES-1:0][SOFT_BINS-1:0][PRIOR_W-1:0] active_soft_prior_q,

    // Post-processor settings
    input cq_post_cfg_t shadow_post,
    input cq_post_cfg_t active_post
);

  typedef logic [NUM_SIDES-1:0][SOFT_BINS-1:0][PRIOR_W-1:0] cq_soft_table_t;

  logic swap_taken;
  logic soft_write;
  logic post_write;
  cq_post_cfg_t post_written;
  cq_soft_table_t soft_written;
  logic active_has_h3;
  logic shadow_has_h3;
  logic unused_wdata;

  // A soft prior entry takes only the low bits of the write data
  assign unused_wdata = ^table_wdata_q[APB_DATA_W-1:PRIOR_W];

  assign swap_taken = seq_cfg_swap && cfg_seq_swap_pending;
  assign soft_write = table_write_q &&
      (table_addr_q[APB_ADDR_W-1:6] == REG_SOFT_BASE[APB_ADDR_W-1:6]);
  assign post_write = table_write_q && (table_addr_q == REG_POST_CFG[APB_ADDR_W-1:2]);

  // Find coupling-3 entries in both banks
  always_comb begin
    active_has_h3 = 1'b0;
    shadow_has_h3 = 1'b0;
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int row = 0; row < BLOCK_ROWS; row++) begin
        for (int entry = 0; entry < LAYER_MAX; entry++) begin
          if (cfg_core_active.row[side][row].entry[entry].valid &&
              (cfg_core_active.row[side][row].entry[entry].coupling == COUPLING_W'(COUPLING))) begin
            active_has_h3 = 1'b1;
          end
          if (slot_table[side][row][entry].valid &&
              (slot_table[side][row][entry].coupling == COUPLING_W'(COUPLING))) begin
            shadow_has_h3 = 1'b1;
          end
        end
      end
    end
  end

  // Model the shadow table after a landed write
  always_comb begin
    soft_written = shadow_soft_prior_q;
    soft_written[table_addr_q[5]][table_addr_q[4:2]] = table_wdata_q[PRIOR_W-1:0];
  end

  // Unpack a POST_CFG write
  always_comb begin
    post_written.enable = table_wdata_q[0];
    for (int level = 0; level < LEVEL_THRESHOLDS; level++) begin
      post_written.threshold[level] = table_wdata_q[8*(level+1)+:LEVEL_THRESHOLD_W];
    end
  end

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

  // Check the soft prior tables
  assert_soft_active_presented :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_core_active.soft_prior == active_soft_prior_q)
  else $error("active soft prior table not presented to the core");

  assert_soft_swap_exchanges :
  assert property (@(posedge clk) disable iff (!rst_n) swap_taken |=> (shadow_soft_prior_q == $past(
      active_soft_prior_q
  )) && (active_soft_prior_q == $past(
      shadow_soft_prior_q
  )))
  else $error("swap did not exchange the soft prior tables");

  assert_soft_active_only_at_swap :
  assert property (@(posedge clk) disable iff (!rst_n) !swap_taken |=> $stable(active_soft_prior_q))
  else $error("active soft prior table changed outside a swap");

  assert_soft_shadow_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !swap_taken && soft_write |=> shadow_soft_prior_q == $past(
      soft_written
  ))
  else $error("soft prior write did not land on exactly its shadow entry");

  assert_soft_shadow_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !swap_taken && !soft_write |=> $stable(
      shadow_soft_prior_q
  ))
  else $error("shadow soft prior table changed without a write or a swap");

  // Check the memory-3 flags
  assert_memory3_presented :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_core_active.memory3 == cfg_regs_status.active_memory3)
  else $error("active memory-3 flag not presented to the core");

  assert_memory3_active_table :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_core_active.memory3 == active_has_h3)
  else $error("active memory-3 flag does not match the active table");

  assert_memory3_shadow_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_regs_status.swap_pending |-> cfg_regs_status.shadow_memory3 == shadow_has_h3)
  else $error("shadow memory-3 flag does not match the checked table");

  assert_memory3_swap_exchanges :
  assert property (@(posedge clk) disable iff (!rst_n)
      swap_taken |=> (cfg_regs_status.active_memory3 == $past(
      cfg_regs_status.shadow_memory3
  )) && (cfg_regs_status.shadow_memory3 == $past(
      cfg_regs_status.active_memory3
  )))
  else $error("swap did not exchange the memory-3 flags");

  assert_memory3_shadow_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !swap_taken && !cfg_regs_status.check_busy |=> $stable(
      cfg_regs_status.shadow_memory3
  ))
  else $error("shadow memory-3 flag changed outside a check or a swap");

  // Check the post-processor settings
  assert_post_reset :
  assert property (@(posedge clk) !rst_n |-> (shadow_post == '0) && (active_post == '0))
  else $error("post-processor settings not zero in reset");

  assert_post_presented :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cfg_core_active.post == active_post) && (cfg_regs_status.active_post == active_post.enable))
  else $error("active post-processor settings not presented to the core and the status");

  assert_post_swap_exchanges :
  assert property (@(posedge clk) disable iff (!rst_n) swap_taken |=> (shadow_post == $past(
      active_post
  )) && (active_post == $past(
      shadow_post
  )))
  else $error("swap did not exchange the post-processor settings");

  assert_post_active_only_at_swap :
  assert property (@(posedge clk) disable iff (!rst_n) !swap_taken |=> $stable(active_post))
  else $error("active post-processor settings changed outside a swap");

  assert_post_shadow_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !swap_taken && post_write |=> shadow_post == $past(
      post_written
  ))
  else $error("POST_CFG write did not land on the shadow settings");

  assert_post_shadow_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !swap_taken && !post_write |=> $stable(
      shadow_post
  ))
  else $error("shadow post-processor settings changed without a write or a swap");

  assert_refusal_only_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_rsp_ready && table_rsp_error |-> table_req_write)
  else $error("table read answered with an error");

endmodule
