// Post-processor elimination basis

module cq_post_basis
  import cq_pkg::*;
#(
    parameter int unsigned LIST = POST_CANDIDATES,
    parameter int unsigned BASIS = (LIST < CHECKS) ? LIST : CHECKS,
    localparam int unsigned LIST_SLOT_W = (LIST > 1) ? $clog2(LIST) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic              engine_basis_clear,
    input logic              engine_basis_start,
    input logic [CHECKS-1:0] engine_basis_residual,

    input logic                                engine_basis_pick_valid,
    input logic [ BLOCK_ROWS-1:0]              engine_basis_pick_present,
    input logic [ BLOCK_ROWS-1:0][SHIFT_W-1:0] engine_basis_pick_lane,
    input logic [LIST_SLOT_W-1:0]              engine_basis_pick_slot,
    input logic                                engine_basis_column_valid,

    output logic            basis_engine_busy,
    output logic            basis_engine_residual_zero,
    output logic [LIST-1:0] basis_engine_residual_comb
);

  // A check index is its block row above its lane, because CIRC is a power of two
  localparam int unsigned PIVOT_W = ROW_W + SHIFT_W;
  localparam int unsigned ROW_SPAN = 1 << ROW_W;
  localparam int unsigned RANK_W = $clog2(BASIS + 1);

  // Basis in reduced row echelon form, each vector with its candidate combination
  logic [      BASIS-1:0]              slot_valid_q;
  logic [     RANK_W-1:0]              rank_q;
  logic [      BASIS-1:0][ CHECKS-1:0] vector_q;
  logic [      BASIS-1:0][PIVOT_W-1:0] pivot_q;
  logic [      BASIS-1:0][   LIST-1:0] comb_q;

  // Reduced residual
  logic [     CHECKS-1:0]              residual_q;
  logic [       LIST-1:0]              residual_comb_q;

  // Column stage
  logic [   ROW_SPAN-1:0]              row_present;
  logic [   ROW_SPAN-1:0][SHIFT_W-1:0] row_lane;
  logic [     CHECKS-1:0]              pick_column;
  logic [      BASIS-1:0]              pick_hit;
  logic [ BLOCK_ROWS-1:0]              column_present_q;
  logic [ BLOCK_ROWS-1:0][SHIFT_W-1:0] column_lane_q;
  logic [LIST_SLOT_W-1:0]              column_slot_q;
  logic [      BASIS-1:0]              column_hit_q;

  // Reduce stage
  logic [     CHECKS-1:0]              column;
  logic [     CHECKS-1:0]              partial_vector;
  logic [       LIST-1:0]              partial_comb;
  logic                                forward;
  logic [     CHECKS-1:0]              reduce_vector;
  logic [       LIST-1:0]              reduce_comb;
  logic [     CHECKS-1:0]              reduce_mask;
  logic                                reduce_valid_q;
  logic [     CHECKS-1:0]              reduce_vector_q;
  logic [       LIST-1:0]              reduce_comb_q;
  logic [     CHECKS-1:0]              reduce_mask_q;

  // Insert stage
  logic [     CHECKS-1:0]              insert_mask;
  logic [    PIVOT_W-1:0]              insert_pivot;
  logic                                insert;
  logic [      BASIS-1:0]              clear_hit;
  logic                                residual_hit;

  // Lowest set bit of a vector as a one-hot mask, through a log-depth prefix OR
  function automatic logic [CHECKS-1:0] lowest_mask(input logic [CHECKS-1:0] value);
    logic [CHECKS-1:0] below;
    below = value << 1;
    for (int unsigned step = 1; step < CHECKS; step = step * 2) begin
      below = below | (below << step);
    end
    return value & ~below;
  endfunction

  function automatic logic [PIVOT_W-1:0] mask_index(input logic [CHECKS-1:0] mask);
    logic [PIVOT_W-1:0] index;
    index = '0;
    for (int unsigned bit_index = 0; bit_index < CHECKS; bit_index++) begin
      if (mask[bit_index]) begin
        index = index | PIVOT_W'(bit_index);
      end
    end
    return index;
  endfunction

  // Spread the pick's check lanes over rows padded to a power of two
  always_comb begin
    row_present = '0;
    row_lane = '0;
    pick_column = '0;
    for (int row = 0; row < BLOCK_ROWS; row++) begin
      row_present[row] = engine_basis_pick_present[row];
      row_lane[row] = engine_basis_pick_lane[row];
      if (engine_basis_pick_present[row]) begin
        pick_column[row*CIRC+:CIRC] = CIRC'(1) << engine_basis_pick_lane[row];
      end
    end
  end

  // Find the basis vectors whose pivot check the column holds, a cycle ahead of the reduce
  // The slot being written in this cycle is tested against its registered pivot mask, because
  // its vector is in the basis by the time the column is reduced.
  always_comb begin
    for (int slot = 0; slot < BASIS; slot++) begin
      pick_hit[slot] = slot_valid_q[slot] && row_present[pivot_q[slot][PIVOT_W-1:SHIFT_W]] &&
          (row_lane[pivot_q[slot][PIVOT_W-1:SHIFT_W]] == pivot_q[slot][SHIFT_W-1:0]);
      if (insert && (RANK_W'(slot) == rank_q) && ((pick_column & insert_mask) != '0)) begin
        pick_hit[slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (engine_basis_pick_valid) begin
      column_present_q <= engine_basis_pick_present;
      column_lane_q <= engine_basis_pick_lane;
      column_slot_q <= engine_basis_pick_slot;
      column_hit_q <= pick_hit;
    end
  end

  // Reduce the column against the basis as it stands
  always_comb begin
    column = '0;
    for (int row = 0; row < BLOCK_ROWS; row++) begin
      if (column_present_q[row]) begin
        column[row*CIRC+:CIRC] = CIRC'(1) << column_lane_q[row];
      end
    end
    partial_vector = column;
    partial_comb = '0;
    partial_comb[column_slot_q] = 1'b1;
    for (int slot = 0; slot < BASIS; slot++) begin
      if (column_hit_q[slot]) begin
        partial_vector = partial_vector ^ vector_q[slot];
        partial_comb   = partial_comb ^ comb_q[slot];
      end
    end
  end

  // Take out the vector that the insert stage adds in the same cycle
  assign forward = insert && ((partial_vector & insert_mask) != '0);
  assign reduce_vector = forward ? (partial_vector ^ reduce_vector_q) : partial_vector;
  assign reduce_comb = forward ? (partial_comb ^ reduce_comb_q) : partial_comb;

  // Find the pivot of both choices ahead of the forward select, so that the insert stage
  // starts from a registered pivot mask
  assign reduce_mask = forward ? lowest_mask(
      partial_vector ^ reduce_vector_q
  ) : lowest_mask(
      partial_vector
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reduce_valid_q <= 1'b0;
    end else if (engine_basis_clear || engine_basis_start) begin
      reduce_valid_q <= 1'b0;
    end else begin
      reduce_valid_q <= engine_basis_column_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_basis_column_valid) begin
      reduce_vector_q <= reduce_vector;
      reduce_comb_q   <= reduce_comb;
      reduce_mask_q   <= reduce_mask;
    end
  end

  // Insert a reduced column that stays nonzero, with its pivot at its lowest set bit
  assign insert_mask = reduce_mask_q;
  assign insert_pivot = mask_index(insert_mask);
  assign insert = reduce_valid_q && (reduce_vector_q != '0);

  // Clear the new pivot from the other vectors and from the residual
  always_comb begin
    for (int slot = 0; slot < BASIS; slot++) begin
      clear_hit[slot] = slot_valid_q[slot] && ((vector_q[slot] & insert_mask) != '0);
    end
  end

  assign residual_hit = (residual_q & insert_mask) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      rank_q <= '0;
    end else if (engine_basis_clear || engine_basis_start) begin
      slot_valid_q <= '0;
      rank_q <= '0;
    end else if (insert) begin
      for (int slot = 0; slot < BASIS; slot++) begin
        if (RANK_W'(slot) == rank_q) begin
          slot_valid_q[slot] <= 1'b1;
        end
      end
      rank_q <= rank_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (insert) begin
      for (int slot = 0; slot < BASIS; slot++) begin
        if (RANK_W'(slot) == rank_q) begin
          vector_q[slot] <= reduce_vector_q;
          pivot_q[slot]  <= insert_pivot;
          comb_q[slot]   <= reduce_comb_q;
        end else if (clear_hit[slot]) begin
          vector_q[slot] <= vector_q[slot] ^ reduce_vector_q;
          comb_q[slot]   <= comb_q[slot] ^ reduce_comb_q;
        end
      end
    end
  end

  // Load the residual at the start and reduce it with every insert
  always_ff @(posedge clk) begin
    if (engine_basis_start) begin
      residual_q <= engine_basis_residual;
      residual_comb_q <= '0;
    end else if (insert && residual_hit) begin
      residual_q <= residual_q ^ reduce_vector_q;
      residual_comb_q <= residual_comb_q ^ reduce_comb_q;
    end
  end

  assign basis_engine_busy = reduce_valid_q;
  assign basis_engine_residual_zero = (residual_q == '0);
  assign basis_engine_residual_comb = residual_comb_q;

endmodule
