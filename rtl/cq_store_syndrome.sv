// Syndrome banks

module cq_store_syndrome
  import cq_pkg::*;
(
    input logic clk,

    // Shift
    input logic                             shift_valid,
    input logic [   SLOT_W-1:0]             shift_slot,
    input logic [NUM_SIDES-1:0][CHECKS-1:0] shift_events,

    // Fold
    input cq_syn_folds_t commit_store_fold,

    // Processor rows
    input  cq_row_req_t [NUM_PROC-1:0]           proc_store_syn_req,
    output logic        [NUM_PROC-1:0][CIRC-1:0] store_proc_syn_data,

    // Commit copy
    input  logic [   SLOT_W-1:0]             commit_store_syn_slot,
    output logic [NUM_SIDES-1:0][CHECKS-1:0] store_commit_syn
);

  logic [NUM_SIDES-1:0][WINDOW-1:0][BLOCK_ROWS-1:0][CIRC-1:0] syndrome_q;

  // Write events at the shift and XOR folds into a row
  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_side
    for (genvar slot = 0; slot < WINDOW; slot++) begin : g_slot
      for (genvar row = 0; row < BLOCK_ROWS; row++) begin : g_row
        logic            shift_here;
        logic            fold_here;
        logic [CIRC-1:0] fold_mask;

        assign shift_here = shift_valid && (shift_slot == SLOT_W'(slot));

        // Merge the fold elements aimed at this row, at most one of which is live
        always_comb begin
          fold_here = 1'b0;
          fold_mask = '0;
          for (int k = 0; k < COUPLING; k++) begin
            if (commit_store_fold[k].valid && (commit_store_fold[k].bank.side == 1'(side)) &&
                (commit_store_fold[k].bank.slot == SLOT_W'(slot)) &&
                (commit_store_fold[k].row == ROW_W'(row))) begin
              fold_here = 1'b1;
              fold_mask = fold_mask ^ commit_store_fold[k].mask;
            end
          end
        end

        always_ff @(posedge clk) begin
          if (shift_here) begin
            syndrome_q[side][slot][row] <= shift_events[side][row*CIRC+:CIRC];
          end else if (fold_here) begin
            syndrome_q[side][slot][row] <= syndrome_q[side][slot][row] ^ fold_mask;
          end
        end
      end
    end
  end

  // Read one row for each processor
  always_comb begin
    store_proc_syn_data = '0;
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      for (int side = 0; side < NUM_SIDES; side++) begin
        for (int slot = 0; slot < WINDOW; slot++) begin
          for (int row = 0; row < BLOCK_ROWS; row++) begin
            if (proc_store_syn_req[proc].valid &&
                (proc_store_syn_req[proc].bank.side == 1'(side)) &&
                (proc_store_syn_req[proc].bank.slot == SLOT_W'(slot)) &&
                (proc_store_syn_req[proc].row == ROW_W'(row))) begin
              store_proc_syn_data[proc] |= syndrome_q[side][slot][row];
            end
          end
        end
      end
    end
  end

  // Read both sides of one slot for the commit unit
  always_comb begin
    store_commit_syn = '0;
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int slot = 0; slot < WINDOW; slot++) begin
        if (commit_store_syn_slot == SLOT_W'(slot)) begin
          store_commit_syn[side] |= syndrome_q[side][slot];
        end
      end
    end
  end

endmodule
