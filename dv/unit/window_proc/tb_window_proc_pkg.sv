// Window processor testbench classes

package tb_window_proc_pkg;

  import cq_pkg::*;

  // Clamp to the symmetric range of a signed width
  function automatic int saturate(input int value, input int width);
    int limit;
    limit = (1 << (width - 1)) - 1;
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic int signed_field(input int unsigned bits, input int width);
    int value;
    value = int'(bits & ((1 << width) - 1));
    if (value >= (1 << (width - 1))) value -= (1 << width);
    return value;
  endfunction

  // Message of one edge from a compressed check message
  function automatic int edge_value(input cq_cmsg_t message, input int entry);
    int magnitude;
    magnitude = (entry == int'(message.index)) ? int'(message.min2) : int'(message.min1);
    return (message.parity ^ message.signs[entry]) ? -magnitude : magnitude;
  endfunction

  // Contents of every bank the processors can touch
  class cq_window_state;
    int              post     [NUM_SIDES][WINDOW][COL_BLOCKS] [CIRC];
    int              chan     [NUM_SIDES][WINDOW][COL_BLOCKS] [CIRC];
    cq_block_state_e state    [NUM_SIDES][WINDOW][COL_BLOCKS];
    cq_cmsg_t        message  [NUM_SIDES][WINDOW][BLOCK_ROWS] [CIRC];
    bit              row_fresh[NUM_SIDES][WINDOW][BLOCK_ROWS];
    bit              syndrome [NUM_SIDES][WINDOW][BLOCK_ROWS] [CIRC];
    int              bin      [NUM_SIDES][WINDOW][MEAS_VARS];

    function void copy(cq_window_state other);
      post = other.post;
      chan = other.chan;
      state = other.state;
      message = other.message;
      row_fresh = other.row_fresh;
      syndrome = other.syndrome;
      bin = other.bin;
    endfunction

    // Fill with random contents, with a share of values at the limits
    function void randomize_contents(int extreme_percent);
      for (int s = 0; s < NUM_SIDES; s++) begin
        for (int w = 0; w < WINDOW; w++) begin
          for (int c = 0; c < COL_BLOCKS; c++) begin
            state[s][w][c] = cq_block_state_e'($urandom_range(2, 0));
            for (int v = 0; v < CIRC; v++) begin
              post[s][w][c][v] = random_value(POST_MAX, extreme_percent);
              chan[s][w][c][v] = random_value(PRIOR_MAX, extreme_percent);
            end
          end
          for (int b = 0; b < BLOCK_ROWS; b++) begin
            row_fresh[s][w][b] = ($urandom_range(3, 0) == 0);
            for (int k = 0; k < CIRC; k++) begin
              message[s][w][b][k].min1 = MAG_W'(random_magnitude(extreme_percent));
              message[s][w][b][k].min2 = MAG_W'(random_magnitude(extreme_percent));
              message[s][w][b][k].index = ENTRY_W'($urandom_range(LAYER_MAX - 1, 0));
              message[s][w][b][k].signs = LAYER_MAX'($urandom());
              message[s][w][b][k].parity = 1'($urandom());
              syndrome[s][w][b][k] = 1'($urandom());
            end
          end
        end
      end
    endfunction

    static function int random_value(int limit, int extreme_percent);
      if (int'($urandom_range(99, 0)) < extreme_percent) begin
        return ($urandom_range(1, 0) == 1) ? limit : -limit;
      end
      return int'($urandom_range(2 * limit, 0)) - limit;
    endfunction

    static function int random_magnitude(int extreme_percent);
      if (int'($urandom_range(99, 0)) < extreme_percent) return MAG_MAX;
      return int'($urandom_range(MAG_MAX, 0));
    endfunction

    // Enter a new round into a window slot
    function void shift_in(int slot, bit [NUM_SIDES-1:0][CHECKS-1:0] events);
      for (int s = 0; s < NUM_SIDES; s++) begin
        for (int w = 0; w < WINDOW; w++) begin
          for (int c = 0; c < COL_BLOCKS; c++) begin
            if (w == slot) state[s][w][c] = BLOCK_FRESH;
            else if (state[s][w][c] == BLOCK_CURRENT) state[s][w][c] = BLOCK_STALE;
          end
        end
        for (int b = 0; b < BLOCK_ROWS; b++) begin
          row_fresh[s][slot][b] = 1'b1;
          for (int k = 0; k < CIRC; k++) syndrome[s][slot][b][k] = events[s][b*CIRC+k];
        end
      end
    endfunction

    // Count differences against another state and print the first few
    function int compare(cq_window_state expected, string label);
      int errors;
      errors = 0;
      for (int s = 0; s < NUM_SIDES; s++) begin
        for (int w = 0; w < WINDOW; w++) begin
          for (int c = 0; c < COL_BLOCKS; c++) begin
            if (state[s][w][c] != expected.state[s][w][c]) begin
              report(errors, $sformatf(
                     "%s state side %0d slot %0d block %0d: %s, expected %s",
                     label,
                     s,
                     w,
                     c,
                     state[s][w][c].name(),
                     expected.state[s][w][c].name()
                     ));
            end
            for (int v = 0; v < CIRC; v++) begin
              if (post[s][w][c][v] != expected.post[s][w][c][v]) begin
                report(errors, $sformatf(
                       "%s P side %0d slot %0d block %0d var %0d: %0d, expected %0d",
                       label,
                       s,
                       w,
                       c,
                       v,
                       post[s][w][c][v],
                       expected.post[s][w][c][v]
                       ));
              end
              if (chan[s][w][c][v] != expected.chan[s][w][c][v]) begin
                report(errors, $sformatf(
                       "%s L side %0d slot %0d block %0d var %0d: %0d, expected %0d",
                       label,
                       s,
                       w,
                       c,
                       v,
                       chan[s][w][c][v],
                       expected.chan[s][w][c][v]
                       ));
              end
            end
          end
          for (int b = 0; b < BLOCK_ROWS; b++) begin
            if (row_fresh[s][w][b] != expected.row_fresh[s][w][b]) begin
              report(errors, $sformatf(
                     "%s row FRESH side %0d slot %0d row %0d: %0d, expected %0d",
                     label,
                     s,
                     w,
                     b,
                     row_fresh[s][w][b],
                     expected.row_fresh[s][w][b]
                     ));
            end
            for (int k = 0; k < CIRC; k++) begin
              if (message[s][w][b][k] != expected.message[s][w][b][k]) begin
                report(errors, $sformatf(
                       "%s message side %0d slot %0d row %0d check %0d: %h, expected %h",
                       label,
                       s,
                       w,
                       b,
                       k,
                       message[s][w][b][k],
                       expected.message[s][w][b][k]
                       ));
              end
            end
          end
        end
      end
      return errors;
    endfunction

    static function void report(ref int errors, input string text);
      if (errors < 400) $display("  mismatch: %s", text);
      errors++;
    endfunction
  endclass

  // Layer-level reference model of one phase, run sequentially
  // One expected write of a processor
  typedef struct {
    bit    message;
    int    side;
    int    slot;
    int    index;
    int    value[CIRC];
    string text;
  } cq_expected_write_t;

  class cq_proc_model;
    cq_window_state     state;
    cq_expected_write_t writes     [NUM_PROC][$];
    cq_cfg_active_t     cfg;
    int                 layers_run;
    int                 edges_run;

    function new(cq_window_state state);
      this.state = state;
    endfunction

    // Live-edge rule
    function bit edge_live(cq_window_t window, int position, int coupling, int col_block);
      int target;
      target = position + coupling;
      if (coupling > COUPLING || target > WINDOW - 1) return 1'b0;
      if (!window[position].valid || !window[target].valid) return 1'b0;
      for (int p = position; p < target; p++) begin
        if (window[p].first_round) return 1'b0;
      end
      if (window[target].final_round && col_block >= DATA_BLOCKS) return 1'b0;
      return 1'b1;
    endfunction

    // First read handling of a column block. A measurement block of a soft round starts from
    // the soft prior of each variable's bin and is never refreshed.
    function void read_block(int side, int slot, int col_block, int position, bit soft_round,
                             ref int value[CIRC]);
      int prior;
      int strength;
      bit soft_block;
      prior = signed_field(32'(cfg.prior_value[side][cfg.prior_class[col_block]]), PRIOR_W);
      strength = signed_field(32'(cfg.strength[position]), STRENGTH_W);
      soft_block = soft_round && (col_block >= DATA_BLOCKS);
      for (int v = 0; v < CIRC; v++) begin
        int p;
        int l;
        p = state.post[side][slot][col_block][v];
        l = state.chan[side][slot][col_block][v];
        if (soft_block) begin
          prior = signed_field(
              32'(cfg.soft_prior[side][state.bin[side][slot][(col_block-DATA_BLOCKS)*CIRC+v]]),
              PRIOR_W);
        end
        case (state.state[side][slot][col_block])
          BLOCK_FRESH: begin
            state.chan[side][slot][col_block][v] = prior;
            value[v] = prior;
          end
          BLOCK_STALE: begin
            if (soft_block) begin
              value[v] = p;
            end else begin
              int clipped;
              int chan_new;
              clipped = saturate(p, PRIOR_W);
              chan_new =
                  saturate(prior + ((strength * (clipped - prior)) >>> STRENGTH_SHIFT), PRIOR_W);
              state.chan[side][slot][col_block][v] = chan_new;
              value[v] = saturate(p - l + chan_new, POST_W);
            end
          end
          default: value[v] = p;
        endcase
      end
      state.state[side][slot][col_block] = BLOCK_CURRENT;
    endfunction

    function void run_layer(int proc, int side, int position, int row, bit descending,
                            bit shared[LAYER_MAX], cq_window_t window);
      cq_row_table_t table_row;
      int            order      [$];
      bit            live       [LAYER_MAX];
      int            v2c        [LAYER_MAX] [CIRC];
      int            check_slot;
      cq_cmsg_t      accumulator[     CIRC];
      bit            parity     [     CIRC];
      bit            any;
      table_row = cfg.row[side][row];
      any = 1'b0;
      for (int j = 0; j < LAYER_MAX; j++) begin
        live[j] = (j < int'(table_row.count)) &&
            edge_live(window, position, int'(table_row.entry[j].coupling),
                      int'(table_row.entry[j].col_block));
        any |= live[j];
      end
      if (!any) return;
      layers_run++;
      check_slot = int'(window[position].slot);

      // Read the entries in table order and run the check node
      for (int k = 0; k < CIRC; k++) begin
        accumulator[k] = '0;
        accumulator[k].min1 = MAG_W'(MAG_MAX);
        accumulator[k].min2 = MAG_W'(MAG_MAX);
        parity[k] = 1'b0;
      end
      for (int j = 0; j < LAYER_MAX; j++) begin
        int target;
        int variable_slot;
        int value[CIRC];
        if (!live[j]) continue;
        edges_run++;
        target = position + int'(table_row.entry[j].coupling);
        variable_slot = int'(window[target].slot);
        read_block(side, variable_slot, int'(table_row.entry[j].col_block), target,
                   window[target].soft_round, value);
        for (int k = 0; k < CIRC; k++) begin
          int lane_value;
          int old_message;
          int magnitude;
          lane_value = value[(k+int'(table_row.entry[j].shift))%CIRC];
          old_message = state.row_fresh[side][check_slot][row] ? 0 :
              edge_value(state.message[side][check_slot][row][k], j);
          v2c[j][k] = saturate(lane_value - old_message, POST_W);
          magnitude = (v2c[j][k] < 0) ? -v2c[j][k] : v2c[j][k];
          if (magnitude > MAG_MAX) magnitude = MAG_MAX;
          if (magnitude < int'(accumulator[k].min1)) begin
            accumulator[k].min2  = accumulator[k].min1;
            accumulator[k].min1  = MAG_W'(magnitude);
            accumulator[k].index = ENTRY_W'(j);
          end else if (magnitude < int'(accumulator[k].min2)) begin
            accumulator[k].min2 = MAG_W'(magnitude);
          end
          accumulator[k].signs[j] = (v2c[j][k] < 0);
          parity[k] ^= (v2c[j][k] < 0);
        end
      end

      // Normalize and store the message
      for (int k = 0; k < CIRC; k++) begin
        int scaled1;
        int scaled2;
        scaled1 = (int'(accumulator[k].min1) * int'(cfg.norm)) >> NORM_SHIFT;
        scaled2 = (int'(accumulator[k].min2) * int'(cfg.norm)) >> NORM_SHIFT;
        accumulator[k].min1 = MAG_W'((scaled1 > MAG_MAX) ? MAG_MAX : scaled1);
        accumulator[k].min2 = MAG_W'((scaled2 > MAG_MAX) ? MAG_MAX : scaled2);
        accumulator[k].parity = parity[k] ^ state.syndrome[side][check_slot][row][k];
        state.message[side][check_slot][row][k] = accumulator[k];
      end
      begin
        cq_expected_write_t write;
        write.message = 1'b1;
        write.side = side;
        write.slot = check_slot;
        write.index = row;
        for (int k = 0; k < CIRC; k++) write.value[k] = int'(accumulator[k]);
        write.text = $sformatf("layer position %0d row %0d", position, row);
        writes[proc].push_back(write);
      end
      state.row_fresh[side][check_slot][row] = 1'b0;

      // Write back the words of the next layer first, then by coupling, falling when the next
      // layer sits higher, then by column block
      for (int j = 0; j < LAYER_MAX; j++) begin
        if (live[j]) order.push_back(j);
      end
      order.sort() with ((((shared[item] ? 0 : COUPLING + 1) +
                           (descending ? COUPLING - int'(table_row.entry[item].coupling) :
                            int'(table_row.entry[item].coupling))) * COL_BLOCKS +
                          int'(table_row.entry[item].col_block)) * LAYER_MAX + item);
      foreach (order[m]) begin
        int j;
        int target;
        int variable_slot;
        int col_block;
        j = order[m];
        target = position + int'(table_row.entry[j].coupling);
        variable_slot = int'(window[target].slot);
        col_block = int'(table_row.entry[j].col_block);
        for (int k = 0; k < CIRC; k++) begin
          state.post[side][variable_slot][col_block][(k+int'(table_row.entry[j].shift))%CIRC] =
              saturate(v2c[j][k] + edge_value(accumulator[k], j), POST_W);
        end
        begin
          cq_expected_write_t write;
          write.message = 1'b0;
          write.side = side;
          write.slot = variable_slot;
          write.index = col_block;
          for (int v = 0; v < CIRC; v++)
          write.value[v] = state.post[side][variable_slot][col_block][v];
          write.text = $sformatf("layer position %0d row %0d entry %0d", position, row, j);
          writes[proc].push_back(write);
        end
      end
    endfunction

    function void run_phase(int proc, cq_phase_e phase, cq_window_t window);
      int side;
      side = int'(proc_side(proc, phase));
      for (int row = 0; row < BLOCK_ROWS; row++) begin
        for (int step = 0; step < SPAN; step++) begin
          bit descending;
          bit shared[LAYER_MAX];
          int next_row;
          int next_offset;
          int offset;
          descending = (phase_offset(phase, (step + 1) % SPAN) > phase_offset(phase, step));

          // Find the words that the next layer in walk order also reads, live or not
          offset = int'(phase_offset(phase, step));
          next_row = (step == SPAN - 1) ? row + 1 : row;
          next_offset = int'(phase_offset(phase, (step + 1) % SPAN));
          for (int j = 0; j < LAYER_MAX; j++) begin
            shared[j] = 1'b0;
            if (next_row >= BLOCK_ROWS) continue;
            for (int i = 0; i < int'(cfg.row[side][next_row].count); i++) begin
              if ((next_offset + int'(cfg.row[side][next_row].entry[i].coupling) ==
                   offset + int'(cfg.row[side][row].entry[j].coupling)) &&
                  (cfg.row[side][next_row].entry[i].col_block ==
                   cfg.row[side][row].entry[j].col_block)) begin
                shared[j] = 1'b1;
              end
            end
          end
          run_layer(proc, side, SPAN * proc + offset, row, descending, shared, window);
        end
      end
    endfunction
  endclass

  // Table and settings generator
  class cq_table_gen;
    // Largest coupling index that fill_side draws, 2 for a memory-2 table
    static int coupling_limit = COUPLING;

    // Fill one side with rows of the given sizes, sorted or shuffled
    static function void fill_side(ref cq_cfg_active_t cfg, input int side, input int sizes[],
                                   input bit sorted, input int column_pool);
      for (int row = 0; row < BLOCK_ROWS; row++) begin
        int count;
        int keys  [$];
        cfg.row[side][row] = '0;
        count = (row < sizes.size()) ? sizes[row] : 0;
        while (keys.size() < count) begin
          int key;
          key = int'($urandom_range(coupling_limit, 0)) * COL_BLOCKS +
              int'($urandom_range(column_pool - 1, 0));
          if (!(key inside {keys})) keys.push_back(key);
        end
        if (sorted) keys.sort();
        else keys.shuffle();
        for (int j = 0; j < count; j++) begin
          cfg.row[side][row].entry[j].valid = 1'b1;
          cfg.row[side][row].entry[j].coupling = COUPLING_W'(keys[j] / COL_BLOCKS);
          cfg.row[side][row].entry[j].col_block = CB_W'(keys[j] % COL_BLOCKS);
          cfg.row[side][row].entry[j].shift = SHIFT_W'($urandom_range(CIRC - 1, 0));
        end
        cfg.row[side][row].count = COUNT_W'(count);
      end
    endfunction

    static function void set_entry(ref cq_cfg_active_t cfg, input int side, input int row,
                                   input int j, input int coupling, input int col_block,
                                   input int shift);
      cfg.row[side][row].entry[j].valid = 1'b1;
      cfg.row[side][row].entry[j].coupling = COUPLING_W'(coupling);
      cfg.row[side][row].entry[j].col_block = CB_W'(col_block);
      cfg.row[side][row].entry[j].shift = SHIFT_W'(shift);
      if (j + 1 > int'(cfg.row[side][row].count)) cfg.row[side][row].count = COUNT_W'(j + 1);
    endfunction

    static function void random_settings(ref cq_cfg_active_t cfg, input int norm);
      for (int s = 0; s < NUM_SIDES; s++) begin
        for (int c = 0; c < PRIOR_CLASSES; c++) begin
          cfg.prior_value[s][c] = PRIOR_W'($urandom_range(2 * PRIOR_MAX, 0) - PRIOR_MAX);
        end
      end
      for (int c = 0; c < COL_BLOCKS; c++) cfg.prior_class[c] = CLASS_W'($urandom());
      for (int e = 0; e < STRENGTH_ENTRIES; e++) cfg.strength[e] = STRENGTH_W'($urandom());
      cfg.norm = NORM_W'(norm);
      cfg.code_dim = '0;
    endfunction
  endclass

endpackage
