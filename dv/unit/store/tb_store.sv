// Store unit testbench

module tb_store;

  import cq_pkg::*;
  import cq_store_tb_pkg::*;

  localparam int unsigned SLOTS = 60;
  localparam int unsigned RESET_SLOT = 17;
  localparam int unsigned CYCLE_LIMIT = 200_000;

  logic clk;

  cq_store_if store_if (.clk(clk));

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Device under test
  cq_store u_store (
      .clk                        (clk),
      .rst_n                      (store_if.rst_n),
      .seq_store_clear            (store_if.seq_store_clear),
      .cfg_store_threshold        ('0),
      .proc_store_read_banks      (store_if.proc_store_read_banks),
      .proc_store_var_req         (store_if.proc_store_var_req),
      .store_proc_var_ready       (store_if.store_proc_var_ready),
      .store_proc_var_data        (store_if.store_proc_var_data),
      .proc_store_chan_write      (store_if.proc_store_chan_write),
      .proc_store_post_write      (store_if.proc_store_post_write),
      .proc_store_cmsg_req        (store_if.proc_store_cmsg_req),
      .store_proc_cmsg_data       (store_if.store_proc_cmsg_data),
      .proc_store_cmsg_write      (store_if.proc_store_cmsg_write),
      .proc_store_syn_req         (store_if.proc_store_syn_req),
      .store_proc_syn_data        (store_if.store_proc_syn_data),
      .seq_store_shift            (store_if.seq_store_shift),
      .commit_store_capture_bank  (store_if.commit_store_capture_bank),
      .store_commit_capture_faults(store_if.store_commit_capture_faults),
      .store_commit_capture_levels(),
      .commit_store_syn_slot      (store_if.commit_store_syn_slot),
      .store_commit_syn           (store_if.store_commit_syn),
      .commit_store_fold          (store_if.commit_store_fold),
      .commit_store_block_valid   (store_if.commit_store_block_valid),
      .commit_store_block_slot    (store_if.commit_store_block_slot)
  );

  // Test
  initial begin
    store_env env;
    env = new(store_if);
    env.run(SLOTS, RESET_SLOT);
    if (env.report()) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  // Stop a run that hangs
  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $display("tb_store: no end after %0d cycles", CYCLE_LIMIT);
    $display("TEST FAILED");
    $finish;
  end

endmodule
