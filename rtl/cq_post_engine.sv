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

  // Pick words, one per level and column block, numbered in pick order
  localparam int unsigned LEVELS = 1 << LEVEL_W;
  localparam int unsigned WORDS = LEVELS * COL_BLOCKS;
  localparam int unsigned FIRST_W = (WORDS > CIRC) ? WORDS : CIRC;

  typedef enum logic [1:0] {
    ENGINE_IDLE  = 2'd0,
    ENGINE_RUN   = 2'd1,
    ENGINE_BUILD = 2'd2
  } cq_post_state_e;

  cq_post_state_e                                                   state_q;
  logic                                                             start;

  // H0 entries by row and column block
  logic           [  BLOCK_ROWS-1:0][   LAYER_MAX-1:0]              entry_h0;
  logic           [  BLOCK_ROWS-1:0][  COL_BLOCKS-1:0]              h0_present;
  logic           [  BLOCK_ROWS-1:0][  COL_BLOCKS-1:0][SHIFT_W-1:0] h0_shift;

  // Candidates and pick words
  logic           [        VARS-1:0]                                candidate;
  logic           [        VARS-1:0]                                candidate_q;
  logic           [       WORDS-1:0]                                word_any;
  logic           [       WORDS-1:0]                                word_pending_q;
  logic           [       WORDS-1:0]                                word_first;
  logic           [      LEVELS-1:0]                                fetch_levels;
  logic           [  COL_BLOCKS-1:0]                                fetch_blocks;
  logic           [     LEVEL_W-1:0]                                fetch_level;
  logic           [        CB_W-1:0]                                fetch_block;
  logic           [        CIRC-1:0]                                fetch_word;
  logic                                                             fetch;

  // Word being picked from and the word after it
  logic                                                             head_valid_q;
  logic           [        CIRC-1:0]                                head_word_q;
  logic           [        CB_W-1:0]                                head_block_q;
  logic                                                             next_valid_q;
  logic           [        CIRC-1:0]                                next_word_q;
  logic           [        CB_W-1:0]                                next_block_q;
  logic                                                             head_end;
  logic                                                             exhausted;

  // Pick stage
  logic           [        CIRC-1:0]                                lane_first;
  logic           [     SHIFT_W-1:0]                                pick_lane;
  logic                                                             pick_done;
  logic                                                             pick;
  logic           [LIST_COUNT_W-1:0]                                pick_count_q;
  logic                                                             pick_valid_q;
  logic           [  BLOCK_ROWS-1:0]                                pick_present_q;
  logic           [  BLOCK_ROWS-1:0][     SHIFT_W-1:0]              pick_lanes_q;
  logic           [ LIST_SLOT_W-1:0]                                pick_slot_q;
  logic           [        LIST-1:0][       VAR_W-1:0]              list_q;

  // Column of the pick, one check lane per block row
  logic           [  BLOCK_ROWS-1:0]                                column_present;
  logic           [  BLOCK_ROWS-1:0][     SHIFT_W-1:0]              column_lane;
  logic                                                             column_valid_q;

  // Basis
  logic                                                             basis_busy;
  logic                                                             residual_zero;
  logic           [        LIST-1:0]                                residual_comb;

  // Correction
  logic           [     GROUP_W-1:0]                                group_q;
  logic           [      GROUPS-1:0]                                group_any;
  logic                                                             group_last;
  logic           [      GROUPS-1:0][DECODE_WIDTH-1:0][  VAR_W-1:0] list_groups;
  logic           [      GROUPS-1:0][DECODE_WIDTH-1:0]              taken_groups;
  logic           [DECODE_WIDTH-1:0][       VAR_W-1:0]              decode_entry;
  logic           [DECODE_WIDTH-1:0]                                decode_taken;
  logic           [DECODE_WIDTH-1:0][  COL_BLOCKS-1:0]              decode_block;
  logic           [DECODE_WIDTH-1:0][        CIRC-1:0]              decode_lane;
  logic           [        VARS-1:0]                                group_correction;
  logic           [        VARS-1:0]                                correction_q;
  logic                                                             result_valid_q;
  logic                                                             result_solved_q;
  logic                                                             unsolved;

  // Lowest set bit as a one-hot mask, through a log-depth prefix OR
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

  // Find the H0 entry of each row and column block
  // The table check refuses two entries of one coupling on one column block, so at most one
  // entry matches and its shift can be taken through an OR.
  always_comb begin
    for (int row = 0; row < BLOCK_ROWS; row++) begin
      for (int entry = 0; entry < LAYER_MAX; entry++) begin
        entry_h0[row][entry] = cfg_engine_row[row].entry[entry].valid &&
            (COUNT_W'(entry) < cfg_engine_row[row].count) &&
            (cfg_engine_row[row].entry[entry].coupling == COUPLING_W'(0));
      end
      for (int block = 0; block < COL_BLOCKS; block++) begin
        h0_present[row][block] = 1'b0;
        h0_shift[row][block]   = '0;
        for (int entry = 0; entry < LAYER_MAX; entry++) begin
          if (entry_h0[row][entry] &&
              (cfg_engine_row[row].entry[entry].col_block == CB_W'(block))) begin
            h0_present[row][block] = 1'b1;
            h0_shift[row][block]   = h0_shift[row][block] | cfg_engine_row[row].entry[entry].shift;
          end
        end
      end
    end
  end

  assign start = commit_engine_job.valid && (state_q == ENGINE_IDLE) && !commit_engine_flush;

  // Rotate each residual row back onto the variables of its H0 entries
  always_comb begin
    candidate = '0;
    for (int row = 0; row < BLOCK_ROWS; row++) begin
      for (int block = 0; block < COL_BLOCKS; block++) begin
        if (h0_present[row][block]) begin
          candidate[block*CIRC+:CIRC] |=
              rotate_up(commit_engine_job.residual[row*CIRC+:CIRC], h0_shift[row][block]);
        end
      end
    end
    if (commit_engine_job.final_round) begin
      candidate[VARS-1:DATA_VARS] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      candidate_q <= candidate;
    end
  end

  // Flag the pick words that hold a candidate, and fetch the first word left
  always_comb begin
    for (int level = 0; level < LEVELS; level++) begin
      for (int block = 0; block < COL_BLOCKS; block++) begin
        word_any[level*COL_BLOCKS+block] = 1'b0;
        for (int lane = 0; lane < CIRC; lane++) begin
          word_any[level*COL_BLOCKS+block] |= candidate[block*CIRC+lane] &&
              (commit_engine_job.level[block*CIRC+lane] == LEVEL_W'(level));
        end
      end
    end
    word_first = WORDS'(first_set(FIRST_W'(word_pending_q)));
    for (int level = 0; level < LEVELS; level++) begin
      fetch_levels[level] = (word_first[level*COL_BLOCKS+:COL_BLOCKS] != '0);
    end
    for (int block = 0; block < COL_BLOCKS; block++) begin
      fetch_blocks[block] = 1'b0;
      for (int level = 0; level < LEVELS; level++) begin
        fetch_blocks[block] |= word_first[level*COL_BLOCKS+block];
      end
    end
    fetch_level = '0;
    for (int level = 0; level < LEVELS; level++) begin
      if (fetch_levels[level]) begin
        fetch_level = fetch_level | LEVEL_W'(level);
      end
    end
    fetch_block = '0;
    fetch_word  = '0;
    for (int block = 0; block < COL_BLOCKS; block++) begin
      if (fetch_blocks[block]) begin
        fetch_block = fetch_block | CB_W'(block);
        for (int lane = 0; lane < CIRC; lane++) begin
          fetch_word[lane] |= candidate_q[block*CIRC+lane] &&
              (commit_engine_job.level[block*CIRC+lane] == fetch_level);
        end
      end
    end
  end

  // Pick the lowest lane of the head word
  always_comb begin
    lane_first = CIRC'(first_set(FIRST_W'(head_word_q)));
    pick_lane  = '0;
    for (int lane = 0; lane < CIRC; lane++) begin
      if (lane_first[lane]) begin
        pick_lane = pick_lane | SHIFT_W'(lane);
      end
    end
  end

  assign pick = (state_q == ENGINE_RUN) && head_valid_q && !residual_zero &&
      (pick_count_q != LIST_COUNT_W'(LIST));
  assign head_end = !head_valid_q || (pick && ((head_word_q & ~lane_first) == '0));
  assign fetch = (state_q == ENGINE_RUN) && (word_pending_q != '0) && (!next_valid_q || head_end);
  assign exhausted = !head_valid_q && !next_valid_q && (word_pending_q == '0);
  assign pick_done = (pick_count_q == LIST_COUNT_W'(LIST)) || exhausted;

  // Refill the head from the next word, or straight from the fetch when there is none
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      next_valid_q <= 1'b0;
    end else if (commit_engine_flush || start) begin
      head_valid_q <= 1'b0;
      next_valid_q <= 1'b0;
    end else begin
      if (head_end) begin
        head_valid_q <= next_valid_q || fetch;
      end
      if (fetch && (next_valid_q || !head_end)) begin
        next_valid_q <= 1'b1;
      end else if (head_end) begin
        next_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      word_pending_q <= word_any;
    end else if (fetch) begin
      word_pending_q <= word_pending_q & ~word_first;
    end
    if (head_end && next_valid_q) begin
      head_word_q  <= next_word_q;
      head_block_q <= next_block_q;
    end else if (head_end) begin
      head_word_q  <= fetch_word;
      head_block_q <= fetch_block;
    end else if (pick) begin
      head_word_q <= head_word_q & ~lane_first;
    end
    if (fetch && (next_valid_q || !head_end)) begin
      next_word_q  <= fetch_word;
      next_block_q <= fetch_block;
    end
  end

  // Look up the check lane of the pick in each row
  always_comb begin
    for (int row = 0; row < BLOCK_ROWS; row++) begin
      column_present[row] = 1'b0;
      column_lane[row] = '0;
      for (int block = 0; block < COL_BLOCKS; block++) begin
        if (CB_W'(block) == head_block_q) begin
          column_present[row] = h0_present[row][block];
          column_lane[row] = pick_lane - h0_shift[row][block];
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

  always_ff @(posedge clk) begin
    if (pick) begin
      pick_present_q <= column_present;
      pick_lanes_q <= column_lane;
      pick_slot_q <= LIST_SLOT_W'(pick_count_q);
      list_q[LIST_SLOT_W'(pick_count_q)] <= VAR_W'({head_block_q, pick_lane});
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
      .engine_basis_pick_valid   (pick_valid_q),
      .engine_basis_pick_present (pick_present_q),
      .engine_basis_pick_lane    (pick_lanes_q),
      .engine_basis_pick_slot    (pick_slot_q),
      .engine_basis_column_valid (column_valid_q && (state_q == ENGINE_RUN)),
      .basis_engine_busy         (basis_busy),
      .basis_engine_residual_zero(residual_zero),
      .basis_engine_residual_comb(residual_comb)
  );

  // Pad the list to whole groups. A padded slot is never taken.
  assign list_groups  = (GROUPS * DECODE_WIDTH * VAR_W)'(list_q);
  assign taken_groups = (GROUPS * DECODE_WIDTH)'(residual_comb);

  // Turn the residual's combination into variables, one group of list entries a cycle
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group] = (taken_groups[group] != '0);
    end
    group_correction = '0;
    for (int position = 0; position < DECODE_WIDTH; position++) begin
      decode_entry[position] = list_groups[group_q][position];
      decode_taken[position] = taken_groups[group_q][position];
      for (int block = 0; block < COL_BLOCKS; block++) begin
        decode_block[position][block] = decode_taken[position] &&
            (decode_entry[position][VAR_W-1:SHIFT_W] == (VAR_W - SHIFT_W)'(block));
      end
      for (int lane = 0; lane < CIRC; lane++) begin
        decode_lane[position][lane] = (decode_entry[position][SHIFT_W-1:0] == SHIFT_W'(lane));
      end
      for (int block = 0; block < COL_BLOCKS; block++) begin
        for (int lane = 0; lane < CIRC; lane++) begin
          group_correction[block*CIRC+lane] |=
              decode_block[position][block] && decode_lane[position][lane];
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
