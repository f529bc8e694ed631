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

    input logic                   engine_basis_column_valid,
    input logic [     CHECKS-1:0] engine_basis_column,
    input logic [LIST_SLOT_W-1:0] engine_basis_column_slot,

    output logic            basis_engine_busy,
    output logic            basis_engine_residual_zero,
    output logic [LIST-1:0] basis_engine_residual_comb
);

  localparam int unsigned PIVOT_W = (CHECKS > 1) ? $clog2(CHECKS) : 1;
  localparam int unsigned RANK_W = $clog2(BASIS + 1);

  // Basis in reduced row echelon form, each vector with its candidate combination
  logic [         BASIS-1:0]              slot_valid_q;
  logic [        RANK_W-1:0]              rank_q;
  logic [         BASIS-1:0][ CHECKS-1:0] vector_q;
  logic [         BASIS-1:0][PIVOT_W-1:0] pivot_q;
  logic [         BASIS-1:0][   LIST-1:0] comb_q;

  // Reduced residual
  logic [        CHECKS-1:0]              residual_q;
  logic [          LIST-1:0]              residual_comb_q;

  // Reduce stage
  logic [(1 << PIVOT_W)-1:0]              column_padded;
  logic [         BASIS-1:0]              reduce_hit;
  logic [        CHECKS-1:0]              reduce_vector;
  logic [          LIST-1:0]              reduce_comb;
  logic                                   reduce_valid_q;
  logic [        CHECKS-1:0]              reduce_vector_q;
  logic [          LIST-1:0]              reduce_comb_q;

  // Vector inserted in the cycle before
  logic                                   last_valid_q;
  logic [        CHECKS-1:0]              last_vector_q;
  logic [        CHECKS-1:0]              last_pivot_mask_q;
  logic [          LIST-1:0]              last_comb_q;

  // Insert stage
  logic                                   forward;
  logic [        CHECKS-1:0]              insert_vector;
  logic [          LIST-1:0]              insert_comb;
  logic [        CHECKS-1:0]              forward_vector;
  logic [        CHECKS-1:0]              plain_mask;
  logic [        CHECKS-1:0]              forward_mask;
  logic [        CHECKS-1:0]              insert_mask;
  logic [       PIVOT_W-1:0]              insert_pivot;
  logic                                   insert;
  logic [         BASIS-1:0]              clear_hit;
  logic                                   residual_hit;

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

  // Reduce the new column against the basis as it stands
  // Read pivot bits from a copy padded to a power of two, so that no index passes its end
  assign column_padded = (1 << PIVOT_W)'(engine_basis_column);

  always_comb begin
    reduce_vector = engine_basis_column;
    reduce_comb = '0;
    reduce_comb[engine_basis_column_slot] = 1'b1;
    for (int slot = 0; slot < BASIS; slot++) begin
      reduce_hit[slot] = slot_valid_q[slot] && column_padded[pivot_q[slot]];
      if (reduce_hit[slot]) begin
        reduce_vector = reduce_vector ^ vector_q[slot];
        reduce_comb   = reduce_comb ^ comb_q[slot];
      end
    end
  end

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
    end
  end

  // Take out the pivot of the vector inserted in the cycle before, which the reduce stage
  // could not see yet. Both pivot choices are formed ahead of the select to keep it short.
  assign forward = last_valid_q && ((reduce_vector_q & last_pivot_mask_q) != '0);
  assign forward_vector = reduce_vector_q ^ last_vector_q;
  assign plain_mask = lowest_mask(reduce_vector_q);
  assign forward_mask = lowest_mask(forward_vector);

  assign insert_vector = forward ? forward_vector : reduce_vector_q;
  assign insert_comb = forward ? (reduce_comb_q ^ last_comb_q) : reduce_comb_q;
  assign insert_mask = forward ? forward_mask : plain_mask;
  assign insert_pivot = mask_index(insert_mask);
  assign insert = reduce_valid_q && (insert_vector != '0);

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
      last_valid_q <= 1'b0;
    end else if (engine_basis_clear || engine_basis_start) begin
      slot_valid_q <= '0;
      rank_q <= '0;
      last_valid_q <= 1'b0;
    end else begin
      last_valid_q <= insert;
      if (insert) begin
        for (int slot = 0; slot < BASIS; slot++) begin
          if (RANK_W'(slot) == rank_q) begin
            slot_valid_q[slot] <= 1'b1;
          end
        end
        rank_q <= rank_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (insert) begin
      for (int slot = 0; slot < BASIS; slot++) begin
        if (RANK_W'(slot) == rank_q) begin
          vector_q[slot] <= insert_vector;
          pivot_q[slot]  <= insert_pivot;
          comb_q[slot]   <= insert_comb;
        end else if (clear_hit[slot]) begin
          vector_q[slot] <= vector_q[slot] ^ insert_vector;
          comb_q[slot]   <= comb_q[slot] ^ insert_comb;
        end
      end
      last_vector_q <= insert_vector;
      last_pivot_mask_q <= insert_mask;
      last_comb_q <= insert_comb;
    end
  end

  // Load the residual at the start and reduce it with every insert
  always_ff @(posedge clk) begin
    if (engine_basis_start) begin
      residual_q <= engine_basis_residual;
      residual_comb_q <= '0;
    end else if (insert && residual_hit) begin
      residual_q <= residual_q ^ insert_vector;
      residual_comb_q <= residual_comb_q ^ insert_comb;
    end
  end

  assign basis_engine_busy = reduce_valid_q;
  assign basis_engine_residual_zero = (residual_q == '0);
  assign basis_engine_residual_comb = residual_comb_q;

endmodule
