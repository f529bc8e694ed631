// Post-processor testbench model and tables

package tb_post_pkg;

  import cq_pkg::*;

  typedef cq_row_table_t [BLOCK_ROWS-1:0] side_rows_t;
  typedef bit [CHECKS-1:0] check_bits_t;
  typedef bit [VARS-1:0] var_bits_t;
  typedef int unsigned level_list_t[VARS];

  // Candidates that the engine examines at most
  localparam int unsigned EXAMINE_LIMIT = (POST_CANDIDATES < VARS) ? POST_CANDIDATES : VARS;

  // Data and measurement entries of a row across H0 to H3 in the shipped build's code limits
  localparam int unsigned ROW_DATA_MAX = (LAYER_MAX > 2) ? LAYER_MAX - 2 : LAYER_MAX;
  localparam int unsigned ROW_MEAS_MAX = LAYER_MAX - ROW_DATA_MAX;

  typedef struct {
    bit solved;
    var_bits_t correction;
    int unsigned examined;
    int unsigned candidates;
  } outcome_t;

  // An entry of a row counts when it is valid, below the row's count and of coupling 0
  function automatic bit counts_in_h0(cq_row_table_t row, int entry);
    return row.entry[entry].valid && (entry < int'(row.count)) &&
        (row.entry[entry].coupling == 0);
  endfunction

  // Variable lane l of block b meets check (l - s) mod CIRC of a row through an entry of shift s
  function automatic check_bits_t h0_column(side_rows_t rows, int unsigned variable);
    check_bits_t column;
    int block;
    int lane;
    int check;
    column = '0;
    block = variable / CIRC;
    lane = variable % CIRC;
    for (int r = 0; r < BLOCK_ROWS; r++) begin
      for (int e = 0; e < LAYER_MAX; e++) begin
        if (counts_in_h0(rows[r], e) && (int'(rows[r].entry[e].col_block) == block)) begin
          check = (lane - int'(rows[r].entry[e].shift) + CIRC) % CIRC;
          column[r*CIRC+check] ^= 1'b1;
        end
      end
    end
    return column;
  endfunction

  function automatic check_bits_t h0_syndrome(side_rows_t rows, var_bits_t faults);
    check_bits_t syndrome;
    syndrome = '0;
    for (int v = 0; v < VARS; v++) begin
      if (faults[v]) syndrome ^= h0_column(rows, v);
    end
    return syndrome;
  endfunction

  function automatic var_bits_t candidate_set(side_rows_t rows, check_bits_t residual,
                                              bit final_round);
    var_bits_t found;
    int block;
    int lane;
    int check;
    found = '0;
    for (int v = 0; v < VARS; v++) begin
      if (final_round && (v >= DATA_VARS)) continue;
      block = v / CIRC;
      lane = v % CIRC;
      for (int r = 0; r < BLOCK_ROWS; r++) begin
        for (int e = 0; e < LAYER_MAX; e++) begin
          if (counts_in_h0(rows[r], e) && (int'(rows[r].entry[e].col_block) == block)) begin
            check = (lane - int'(rows[r].entry[e].shift) + CIRC) % CIRC;
            if (residual[r*CIRC+check]) found[v] = 1'b1;
          end
        end
      end
    end
    return found;
  endfunction

  function automatic int highest_bit(check_bits_t value);
    for (int b = CHECKS - 1; b >= 0; b--) begin
      if (value[b]) return b;
    end
    return -1;
  endfunction

  // Examine the candidates by level and index, keeping a row echelon basis keyed by each
  // vector's highest bit, and stop once the residual lies in the span of the columns taken
  function automatic outcome_t post_reference(side_rows_t rows, check_bits_t residual,
                                     level_list_t level, bit final_round, int unsigned limit);
    outcome_t outcome;
    var_bits_t found;
    int unsigned order[$];
    check_bits_t basis[CHECKS];
    var_bits_t basis_vars[CHECKS];
    bit present[CHECKS];
    check_bits_t vector;
    var_bits_t vars;
    int top;

    outcome.solved = 1'b0;
    outcome.correction = '0;
    outcome.examined = 0;
    found = candidate_set(rows, residual, final_round);
    for (int v = 0; v < VARS; v++) begin
      if (found[v]) order.push_back(v);
    end
    outcome.candidates = order.size();
    order.sort(v) with (level[v] * VARS + v);
    for (int b = 0; b < CHECKS; b++) present[b] = 1'b0;

    foreach (order[n]) begin
      if (outcome.examined == limit) break;
      outcome.examined++;
      vector = h0_column(rows, order[n]);
      vars = '0;
      vars[order[n]] = 1'b1;
      top = highest_bit(vector);
      while ((top >= 0) && present[top]) begin
        vector ^= basis[top];
        vars ^= basis_vars[top];
        top = highest_bit(vector);
      end
      if (top < 0) continue;
      basis[top] = vector;
      basis_vars[top] = vars;
      present[top] = 1'b1;

      // Try the residual against the grown basis
      vector = residual;
      vars = '0;
      top = highest_bit(vector);
      while ((top >= 0) && present[top]) begin
        vector ^= basis[top];
        vars ^= basis_vars[top];
        top = highest_bit(vector);
      end
      if (top < 0) begin
        outcome.solved = 1'b1;
        outcome.correction = vars;
        return outcome;
      end
    end
    return outcome;
  endfunction

  // Cycles from a job to its result: the first fetch, the picks, four pipeline stages, the
  // decision and the correction groups of eight list entries
  function automatic int unsigned expected_latency(outcome_t outcome);
    if (outcome.solved) return outcome.examined + 7 + (outcome.examined - 1) / 8;
    if (outcome.examined == 0) return 2;
    return outcome.examined + 6;
  endfunction

  function automatic void clear_rows(ref side_rows_t rows);
    rows = '0;
  endfunction

  function automatic void add_entry(ref side_rows_t rows, input int row, input int coupling,
                                    input int block, input int shift);
    int index;
    index = int'(rows[row].count);
    if (index >= LAYER_MAX) $fatal(1, "tb_post: row %0d is full", row);
    rows[row].entry[index].valid = 1'b1;
    rows[row].entry[index].coupling = COUPLING_W'(coupling);
    rows[row].entry[index].col_block = CB_W'(block);
    rows[row].entry[index].shift = SHIFT_W'(shift % CIRC);
    rows[row].count = COUNT_W'(index + 1);
  endfunction

  // Random legal rows: H0 entries of a row in distinct column blocks, the other couplings
  // anywhere, entries past the count left with random contents
  function automatic side_rows_t random_rows(int unsigned h0_percent);
    side_rows_t rows;
    bit used_h0[COL_BLOCKS];
    int unsigned total;
    int unsigned data_entries;
    int unsigned meas_entries;
    int unsigned wanted;
    int block;
    int coupling;
    int tries;

    rows = '0;
    total = 0;
    for (int r = 0; r < BLOCK_ROWS; r++) begin
      foreach (used_h0[b]) used_h0[b] = 1'b0;
      data_entries = 0;
      meas_entries = 0;
      wanted = $urandom_range(LAYER_MAX, 1);
      for (int e = 0; e < LAYER_MAX; e++) begin
        rows[r].entry[e] = cq_circ_entry_t'($urandom);
      end
      rows[r].count = '0;
      tries = 0;
      while ((int'(rows[r].count) < int'(wanted)) && (total < SIDE_CIRC_MAX) && (tries < 100)) begin
        tries++;
        coupling = ($urandom_range(99, 0) < h0_percent) ? 0 : $urandom_range(COUPLING, 1);
        block = $urandom_range(COL_BLOCKS - 1, 0);
        if ((block < DATA_BLOCKS) && (data_entries == ROW_DATA_MAX)) continue;
        if ((block >= DATA_BLOCKS) && (meas_entries == ROW_MEAS_MAX)) continue;
        if ((coupling == 0) && used_h0[block]) continue;
        if (coupling == 0) used_h0[block] = 1'b1;
        if (block < DATA_BLOCKS) data_entries++;
        else meas_entries++;
        add_entry(rows, r, coupling, block, $urandom_range(CIRC - 1, 0));
        total++;
      end
    end
    return rows;
  endfunction

endpackage
