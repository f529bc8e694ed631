// Post-processor engine of one side

module cq_post_engine
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input cq_row_table_t [BLOCK_ROWS-1:0] cfg_engine_row,

    input  logic            commit_engine_flush,
    input  cq_post_job_t    commit_engine_job,
    output logic            engine_commit_busy,
    output cq_post_result_t engine_commit_result
);

  // Candidates examined at most, and list entries turned into the correction per cycle
  localparam int unsigned LIST = (POST_CANDIDATES < VARS) ? POST_CANDIDATES : VARS;
  localparam int unsigned LIST_SLOT_W = (LIST > 1) ? $clog2(LIST) : 1;
  localparam int unsigned LIST_COUNT_W = $clog2(LIST + 1);
  localparam int unsigned DECODE_WIDTH = 8;
  localparam int unsigned GROUPS = (LIST + DECODE_WIDTH - 1) / DECODE_WIDTH;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned LEVELS = 1 << LEVEL_W;
  localparam int unsigned FIRST_W = (COL_BLOCKS > CIRC) ? COL_BLOCKS : CIRC;

  typedef enum logic [1:0] {
    ENGINE_IDLE  = 2'd0,
    ENGINE_RUN   = 2'd1,
    ENGINE_BUILD = 2'd2
  } cq_post_state_e;

  cq_post_state_e                                   state_q;
  logic                                             start;

  // Candidates
  logic           [  BLOCK_ROWS-1:0][LAYER_MAX-1:0] entry_h0;
  logic           [        VARS-1:0]                candidate;
  logic           [        VARS-1:0]                remaining_q;
  logic           [LIST_COUNT_W-1:0]                pick_count_q;

  // Pick stage
  logic           [      LEVELS-1:0][     VARS-1:0] level_mask;
  logic           [      LEVELS-1:0]                level_any;
  logic           [      LEVELS-1:0]                level_first;
  logic           [        VARS-1:0]                pick_mask;
  logic           [  COL_BLOCKS-1:0]                block_any;
  logic           [  COL_BLOCKS-1:0]                block_first;
  logic           [        CIRC-1:0]                lane_bits;
  logic           [        CIRC-1:0]                lane_first;
  logic           [        CB_W-1:0]                pick_block;
  logic           [     SHIFT_W-1:0]                pick_lane;
  logic                                             pick_done;
  logic                                             pick;
  logic                                             pick_valid_q;
  logic           [        CB_W-1:0]                pick_block_q;
  logic           [        CIRC-1:0]                pick_lane_mask_q;
  logic           [ LIST_SLOT_W-1:0]                pick_slot_q;
  logic           [        LIST-1:0][    VAR_W-1:0] list_q;

  // Column stage
  logic           [      CHECKS-1:0]                column;
  logic                                             column_valid_q;
  logic           [      CHECKS-1:0]                column_q;
  logic           [ LIST_SLOT_W-1:0]                column_slot_q;

  // Basis
  logic                                             basis_busy;
  logic                                             residual_zero;
  logic           [        LIST-1:0]                residual_comb;

  // Correction
  logic           [     GROUP_W-1:0]                group_q;
  logic           [      GROUPS-1:0]                group_any;
  logic                                             group_last;
  logic           [        VARS-1:0]                group_correction;
  logic           [        VARS-1:0]                correction_q;
  logic                                             result_valid_q;
  logic                                             result_solved_q;
  logic                                             unsolved;

  // Lowest set bit of a short vector as a one-hot mask, through a log-depth prefix OR
  function automatic logic [FIRST_W-1:0] first_set(input logic [FIRST_W-1:0] value);
    logic [FIRST_W-1:0] below;
    below = value << 1;
    for (int unsigned step = 1; step < FIRST_W; step = step * 2) begin
      below = below | (below << step);
    end
    return value & ~below;
  endfunction

  // Lane l of the result takes lane (l - shift) mod CIRC, through one mux level per shift bit
  function automatic logic [CIRC-1:0] rotate_up(input logic [CIRC-1:0] value,
                                                input logic [SHIFT_W-1:0] shift);
    logic [CIRC-1:0] rotated;
    rotated = value;
    for (int unsigned level = 0; level < SHIFT_W; level++) begin
      if (shift[level]) begin
        rotated = (rotated << (1 << level)) | (rotated >> (CIRC - (1 << level)));
      end
    end
    return rotated;
  endfunction

  // Lane c of the result takes lane (c + shift) mod CIRC
  function automatic logic [CIRC-1:0] rotate_down(input logic [CIRC-1:0] value,
                                                  input logic [SHIFT_W-1:0] shift);
    logic [CIRC-1:0] rotated;
    rotated = value;
    for (int unsigned level = 0; level < SHIFT_W; level++) begin
      if (shift[level]) begin
        rotated = (rotated >> (1 << level)) | (rotated << (CIRC - (1 << level)));
      end
    end
    return rotated;
  endfunction

  // Mark the H0 entries that the walk counts
  always_comb begin
    for (int row = 0; row < BLOCK_ROWS; row++) begin
      for (int entry = 0; entry < LAYER_MAX; entry++) begin
        entry_h0[row][entry] = cfg_engine_row[row].entry[entry].valid &&
            (COUNT_W'(entry) < cfg_engine_row[row].count) &&
            (cfg_engine_row[row].entry[entry].coupling == COUPLING_W'(0));
      end
    end
  end

  assign start = commit_engine_job.valid && (state_q == ENGINE_IDLE) && !commit_engine_flush;

  // Rotate each row of the residual back onto the variables of its H0 entries
  always_comb begin
    candidate = '0;
    for (int row = 0; row < BLOCK_ROWS; row++) begin
      for (int entry = 0; entry < LAYER_MAX; entry++) begin
        for (int block = 0; block < COL_BLOCKS; block++) begin
          if (entry_h0[row][entry] &&
              (cfg_engine_row[row].entry[entry].col_block == CB_W'(block))) begin
            candidate[block*CIRC+:CIRC] |= rotate_up(commit_engine_job.residual[row*CIRC+:CIRC],
                                                     cfg_engine_row[row].entry[entry].shift);
          end
        end
      end
    end
    if (commit_engine_job.final_round) begin
      candidate[VARS-1:DATA_VARS] = '0;
    end
  end

  // Pick the first remaining candidate of the lowest level, lowest index first
  always_comb begin
    for (int level = 0; level < LEVELS; level++) begin
      for (int index = 0; index < VARS; index++) begin
        level_mask[level][index] = remaining_q[index] &&
            (commit_engine_job.level[index] == LEVEL_W'(level));
      end
      level_any[level] = (level_mask[level] != '0);
    end
    level_first = LEVELS'(first_set(FIRST_W'(level_any)));
    pick_mask   = '0;
    for (int level = 0; level < LEVELS; level++) begin
      if (level_first[level]) begin
        pick_mask = pick_mask | level_mask[level];
      end
    end
    for (int block = 0; block < COL_BLOCKS; block++) begin
      block_any[block] = (pick_mask[block*CIRC+:CIRC] != '0);
    end
    block_first = COL_BLOCKS'(first_set(FIRST_W'(block_any)));
    lane_bits   = '0;
    pick_block  = '0;
    for (int block = 0; block < COL_BLOCKS; block++) begin
      if (block_first[block]) begin
        lane_bits  = lane_bits | pick_mask[block*CIRC+:CIRC];
        pick_block = pick_block | CB_W'(block);
      end
    end
    lane_first = CIRC'(first_set(FIRST_W'(lane_bits)));
    pick_lane  = '0;
    for (int lane = 0; lane < CIRC; lane++) begin
      if (lane_first[lane]) begin
        pick_lane = pick_lane | SHIFT_W'(lane);
      end
    end
  end

  assign pick_done = (pick_count_q == LIST_COUNT_W'(LIST)) || (remaining_q == '0);
  assign pick = (state_q == ENGINE_RUN) && !pick_done && !residual_zero;

  // Form the H0 column of the picked variable
  always_comb begin
    column = '0;
    for (int row = 0; row < BLOCK_ROWS; row++) begin
      for (int entry = 0; entry < LAYER_MAX; entry++) begin
        if (entry_h0[row][entry] &&
            (cfg_engine_row[row].entry[entry].col_block == pick_block_q)) begin
          column[row*CIRC+:CIRC] ^=
              rotate_down(pick_lane_mask_q, cfg_engine_row[row].entry[entry].shift);
        end
      end
    end
  end

  // Control
  assign unsolved   = pick_done && !pick_valid_q && !column_valid_q && !basis_busy;
  assign group_last = ((group_any >> group_q) >> 1) == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ENGINE_IDLE;
      pick_count_q <= '0;
      pick_valid_q <= 1'b0;
      column_valid_q <= 1'b0;
      group_q <= '0;
      result_valid_q <= 1'b0;
      result_solved_q <= 1'b0;
    end else if (commit_engine_flush) begin
      state_q <= ENGINE_IDLE;
      pick_valid_q <= 1'b0;
      column_valid_q <= 1'b0;
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= 1'b0;
      pick_valid_q   <= pick;
      column_valid_q <= pick_valid_q && (state_q == ENGINE_RUN);
      if (pick) begin
        pick_count_q <= pick_count_q + 1'b1;
      end
      unique case (state_q)
        ENGINE_IDLE: begin
          if (start) begin
            state_q <= ENGINE_RUN;
            pick_count_q <= '0;
          end
        end
        ENGINE_RUN: begin
          if (residual_zero) begin
            state_q <= ENGINE_BUILD;
            group_q <= '0;
            pick_valid_q <= 1'b0;
            column_valid_q <= 1'b0;
          end else if (unsolved) begin
            state_q <= ENGINE_IDLE;
            result_valid_q <= 1'b1;
            result_solved_q <= 1'b0;
          end
        end
        ENGINE_BUILD: begin
          group_q <= group_q + 1'b1;
          if (group_last) begin
            state_q <= ENGINE_IDLE;
            result_valid_q <= 1'b1;
            result_solved_q <= 1'b1;
          end
        end
        default: begin
          state_q <= ENGINE_IDLE;
        end
      endcase
    end
  end

  // Candidates still to pick
  always_ff @(posedge clk) begin
    if (start) begin
      remaining_q <= candidate;
    end else if (pick) begin
      remaining_q[{pick_block, pick_lane}] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      pick_block_q <= pick_block;
      pick_lane_mask_q <= lane_first;
      pick_slot_q <= LIST_SLOT_W'(pick_count_q);
      list_q[LIST_SLOT_W'(pick_count_q)] <= VAR_W'({pick_block, pick_lane});
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid_q) begin
      column_q <= column;
      column_slot_q <= pick_slot_q;
    end
  end

  cq_post_basis #(
      .LIST(LIST)
  ) u_basis (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .engine_basis_clear        (commit_engine_flush),
      .engine_basis_start        (start),
      .engine_basis_residual     (commit_engine_job.residual),
      .engine_basis_column_valid (column_valid_q && (state_q == ENGINE_RUN)),
      .engine_basis_column       (column_q),
      .engine_basis_column_slot  (column_slot_q),
      .basis_engine_busy         (basis_busy),
      .basis_engine_residual_zero(residual_zero),
      .basis_engine_residual_comb(residual_comb)
  );

  // Turn the residual's combination into variables, one group of list entries a cycle
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group] = 1'b0;
      for (int slot = group * DECODE_WIDTH; slot < (group + 1) * DECODE_WIDTH; slot++) begin
        if (slot < LIST) begin
          group_any[group] |= residual_comb[slot];
        end
      end
    end
    group_correction = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (GROUP_W'(group) == group_q) begin
        for (int slot = group * DECODE_WIDTH; slot < (group + 1) * DECODE_WIDTH; slot++) begin
          if ((slot < LIST) && residual_comb[slot]) begin
            for (int index = 0; index < VARS; index++) begin
              if (list_q[slot] == VAR_W'(index)) begin
                group_correction[index] = 1'b1;
              end
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      correction_q <= '0;
    end else if (state_q == ENGINE_BUILD) begin
      correction_q <= correction_q | group_correction;
    end
  end

  // Outputs
  assign engine_commit_busy = (state_q != ENGINE_IDLE);

  always_comb begin
    engine_commit_result.valid = result_valid_q && !commit_engine_flush;
    engine_commit_result.solved = result_solved_q;
    engine_commit_result.correction = correction_q;
  end

endmodule
