// Window processor unit testbench

module tb_window_proc;

  import cq_pkg::*;
  import tb_window_proc_pkg::*;

  // Test the two oldest processors, and processor 0 beside them, because only it builds the soft
  // prior path
  localparam int unsigned FIRST_PROC = NUM_PROC - 2;
  localparam int unsigned PORTS = (FIRST_PROC > 0) ? 3 : 2;
  localparam int unsigned PHASE_TIMEOUT = 20000;

  typedef int int_array_t[];

  logic clk;
  logic rst_n;
  cq_cfg_active_t cfg;
  cq_seq_proc_t ctrl;
  logic [NUM_SIDES-1:0][WINDOW-1:0] fold_hold;
  int hold_release[NUM_SIDES][WINDOW];
  int hold_percent;
  int held_finishes;

  cq_proc_status_t [PORTS-1:0] status;
  cq_var_read_req_t [PORTS-1:0] var_req;
  logic [PORTS-1:0][NUM_BANKS-1:0] read_banks;
  logic [PORTS-1:0] var_ready;
  cq_var_read_data_t [PORTS-1:0] var_data;
  cq_prior_t [PORTS-1:0] prior;
  cq_chan_word_t [PORTS-1:0] soft_prior;
  cq_chan_write_t [PORTS-1:0] chan_write;
  cq_post_write_t [PORTS-1:0] post_write;
  cq_row_req_t [PORTS-1:0] cmsg_req;
  cq_cmsg_read_data_t [PORTS-1:0] cmsg_data;
  cq_cmsg_write_t [PORTS-1:0] cmsg_write;
  cq_row_req_t [PORTS-1:0] syn_req;
  logic [PORTS-1:0][CIRC-1:0] syn_data;

  cq_window_state store;
  cq_window_state expected;
  cq_proc_model model;
  bit pending[NUM_SIDES][WINDOW][COL_BLOCKS];
  int stall_percent;
  int cycle;
  int issued_count[PORTS];
  int drained_count[PORTS];
  int issued_cycle[PORTS];
  int drained_cycle[PORTS];
  int reads[PORTS];
  int scoreboard_stalls;
  int store_errors;
  int write_errors;
  int phases_started;
  int failures;
  int arrival;
  int soft_percent;
  int soft_reads[cq_block_state_e];
  cq_window_t window;
  logic [PORTS-1:0] finishes;

  // Processor index of a port
  function automatic int proc_of(input int port);
    return (port < 2) ? int'(FIRST_PROC) + port : 0;
  endfunction

  // Processors under test
  for (genvar i = 0; i < PORTS; i++) begin : g_proc
    cq_window_proc #(
        .PROC_INDEX(proc_of(i))
    ) u_proc (
        .clk                  (clk),
        .rst_n                (rst_n),
        .cfg_proc_active      (cfg),
        .seq_proc_ctrl        (ctrl),
        .proc_seq_status      (status[i]),
        .commit_proc_fold_hold(fold_hold),
        .commit_proc_post_hold('0),
        .proc_store_read_banks(read_banks[i]),
        .proc_store_var_req   (var_req[i]),
        .store_proc_var_ready (var_ready[i]),
        .store_proc_var_data  (var_data[i]),
        .prior_proc_value     (prior[i]),
        .bin_proc_prior       (soft_prior[i]),
        .proc_store_chan_write(chan_write[i]),
        .proc_store_post_write(post_write[i]),
        .proc_store_cmsg_req  (cmsg_req[i]),
        .store_proc_cmsg_data (cmsg_data[i]),
        .proc_store_cmsg_write(cmsg_write[i]),
        .proc_store_syn_req   (syn_req[i]),
        .store_proc_syn_data  (syn_data[i])
    );

    assign finishes[i] = u_proc.read_check_finish.valid;
  end

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Answer the requests of the coming edge, after the processors have settled. The row reads
  // go first because a write-back that finalizes a layer depends on the syndrome read.
  always @(negedge clk) begin
    for (int i = 0; i < PORTS; i++) begin
      int side;
      int slot;
      int row;
      side = int'(cmsg_req[i].bank.side);
      slot = int'(cmsg_req[i].bank.slot);
      row = int'(cmsg_req[i].row);
      cmsg_data[i] = '0;
      if (slot < WINDOW && row < BLOCK_ROWS) begin
        cmsg_data[i].fresh = store.row_fresh[side][slot][row];
        for (int k = 0; k < CIRC; k++) cmsg_data[i].word[k] = store.message[side][slot][row][k];
      end
      side = int'(syn_req[i].bank.side);
      slot = int'(syn_req[i].bank.slot);
      row = int'(syn_req[i].row);
      syn_data[i] = '0;
      if (slot < WINDOW && row < BLOCK_ROWS) begin
        for (int k = 0; k < CIRC; k++) syn_data[i][k] = store.syndrome[side][slot][row][k];
      end
    end
    #1;
    for (int i = 0; i < PORTS; i++) begin
      int side;
      int slot;
      int block;
      side = int'(var_req[i].bank.side);
      slot = int'(var_req[i].bank.slot);
      block = int'(var_req[i].col_block);
      var_data[i] = '0;
      prior[i] = '0;
      soft_prior[i] = '0;
      var_ready[i] = 1'b0;
      if (slot < WINDOW && block < COL_BLOCKS) begin
        var_ready[i] = (int'($urandom_range(99, 0)) >= stall_percent) &&
            !pending[side][slot][block];
        if (var_req[i].valid && pending[side][slot][block]) begin
          scoreboard_stalls++;
        end
        var_data[i].state = store.state[side][slot][block];
        for (int v = 0; v < CIRC; v++) begin
          var_data[i].post[v] = POST_W'(store.post[side][slot][block][v]);
          var_data[i].chan[v] = PRIOR_W'(store.chan[side][slot][block][v]);
        end
        prior[i] = cq_prior_t'(cfg.prior_value[side][cfg.prior_class[block]]);
        if (slot_soft(slot) && block >= DATA_BLOCKS) begin
          for (int v = 0; v < CIRC; v++) begin
            int bin;
            bin = store.bin[side][slot][(block-DATA_BLOCKS)*CIRC+v];
            soft_prior[i][v] = cfg.soft_prior[side][bin];
          end
        end
      end
    end
  end

  // Release random fold holds when their time comes
  always @(posedge clk) begin
    #1;
    for (int s = 0; s < NUM_SIDES; s++) begin
      for (int w = 0; w < WINDOW; w++) begin
        if (fold_hold[s][w] && hold_release[s][w] > 0 && cycle >= hold_release[s][w]) begin
          fold_hold[s][w] = 1'b0;
          hold_release[s][w] = 0;
        end
      end
    end
  end

  // Apply writes and accepted reads at the edge
  always @(posedge clk) begin
    if (!rst_n) begin
      pending = '{default: 1'b0};
    end else begin
      cycle++;
      held_finishes += int'($countones(finishes));
      for (int i = 0; i < PORTS; i++) begin
        if (post_write[i].valid) begin
          int side;
          int slot;
          int block;
          side  = int'(post_write[i].bank.side);
          slot  = int'(post_write[i].bank.slot);
          block = int'(post_write[i].col_block);
          if (!pending[side][slot][block]) begin
            $display("  store: write-back to side %0d slot %0d block %0d without a read", side,
                     slot, block);
            store_errors++;
          end
          for (int w = 0; w < i; w++) begin
            if (post_write[w].valid && post_write[w].bank == post_write[i].bank &&
                post_write[w].col_block == post_write[i].col_block) begin
              $display("  store: two write-backs to one word in a cycle");
              store_errors++;
            end
          end
          pending[side][slot][block] = 1'b0;
          for (int v = 0; v < CIRC; v++) begin
            store.post[side][slot][block][v] = signed_field(32'(post_write[i].post[v]), POST_W);
          end
        end
        if (chan_write[i].valid) begin
          int side;
          int slot;
          int block;
          side  = int'(chan_write[i].bank.side);
          slot  = int'(chan_write[i].bank.slot);
          block = int'(chan_write[i].col_block);
          for (int v = 0; v < CIRC; v++) begin
            store.chan[side][slot][block][v] = signed_field(32'(chan_write[i].chan[v]), PRIOR_W);
          end
        end
        if (cmsg_write[i].valid) begin
          int side;
          int slot;
          int row;
          side = int'(cmsg_write[i].bank.side);
          slot = int'(cmsg_write[i].bank.slot);
          row = int'(cmsg_write[i].row);
          store.row_fresh[side][slot][row] = 1'b0;
          for (int k = 0; k < CIRC; k++) store.message[side][slot][row][k] = cmsg_write[i].word[k];
        end
      end
      for (int i = 0; i < PORTS; i++) begin
        if (var_req[i].valid && var_ready[i]) begin
          if (slot_soft(int'(var_req[i].bank.slot)) &&
              int'(var_req[i].col_block) >= DATA_BLOCKS) begin
            soft_reads[var_data[i].state]++;
          end
          pending[var_req[i].bank.side][var_req[i].bank.slot][var_req[i].col_block] = 1'b1;
          store.state[var_req[i].bank.side][var_req[i].bank.slot][var_req[i].col_block] =
              BLOCK_CURRENT;
          reads[i]++;
        end
        if (status[i].issued) begin
          issued_count[i]++;
          issued_cycle[i] = cycle;
        end
        if (status[i].drained) begin
          drained_count[i]++;
          drained_cycle[i] = cycle;
        end
      end
    end
  end

  // Compare every write with the model's, in order per processor
  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < PORTS; i++) begin
        for (int kind = 0; kind < 2; kind++) begin
          bit valid;
          valid = (kind == 0) ? cmsg_write[i].valid : post_write[i].valid;
          if (valid) begin
            cq_expected_write_t write;
            int index;
            bit match;
            index = -1;
            for (int n = 0; n < model.writes[proc_of(i)].size(); n++) begin
              if (index < 0 && model.writes[proc_of(i)][n].message == (kind == 0)) index = n;
            end
            if (index < 0) begin
              $display("  processor %0d: unexpected write at cycle %0d", proc_of(i), cycle);
              store_errors++;
            end else begin
              write = model.writes[proc_of(i)][index];
              model.writes[proc_of(i)].delete(index);
              match = 1'b1;
              if (kind == 0) begin
                match = (int'(cmsg_write[i].bank.side) == write.side) &&
                    (int'(cmsg_write[i].bank.slot) == write.slot) &&
                    (int'(cmsg_write[i].row) == write.index);
                for (int k = 0; k < CIRC; k++) begin
                  if (int'(cmsg_write[i].word[k]) != write.value[k]) match = 1'b0;
                end
              end else begin
                match = (int'(post_write[i].bank.side) == write.side) &&
                    (int'(post_write[i].bank.slot) == write.slot) &&
                    (int'(post_write[i].col_block) == write.index);
                for (int v = 0; v < CIRC; v++) begin
                  if (signed_field(32'(post_write[i].post[v]), POST_W) != write.value[v])
                    match = 1'b0;
                end
              end
              if (!match && write_errors < 5) begin
                $display("  processor %0d cycle %0d: %s write differs from the model (%s)",
                         proc_of(i), cycle, (kind == 0) ? "message" : "posterior", write.text);
              end
              if (!match) write_errors++;
            end
          end
        end
      end
    end
  end

  // Soft flag of the round in a slot, as the bin buffer sees it
  function automatic bit slot_soft(input int slot);
    for (int p = 0; p < WINDOW; p++) begin
      if (ctrl.window[p].valid && int'(ctrl.window[p].slot) == slot) begin
        return ctrl.window[p].soft_round;
      end
    end
    return 1'b0;
  endfunction

  // Give a slot new random bins in both stores
  task automatic random_bins(input int slot);
    for (int s = 0; s < NUM_SIDES; s++) begin
      for (int n = 0; n < MEAS_VARS; n++) begin
        store.bin[s][slot][n] = int'($urandom_range(SOFT_BINS - 1, 0));
        expected.bin[s][slot][n] = store.bin[s][slot][n];
      end
    end
  endtask

  // Wait until every processor has reached the given counts
  task automatic wait_for(input int issued_target, input int drained_target, input string what);
    int waited;
    bit reached;
    waited = 0;
    reached = 1'b0;
    while (!reached) begin
      reached = 1'b1;
      for (int i = 0; i < PORTS; i++) begin
        if (issued_count[i] < issued_target || drained_count[i] < drained_target) reached = 1'b0;
      end
      if (reached) break;
      @(posedge clk);
      waited++;
      if (waited > PHASE_TIMEOUT) begin
        $display("  timeout waiting for %s (issued %0d %0d, drained %0d %0d)", what,
                 issued_count[0], issued_count[1], drained_count[0], drained_count[1]);
        failures++;
        $display("TEST FAILED");
        $finish;
      end
    end
  endtask

  // Start a phase once the barrier allows it, and run the model on it
  task automatic start_phase(input cq_phase_e phase, output int start_cycle);
    wait_for(phases_started, (phases_started > 0) ? phases_started - 1 : 0, "phase barrier");
    @(posedge clk);
    #1;
    ctrl.start  = 1'b1;
    ctrl.phase  = phase;
    ctrl.window = window;
    start_cycle = cycle;
    if (phase == PHASE_A && hold_percent > 0) raise_holds();
    @(posedge clk);
    #1;
    ctrl.start = 1'b0;
    phases_started++;
    for (int i = 0; i < PORTS; i++) model.run_phase(proc_of(i), phase, window);
  endtask

  // Raise fold holds on random banks, as a shift does, each released after a random time
  task automatic raise_holds();
    for (int s = 0; s < NUM_SIDES; s++) begin
      for (int w = 0; w < WINDOW; w++) begin
        if (!fold_hold[s][w] && int'($urandom_range(99, 0)) < hold_percent) begin
          fold_hold[s][w] = 1'b1;
          hold_release[s][w] = cycle + 1 + int'($urandom_range(120, 0));
        end
      end
    end
  endtask

  task automatic drain_all();
    wait_for(phases_started, phases_started, "drain");
    repeat (4) @(posedge clk);
  endtask

  // Start both stores from the same contents
  task automatic load_state(input int extreme_percent);
    store.randomize_contents(extreme_percent);
    expected.copy(store);
    model.cfg = cfg;
  endtask

  task automatic check_state(input string label);
    int errors;
    errors = store.compare(expected, label);
    errors += store_errors + write_errors;
    store_errors = 0;
    write_errors = 0;
    if (errors != 0) begin
      $display("%s: %0d mismatches", label, errors);
      failures++;
    end else begin
      $display("%s: banks and messages match the model (%0d layers, %0d edges)", label,
               model.layers_run, model.edges_run);
    end
    model.layers_run = 0;
    model.edges_run  = 0;
  endtask

  // Window with every position valid and slots from the arrival count
  function automatic cq_window_t full_window(input int newest);
    cq_window_t result;
    result = '0;
    for (int p = 0; p < WINDOW; p++) begin
      result[p].valid = 1'b1;
      result[p].slot  = SLOT_W'((newest - p + 4 * WINDOW) % WINDOW);
    end
    return result;
  endfunction

  // Shift a new round in, as the sequencer and store do
  task automatic shift_round(input bit valid, input bit first, input bit final_round);
    bit [NUM_SIDES-1:0][CHECKS-1:0] events;
    arrival++;
    for (int p = WINDOW - 1; p > 0; p--) window[p] = window[p-1];
    window[0] = '0;
    window[0].valid = valid;
    window[0].first_round = first;
    window[0].final_round = final_round;
    window[0].slot = SLOT_W'(arrival % WINDOW);
    if (soft_percent > 0) begin
      window[0].soft_round = valid && (int'($urandom_range(99, 0)) < soft_percent);
      random_bins(arrival % WINDOW);
    end
    for (int s = 0; s < NUM_SIDES; s++) events[s] = CHECKS'({$urandom(), $urandom(), $urandom()});
    store.shift_in(arrival % WINDOW, events);
    expected.shift_in(arrival % WINDOW, events);
  endtask

  // Run slots of phase A and phase B, each after a shift
  task automatic run_slots(input int slots, input int shift_percent_final, input string label);
    int start_cycle;
    for (int s = 0; s < slots; s++) begin
      if (s > 0) begin
        wait_for(phases_started, phases_started - 1, "shift barrier");
        shift_round(($urandom_range(9, 0) != 0), ($urandom_range(7, 0) == 0), (int'($urandom_range(
                    99, 0)) < shift_percent_final));
      end
      start_phase(PHASE_A, start_cycle);
      start_phase(PHASE_B, start_cycle);
    end
    drain_all();
    check_state(label);
  endtask

  // Row sizes of the largest configuration
  function automatic int_array_t largest_sizes();
    int_array_t sizes;
    int left;
    sizes = new[BLOCK_ROWS];
    left  = SIDE_CIRC_MAX;
    for (int row = 0; row < BLOCK_ROWS; row++) begin
      sizes[row] = (left > LAYER_MAX) ? LAYER_MAX : left;
      left -= sizes[row];
    end
    return sizes;
  endfunction

  // Case: one live layer
  task automatic case_single_layer();
    int start_cycle;
    cfg = '0;
    cq_table_gen::random_settings(cfg, 6);
    for (int s = 0; s < NUM_SIDES; s++) begin
      cq_table_gen::set_entry(cfg, s, 0, 0, 0, 3 % COL_BLOCKS, 5 % CIRC);
      cq_table_gen::set_entry(cfg, s, 0, 1, 1, 4 % COL_BLOCKS, 9 % CIRC);
    end
    window = '0;
    window[SPAN*FIRST_PROC+1].valid = 1'b1;
    window[SPAN*FIRST_PROC+1].slot = SLOT_W'(2);
    load_state(0);
    start_phase(PHASE_A, start_cycle);
    start_phase(PHASE_B, start_cycle);
    drain_all();
    check_state("single layer");
  endtask

  // Case: consecutive layers on the same columns, favourable and unfavourable order
  task automatic case_shared_columns(input bit reverse);
    int sizes[] = new[BLOCK_ROWS];
    foreach (sizes[row]) sizes[row] = (LAYER_MAX < 6) ? LAYER_MAX : 6;
    cfg = '0;
    cq_table_gen::random_settings(cfg, 7);
    for (int s = 0; s < NUM_SIDES; s++) begin
      cq_table_gen::fill_side(cfg, s, sizes, 1'b1, 2);
      if (reverse) begin
        for (int row = 0; row < BLOCK_ROWS; row++) begin
          cq_row_table_t original;
          original = cfg.row[s][row];
          for (int j = 0; j < int'(original.count); j++) begin
            cfg.row[s][row].entry[j] = original.entry[int'(original.count)-1-j];
          end
        end
      end
    end
    arrival = 40;
    window  = full_window(arrival);
    load_state(10);
    scoreboard_stalls = 0;
    run_slots(2, 0, reverse ? "shared columns, read first" : "shared columns, read last");
    $display("  scoreboard stall cycles: %0d", scoreboard_stalls);
    if (scoreboard_stalls == 0) begin
      $display("  the case forced no scoreboard stall");
      failures++;
    end
  endtask

  // Case: every block in one state
  task automatic case_block_state(input cq_block_state_e state_value);
    int start_cycle;
    int sizes[] = largest_sizes();
    cfg = '0;
    cq_table_gen::random_settings(cfg, 8);
    for (int s = 0; s < NUM_SIDES; s++) cq_table_gen::fill_side(cfg, s, sizes, 1'b0, COL_BLOCKS);
    arrival = 17;
    window  = full_window(arrival);
    load_state(5);
    for (int s = 0; s < NUM_SIDES; s++) begin
      for (int w = 0; w < WINDOW; w++) begin
        for (int c = 0; c < COL_BLOCKS; c++) begin
          store.state[s][w][c] = state_value;
          expected.state[s][w][c] = state_value;
        end
      end
    end
    start_phase(PHASE_A, start_cycle);
    start_phase(PHASE_B, start_cycle);
    drain_all();
    check_state($sformatf("all blocks %s", state_value.name()));
  endtask

  // Case: dead edges by each rule
  task automatic case_dead_edges();
    int start_cycle;
    int sizes[] = largest_sizes();
    int dead_rule;
    string names[4] = '{"invalid round", "first round", "committed position", "final round"};
    for (dead_rule = 0; dead_rule < 4; dead_rule++) begin
      cfg = '0;
      cq_table_gen::random_settings(cfg, 6);
      for (int s = 0; s < NUM_SIDES; s++) cq_table_gen::fill_side(cfg, s, sizes, 1'b0, COL_BLOCKS);
      arrival = 29 + dead_rule;
      window  = full_window(arrival);
      case (dead_rule)
        0: begin
          window[SPAN*FIRST_PROC+1].valid = 1'b0;
          window[(SPAN*FIRST_PROC+4)%WINDOW].valid = 1'b0;
        end
        1: begin
          window[SPAN*FIRST_PROC+1].first_round = 1'b1;
          window[(SPAN*FIRST_PROC+3)%WINDOW].first_round = 1'b1;
        end
        2: ;
        default: begin
          window[(SPAN*FIRST_PROC+2)%WINDOW].final_round = 1'b1;
          window[WINDOW-1].final_round = 1'b1;
        end
      endcase
      load_state(5);
      start_phase(PHASE_A, start_cycle);
      start_phase(PHASE_B, start_cycle);
      drain_all();
      check_state($sformatf("dead edges, %s", names[dead_rule]));
    end
  endtask

  // Case: values at the saturation limits
  task automatic case_saturation();
    int sizes[] = largest_sizes();
    cfg = '0;
    cq_table_gen::random_settings(cfg, 15);
    for (int s = 0; s < NUM_SIDES; s++) begin
      cq_table_gen::fill_side(cfg, s, sizes, 1'b0, COL_BLOCKS);
      for (int c = 0; c < PRIOR_CLASSES; c++) begin
        cfg.prior_value[s][c] = (c % 2 == 0) ? PRIOR_W'(PRIOR_MAX) : PRIOR_W'(-PRIOR_MAX);
      end
    end
    for (int e = 0; e < STRENGTH_ENTRIES; e++) begin
      cfg.strength[e] = (e % 2 == 0) ? STRENGTH_W'(7) : STRENGTH_W'(-8);
    end
    arrival = 53;
    window  = full_window(arrival);
    load_state(70);
    run_slots(3, 0, "saturation");
  endtask

  // Case: hold the finish of the first layer, check that the next layer reads meanwhile and that
  // a fold written in the cycle the hold falls is taken
  task automatic case_finish_hold();
    int start_cycle;
    int held_reads;
    int held_writes;
    int first_count;
    int side;
    int slot;
    int row;
    int sizes[] = largest_sizes();
    cfg = '0;
    cq_table_gen::random_settings(cfg, 6);
    for (int s = 0; s < NUM_SIDES; s++) cq_table_gen::fill_side(cfg, s, sizes, 1'b0, COL_BLOCKS);
    arrival = 61;
    window  = full_window(arrival);
    load_state(5);
    side = int'(proc_side(FIRST_PROC, PHASE_A));
    slot = int'(window[SPAN*FIRST_PROC+int'(phase_offset(PHASE_A, 0))].slot);
    row = 0;
    first_count = 0;
    for (int j = 0; j < int'(cfg.row[side][row].count); j++) begin
      if (model.edge_live(window, SPAN * FIRST_PROC+int'(phase_offset(PHASE_A, 0)),
                          int'(cfg.row[side][row].entry[j].coupling),
                          int'(cfg.row[side][row].entry[j].col_block))) begin
        first_count++;
      end
    end
    for (int k = 0; k < CIRC; k++) begin
      expected.syndrome[side][slot][row][k] = !store.syndrome[side][slot][row][k];
    end
    @(posedge clk);
    #1;
    fold_hold = '0;
    fold_hold[side][slot] = 1'b1;
    held_reads = reads[0];
    held_writes = 0;
    start_phase(PHASE_A, start_cycle);
    repeat (80) begin
      @(posedge clk);
      if (post_write[0].valid || cmsg_write[0].valid) held_writes++;
    end
    $display("  processor %0d read %0d blocks while the finish of its first layer (%0d blocks) was held",
             FIRST_PROC, reads[0] - held_reads, first_count);
    if (reads[0] - held_reads <= first_count) begin
      $display("  the next layer did not read while the finish was held");
      failures++;
    end
    if (held_writes != 0) begin
      $display("  processor wrote back %0d words while its first layer was held", held_writes);
      failures++;
    end

    // Write the fold in the cycle that the hold falls
    #1;
    fold_hold = '0;
    @(posedge clk);
    for (int k = 0; k < CIRC; k++) begin
      store.syndrome[side][slot][row][k] = expected.syndrome[side][slot][row][k];
    end
    start_phase(PHASE_B, start_cycle);
    drain_all();
    check_state("finish held, fold in the cycle the hold falls");
  endtask

  // Case: hold the finishes of the only two layers of a phase until both are read, so that the
  // edge buffer is full at the issue barrier, and measure the drain
  task automatic case_full_drain();
    int start_cycle;
    int side;
    int count;
    int drain;
    count = cq_proc_pkg::EDGE_DEPTH / 2;
    side = int'(proc_side(FIRST_PROC, PHASE_A));
    cfg = '0;
    cq_table_gen::random_settings(cfg, 6);
    for (int j = 0; j < count; j++) cq_table_gen::set_entry(cfg, side, 0, j, 0, j, j % CIRC);
    arrival = 83;
    window = full_window(arrival);
    window[SPAN*FIRST_PROC+int'(phase_offset(PHASE_A, SPAN-1))].valid = 1'b0;
    load_state(5);
    @(posedge clk);
    #1;
    fold_hold = '0;
    for (int step = 0; step < SPAN - 1; step++) begin
      fold_hold[side][window[SPAN*FIRST_PROC+int'(phase_offset(PHASE_A, step))].slot] = 1'b1;
    end
    start_phase(PHASE_A, start_cycle);
    repeat (100) @(posedge clk);
    #1;
    fold_hold = '0;
    wait_for(phases_started, phases_started, "full drain");
    drain = drained_cycle[0] - issued_cycle[0];
    $display("  processor %0d: %0d edges held, drained %0d cycles after issued (limit %0d)",
             FIRST_PROC, 2 * count, drain, PROC_DRAIN_LIMIT);
    if (drain > int'(PROC_DRAIN_LIMIT)) failures++;
    start_phase(PHASE_B, start_cycle);
    drain_all();
    check_state("full edge buffer at the barrier");
  endtask

  // Case: random fold holds raised at each slot's phase A start, on memory-3 and memory-2 tables
  task automatic case_random_holds(input int rounds, input int limit);
    int sizes[] = largest_sizes();
    hold_percent = 25;
    held_finishes = 0;
    cq_table_gen::coupling_limit = limit;
    for (int r = 0; r < rounds; r++) begin
      draw_largest_table(sizes, 1'b1, 1'b0);
      load_state(10);
      run_slots(4, 10, $sformatf("random holds, coupling up to %0d, table %0d", limit, r));
    end
    $display("  layers finished after waiting: %0d", held_finishes);
    if (held_finishes == 0) begin
      $display("  no finish waited for a hold");
      failures++;
    end
    cq_table_gen::coupling_limit = COUPLING;
    hold_percent = 0;
  endtask

  // Case: short and dead layers, with windows that are mostly empty
  task automatic case_short_layers(input int rounds);
    int sizes[] = new[BLOCK_ROWS];
    for (int r = 0; r < rounds; r++) begin
      cfg = '0;
      cq_table_gen::random_settings(cfg, int'($urandom_range(15, 0)));
      for (int s = 0; s < NUM_SIDES; s++) begin
        foreach (sizes[row]) sizes[row] = int'($urandom_range(3, 0));
        cq_table_gen::fill_side(cfg, s, sizes, 1'($urandom()), COL_BLOCKS);
      end
      arrival = int'($urandom_range(100, 12));
      window  = full_window(arrival);
      for (int p = 0; p < WINDOW; p++) begin
        window[p].valid = ($urandom_range(4, 0) < 3);
        window[p].final_round = ($urandom_range(5, 0) == 0);
      end
      load_state(10);
      run_slots(3, 30, $sformatf("short layers %0d", r));
    end
  endtask

  // Case: reset in the middle of a phase, then a full phase
  task automatic case_reset();
    int start_cycle;
    int sizes[] = largest_sizes();
    cfg = '0;
    cq_table_gen::random_settings(cfg, 6);
    for (int s = 0; s < NUM_SIDES; s++) cq_table_gen::fill_side(cfg, s, sizes, 1'b1, COL_BLOCKS);
    arrival = 77;
    window  = full_window(arrival);
    load_state(5);
    start_phase(PHASE_A, start_cycle);
    repeat (40) @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    for (int i = 0; i < PORTS; i++) begin
      issued_count[i]  = 0;
      drained_count[i] = 0;
      model.writes[proc_of(i)].delete();
    end
    phases_started = 0;
    rst_n = 1'b1;
    if (var_req[0].valid || var_req[1].valid || var_req[PORTS-1].valid ||
        post_write[0].valid || post_write[1].valid || post_write[PORTS-1].valid) begin
      $display("  request or write in the first cycle after reset");
      failures++;
    end
    load_state(5);
    start_phase(PHASE_A, start_cycle);
    start_phase(PHASE_B, start_cycle);
    drain_all();
    check_state("reset in mid-phase, then phases A and B");
  endtask

  // Draw random settings and a largest-size table with the row sizes shuffled on each side, in
  // table order when sorted is set, or in an order drawn for each side when random_order is set
  task automatic draw_largest_table(ref int_array_t sizes, input bit random_order, input bit sorted);
    cfg = '0;
    cq_table_gen::random_settings(cfg, int'($urandom_range(15, 0)));
    for (int s = 0; s < NUM_SIDES; s++) begin
      sizes.shuffle();
      cq_table_gen::fill_side(cfg, s, sizes, random_order ? 1'($urandom()) : sorted, COL_BLOCKS);
    end
    arrival = int'($urandom_range(100, 12));
    window  = full_window(arrival);
  endtask

  // Case: random tables at the largest size over several slots, with stalls
  task automatic case_random_largest(input int rounds, input bit sorted);
    int sizes[] = largest_sizes();
    for (int r = 0; r < rounds; r++) begin
      draw_largest_table(sizes, 1'b0, sorted);
      window[$urandom_range(WINDOW-1, 0)].first_round = ($urandom_range(1, 0) == 1);
      load_state(10);
      run_slots(4, 10, $sformatf("random largest %0d", r));
    end
  endtask

  // Case: soft rounds mixed with hard ones, with blocks FRESH, STALE and CURRENT at the start
  // and new soft rounds shifted in
  task automatic case_soft(input int rounds);
    int sizes[] = largest_sizes();
    soft_reads[BLOCK_FRESH] = 0;
    soft_reads[BLOCK_STALE] = 0;
    soft_reads[BLOCK_CURRENT] = 0;
    for (int r = 0; r < rounds; r++) begin
      cfg = '0;
      cq_table_gen::random_settings(cfg, int'($urandom_range(15, 0)));
      for (int s = 0; s < NUM_SIDES; s++) begin
        sizes.shuffle();
        cq_table_gen::fill_side(cfg, s, sizes, 1'($urandom()), COL_BLOCKS);
        for (int n = 0; n < SOFT_BINS; n++) begin
          cfg.soft_prior[s][n] = PRIOR_W'($urandom_range(2 * PRIOR_MAX, 0) - PRIOR_MAX);
        end
      end
      arrival = int'($urandom_range(100, 12));
      window  = full_window(arrival);
      for (int p = 0; p < WINDOW; p++) begin
        window[p].soft_round = ($urandom_range(1, 0) == 1);
        window[p].final_round = ($urandom_range(7, 0) == 0);
      end
      load_state(10);
      for (int w = 0; w < WINDOW; w++) random_bins(w);

      // Leave FRESH soft blocks only where processor 0 reads them first, as in the chain
      for (int p = SPAN; p < WINDOW; p++) begin
        if (!window[p].soft_round) continue;
        for (int s = 0; s < NUM_SIDES; s++) begin
          for (int c = DATA_BLOCKS; c < COL_BLOCKS; c++) begin
            if (store.state[s][window[p].slot][c] == BLOCK_FRESH) begin
              store.state[s][window[p].slot][c] = BLOCK_STALE;
              expected.state[s][window[p].slot][c] = BLOCK_STALE;
            end
          end
        end
      end
      soft_percent = 50;
      run_slots(3, 10, $sformatf("soft rounds %0d", r));
      soft_percent = 0;
    end
    $display("  soft measurement reads: %0d FRESH, %0d STALE, %0d CURRENT",
             soft_reads[BLOCK_FRESH], soft_reads[BLOCK_STALE], soft_reads[BLOCK_CURRENT]);
    if (soft_reads[BLOCK_FRESH] == 0 || soft_reads[BLOCK_STALE] == 0) begin
      $display("  the case read no FRESH or no STALE soft block");
      failures++;
    end
  endtask

  // Measure issue cycles per phase at the largest configuration
  task automatic measure_cycles(input int tables);
    int sizes[] = largest_sizes();
    int phase_total;
    int phase_worst;
    int slot_total;
    int slot_worst;
    int start_cycle;
    int slot_start;
    phase_total = 0;
    phase_worst = 0;
    slot_total = 0;
    slot_worst = 0;
    stall_percent = 0;
    for (int t = 0; t < tables; t++) begin
      cfg = '0;
      cq_table_gen::random_settings(cfg, 6);
      for (int s = 0; s < NUM_SIDES; s++) cq_table_gen::fill_side(cfg, s, sizes, 1'b1, COL_BLOCKS);
      arrival = 100 + t;
      window  = full_window(arrival);
      load_state(5);
      for (int p = 0; p < 2; p++) begin
        int cycles;
        start_phase((p == 0) ? PHASE_A : PHASE_B, start_cycle);
        if (p == 0) slot_start = start_cycle;
        wait_for(phases_started, phases_started - 1, "measure");
        cycles = issued_cycle[0] - start_cycle;
        phase_total += cycles;
        if (cycles > phase_worst) phase_worst = cycles;
      end
      slot_total += issued_cycle[0] - slot_start;
      if (issued_cycle[0] - slot_start > slot_worst) slot_worst = issued_cycle[0] - slot_start;
      drain_all();
      check_state($sformatf("measure table %0d", t));
    end
    $display("cycles from start to issued, processor %0d, sorted tables at the largest size:",
             FIRST_PROC);
    $display("  one phase: mean %0d.%0d, worst %0d; phases A and B: mean %0d.%0d, worst %0d",
             phase_total / (2 * tables), (10 * phase_total / (2 * tables)) % 10, phase_worst,
             slot_total / tables, (10 * slot_total / tables) % 10, slot_worst);
  endtask

  initial begin
    string only;
    store = new();
    expected = new();
    model = new(expected);
    stall_percent = 0;
    soft_percent = 0;
    failures = 0;
    store_errors = 0;
    write_errors = 0;
    phases_started = 0;
    cycle = 0;
    ctrl = '0;
    cfg = '0;
    fold_hold = '0;
    hold_release = '{default: 0};
    hold_percent = 0;
    held_finishes = 0;
    window = '0;
    for (int i = 0; i < PORTS; i++) begin
      issued_count[i] = 0;
      drained_count[i] = 0;
      reads[i] = 0;
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    $display("window processor unit test, processors %0d, %0d and 0", FIRST_PROC, FIRST_PROC + 1);

    if (!$value$plusargs("case=%s", only)) only = "";
    if (only == "" || only == "single") case_single_layer();
    if (only == "" || only == "shared") begin
      case_shared_columns(1'b0);
      case_shared_columns(1'b1);
    end
    if (only == "" || only == "states") begin
      case_block_state(BLOCK_FRESH);
      case_block_state(BLOCK_STALE);
      case_block_state(BLOCK_CURRENT);
    end
    if (only == "" || only == "dead") case_dead_edges();
    if (only == "" || only == "saturation") case_saturation();
    if (only == "" || only == "fold") begin
      case_finish_hold();
      case_full_drain();
    end
    if (only == "" || only == "measure") measure_cycles(6);
    stall_percent = 30;
    if (only == "" || only == "reset") case_reset();
    if (only == "" || only == "short") case_short_layers(4);
    if (only == "" || only == "random") begin
      case_shared_columns(1'b0);
      case_random_largest(3, 1'b0);
      case_random_largest(2, 1'b1);
    end
    if (only == "" || only == "soft") case_soft(3);
    if (only == "" || only == "holds") begin
      case_random_holds(2, COUPLING);
      case_random_holds(1, COUPLING_MEM2);
    end

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
