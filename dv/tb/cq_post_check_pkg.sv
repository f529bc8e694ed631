// Post-processor elimination for the testbench

package cq_post_check_pkg;
  import cq_pkg::*;

  typedef logic [VARS-1:0][CHECKS-1:0] cq_columns_t;

  // What one side's elimination did
  typedef struct packed {
    logic solved;
    logic [VARS-1:0] correction;
    int unsigned candidates;
    int unsigned examined;
    int unsigned skipped;
    logic limit_reached;
    logic limit_changes;
    logic tie;
    logic mixed_levels;
  } cq_post_outcome_t;

  // H0 column of every variable, from the rows of one side
  function automatic cq_columns_t columns_of_rows(input cq_row_table_t [BLOCK_ROWS-1:0] row);
    cq_columns_t column = '0;
    for (int b = 0; b < BLOCK_ROWS; b++) begin
      for (int e = 0; e < LAYER_MAX; e++) begin
        cq_circ_entry_t entry = row[b].entry[e];
        if (!entry.valid || entry.coupling != '0 || int'(entry.col_block) >= COL_BLOCKS) continue;
        for (int lane = 0; lane < CIRC; lane++) begin
          int check = b * CIRC + (lane - int'(entry.shift) + CIRC) % CIRC;
          column[int'(entry.col_block)*CIRC+lane][check] ^= 1'b1;
        end
      end
    end
    return column;
  endfunction

  // Candidates in level order, then index order
  function automatic void order_candidates(input cq_columns_t column, input logic [CHECKS-1:0] residual,
                                           input cq_side_levels_t level, input logic final_round,
                                           ref int unsigned order[$]);
    order.delete();
    for (int unsigned l = 0; l < (1 << LEVEL_W); l++) begin
      for (int unsigned v = 0; v < VARS; v++) begin
        if (final_round && v >= DATA_VARS) continue;
        if ((column[v] & residual) == '0 || level[v] != LEVEL_W'(l)) continue;
        order.push_back(v);
      end
    end
  endfunction

  // Reduce the residual against the first candidates, at most limit of them
  function automatic void reduce(input cq_columns_t column, input logic [CHECKS-1:0] residual,
                                 ref int unsigned order[$], input int unsigned limit, output logic solved,
                                 output logic [VARS-1:0] correction, output int unsigned examined,
                                 output int unsigned skipped);
    logic [CHECKS-1:0] basis[$];
    logic [VARS-1:0] basis_set[$];
    int unsigned pivot[$];
    logic [CHECKS-1:0] reduced = residual;
    logic [VARS-1:0] reduced_set = '0;
    solved = 0;
    correction = '0;
    examined = 0;
    skipped = 0;
    foreach (order[i]) begin
      logic [CHECKS-1:0] vector = column[order[i]];
      logic [VARS-1:0] vector_set = '0;
      int unsigned low = 0;
      if (i >= limit) break;
      examined++;
      vector_set[order[i]] = 1'b1;

      // Reduce the column against the basis
      foreach (basis[k]) begin
        if (vector[pivot[k]]) begin
          vector ^= basis[k];
          vector_set ^= basis_set[k];
        end
      end
      if (vector == '0) begin
        skipped++;
        continue;
      end

      // Join the basis with the pivot at the lowest set row
      while (!vector[low]) low++;
      foreach (basis[k]) begin
        if (basis[k][low]) begin
          basis[k] ^= vector;
          basis_set[k] ^= vector_set;
        end
      end
      basis.push_back(vector);
      basis_set.push_back(vector_set);
      pivot.push_back(low);

      if (reduced[low]) begin
        reduced ^= vector;
        reduced_set ^= vector_set;
      end
      if (reduced == '0) begin
        solved = 1;
        correction = reduced_set;
        return;
      end
    end
  endfunction

  function automatic cq_post_outcome_t eliminate(input cq_columns_t column, input logic [CHECKS-1:0] residual,
                                                 input cq_side_levels_t level, input logic final_round);
    cq_post_outcome_t outcome = '0;
    int unsigned order[$];
    logic unlimited_solved;
    logic [VARS-1:0] unlimited_correction;
    int unsigned unused_examined, unused_skipped;

    order_candidates(column, residual, level, final_round, order);
    outcome.candidates = order.size();
    reduce(column, residual, order, POST_CANDIDATES, outcome.solved, outcome.correction, outcome.examined,
           outcome.skipped);

    // Note the limit and whether every candidate would have solved the side
    outcome.limit_reached = !outcome.solved && order.size() > POST_CANDIDATES;
    if (outcome.limit_reached) begin
      reduce(column, residual, order, order.size(), unlimited_solved, unlimited_correction, unused_examined,
             unused_skipped);
      outcome.limit_changes = unlimited_solved;
    end

    // Note equal levels met in the examined part, and more than one level there
    for (int unsigned i = 1; i < outcome.examined; i++) begin
      if (level[order[i]] == level[order[i-1]]) outcome.tie = 1;
      else outcome.mixed_levels = 1;
    end
    return outcome;
  endfunction

  function automatic string outcome_text(cq_post_outcome_t outcome);
    return $sformatf("%s, %0d candidates, %0d examined, %0d dependent, limit %0d, correction %h",
                     outcome.solved ? "solved" : "unsolved", outcome.candidates, outcome.examined, outcome.skipped,
                     outcome.limit_reached, outcome.correction);
  endfunction
endpackage
