// Processor and store proof harness

module cq_formal_proc
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [AXIS_W-1:0] s_axis_tdata,
    input logic              s_axis_tvalid,
    input logic              s_axis_tlast,

    input logic                    apb_psel,
    input logic                    apb_penable,
    input logic                    apb_pwrite,
    input logic [  APB_ADDR_W-1:0] apb_paddr,
    input logic [  APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_DATA_W/8-1:0] apb_pstrb,
    input logic [             2:0] apb_pprot,

    input logic                m_axi_awready,
    input logic                m_axi_wready,
    input logic [AXI_ID_W-1:0] m_axi_bid,
    input logic [         1:0] m_axi_bresp,
    input logic                m_axi_bvalid,

    input logic ff_ready
);

  `include "cq_formal_top.svh"

  // Ingest head: a round queue that holds its head until popped, with no clear
  logic                        head_valid_q;
  logic                        pop_q;
  logic                        stream_open_q;
  logic            [EXP_W-1:0] stream_experiment_q;
  logic            [EXP_W-1:0] stream_next_q;
  logic            [SEQ_W-1:0] stream_seq_q;
  cq_round_entry_t             head;

  assign head = u_top.ingest_seq_head;

  cq_formal_stream #(
      .CLEARS(1'b0)
  ) u_stream (
      .clk                (clk),
      .started            (started_q),
      .rst_n_sync         (u_top.rst_n_sync),
      .head_valid         (u_top.ingest_seq_head_valid),
      .head               (head),
      .pop                (u_top.seq_ingest_pop),
      .clear              (u_top.seq_core_clear),
      .head_valid_q       (head_valid_q),
      .pop_q              (pop_q),
      .stream_open_q      (stream_open_q),
      .stream_experiment_q(stream_experiment_q),
      .stream_next_q      (stream_next_q),
      .stream_seq_q       (stream_seq_q),
      .stream_cleared_q   (),
      .clear_active_q     ()
  );

  // Registers: no soft clear
  always_comb begin
    assume (!u_top.regs_core_ctrl.soft_clear);
  end

  // Tables: every live entry is one that the table check accepts
  always_comb begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int row = 0; row < BLOCK_ROWS; row++) begin
        for (int entry = 0; entry < LAYER_MAX; entry++) begin
          if (COUNT_W'(entry) < u_top.cfg_core_active.row[side][row].count) begin
            assume (u_top.cfg_core_active.row[side][row].entry[entry].coupling <=
                    COUPLING_W'(COUPLING));
            assume (int'(u_top.cfg_core_active.row[side][row].entry[entry].col_block) < COL_BLOCKS);
            for (int other = 0; other < entry; other++) begin
              assume ((u_top.cfg_core_active.row[side][row].entry[other].coupling !=
                       u_top.cfg_core_active.row[side][row].entry[entry].coupling) ||
                      (u_top.cfg_core_active.row[side][row].entry[other].col_block !=
                       u_top.cfg_core_active.row[side][row].entry[entry].col_block));
            end
          end
        end
      end
    end
  end

  // Induction strengthening for the read proofs
  cq_seq_pos_t [  WINDOW-1:0] window;
  logic        [  SLOT_W-1:0] next_slot;
  logic                       window_formed;
  logic                       stream_agrees;
  logic                       match_agrees;
  logic        [NUM_PROC-1:0] phase_agrees;
  logic        [NUM_PROC-1:0] found_live;
  logic        [NUM_PROC-1:0] queue_live;
  logic        [NUM_PROC-1:0] choice_live;
  logic        [NUM_PROC-1:0] tags_live;

  assign window = u_top.u_chain_seq.window_q;
  assign next_slot = u_top.u_chain_seq.next_slot_q;

  function automatic logic [SLOT_W-1:0] slot_back(input logic [SLOT_W-1:0] slot,
                                                  input int unsigned distance);
    return SLOT_W'((int'(slot) + WINDOW - distance) % WINDOW);
  endfunction

  // Two positions hold valid rounds of one experiment, the second at most the coupling
  // memory older
  function automatic logic pair_live(input int unsigned check_pos, input int unsigned var_pos);
    return (var_pos >= check_pos) && (var_pos - check_pos <= COUPLING) && (var_pos < WINDOW) &&
        window[check_pos].valid && window[var_pos].valid &&
        (window[check_pos].experiment == window[var_pos].experiment);
  endfunction

  // The same for two banks, found by their slots
  function automatic logic banks_live(input cq_bank_t check_bank, input cq_bank_t var_bank);
    logic found;
    found = 1'b0;
    for (int check_pos = 0; check_pos < WINDOW; check_pos++) begin
      for (int var_pos = 0; var_pos < WINDOW; var_pos++) begin
        if (window[check_pos].occupied && (window[check_pos].slot == check_bank.slot) &&
            window[var_pos].occupied && (window[var_pos].slot == var_bank.slot) &&
            pair_live(
                check_pos, var_pos
            )) begin
          found = 1'b1;
        end
      end
    end
    return found && (check_bank.side == var_bank.side);
  endfunction

  // A bank's slot holds a valid round
  function automatic logic bank_live(input cq_bank_t bank);
    logic found;
    found = 1'b0;
    for (int pos = 0; pos < WINDOW; pos++) begin
      if (window[pos].occupied && (window[pos].slot == bank.slot) && window[pos].valid) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // Every live entry of a layer joins rounds of one experiment
  function automatic logic layer_live(input cq_proc_pkg::cq_layer_t layer, input logic side);
    logic result;
    cq_row_table_t row;
    row = cq_proc_pkg::table_row(u_top.cfg_core_active.row[layer.side], layer.row);
    result = (layer.side == side) && (int'(layer.position) < WINDOW) && (layer.live != '0) &&
        (layer.slot == window[layer.position].slot);
    for (int j = 0; j < LAYER_MAX; j++) begin
      if (layer.live[j]) begin
        result &= (COUNT_W'(j) < row.count) &&
            pair_live(int'(layer.position), int'(layer.position) + int'(row.entry[j].coupling));
      end
    end
    return result;
  endfunction

  // Slots follow the shifts, a table swap meets no valid round, and a later round of an
  // experiment sits right behind its predecessor
  always_comb begin
    window_formed = 1'b1;
    for (int pos = 0; pos < WINDOW; pos++) begin
      if (window[pos].occupied) begin
        window_formed &= (window[pos].slot == slot_back(next_slot, pos + 1));
      end
      if (window[pos].abort_marker) begin
        window_formed &= window[pos].occupied && !window[pos].valid &&
            !window[pos].first_round && !window[pos].final_round;
      end
      if (window[pos].valid) begin
        window_formed &= window[pos].occupied && !u_top.u_chain_seq.seq_cfg_swap_q;
      end
      if (!window[pos].occupied) begin
        window_formed &= !window[pos].valid && !window[pos].first_round &&
            !window[pos].final_round && !window[pos].abort_marker;
      end
      if ((pos + 1 < WINDOW) && window[pos].occupied && !window[pos].abort_marker &&
          !window[pos].first_round) begin
        window_formed &= window[pos+1].occupied && !window[pos+1].abort_marker &&
            !window[pos+1].final_round && (window[pos+1].experiment == window[pos].experiment) &&
            (window[pos+1].seq + 1'b1 == window[pos].seq) &&
            (window[pos+1].valid || !window[pos].valid);
      end
    end
  end

  // The stream state follows the newest entry
  always_comb begin
    stream_agrees = (stream_next_q == stream_experiment_q + 1'b1);
    if (window[0].occupied && !window[0].abort_marker) begin
      stream_agrees &= (stream_experiment_q == window[0].experiment) &&
          (stream_seq_q == window[0].seq) && (stream_open_q == !window[0].final_round);
    end else if (window[0].occupied) begin
      stream_agrees &= !stream_open_q;
    end
    if (stream_open_q) begin
      stream_agrees &= !u_top.u_chain_seq.flushing_q && window[0].occupied &&
          !window[0].abort_marker && window[0].valid;
    end
  end

  // The marker comparison made a cycle early is current, and no soft clear runs
  always_comb begin
    match_agrees = 1'b1;
    if (u_top.u_chain_seq.head_match_fresh_q) begin
      match_agrees = u_top.ingest_seq_head_valid && head_valid_q && !pop_q;
      for (int pos = 0; pos < WINDOW; pos++) begin
        match_agrees &= (u_top.u_chain_seq.head_match_q[pos] ==
                         (window[pos].experiment == head.experiment));
      end
    end
    match_agrees &= (u_top.u_chain_seq.clear_state_q == 2'd0);
  end

  // Each processor holds layers and reads only inside an open phase, and every one of them
  // joins live rounds
  for (genvar proc = 0; proc < NUM_PROC; proc++) begin : g_proc_invariants
    always_comb begin
      logic busy;
      busy = u_top.g_proc[proc].u_window_proc.u_walk.walk_active_q ||
          u_top.g_proc[proc].u_window_proc.u_walk.found_valid_q ||
          (u_top.g_proc[proc].u_window_proc.u_walk.queue_level != 2'd0) ||
          u_top.g_proc[proc].u_window_proc.u_issue.choice_stay_q.valid ||
          u_top.g_proc[proc].u_window_proc.u_issue.choice_after_q.valid ||
          u_top.g_proc[proc].u_window_proc.u_read.valid_r1_q ||
          u_top.g_proc[proc].u_window_proc.u_read.valid_r2_q ||
          (u_top.g_proc[proc].u_window_proc.u_read.pending_level != '0) ||
          u_top.g_proc[proc].u_window_proc.u_read.launch_q.valid;
      phase_agrees[proc] = (u_top.u_chain_seq.u_seq_phase.issue_wait_q[proc] ==
                            (u_top.g_proc[proc].u_window_proc.phase_open_q ||
                             u_top.seq_proc_ctrl.start)) &&
          (!busy || u_top.g_proc[proc].u_window_proc.phase_open_q) &&
          (u_top.g_proc[proc].u_window_proc.u_walk.queue_level != 2'd3) &&
          (!u_top.g_proc[proc].u_window_proc.phase_open_q ||
           (u_top.g_proc[proc].u_window_proc.u_walk.phase_q == u_top.seq_proc_ctrl.phase)) &&
          (u_top.g_proc[proc].u_window_proc.u_walk.queue_write_addr ==
           (u_top.g_proc[proc].u_window_proc.u_walk.queue_read_addr ^
            u_top.g_proc[proc].u_window_proc.u_walk.queue_level[0])) &&
          (u_top.g_proc[proc].u_window_proc.u_walk.row_select_q ==
           (BLOCK_ROWS'(1) << u_top.g_proc[proc].u_window_proc.u_walk.row_q)) &&
          (u_top.u_boundary_props_checker.accepted_q[proc] ==
           u_top.g_proc[proc].u_window_proc.u_read.valid_r1_q) &&
          (!u_top.g_proc[proc].u_window_proc.u_read.valid_r1_q ||
           (u_top.u_boundary_props_checker.accepted_bank_q[proc] ==
            u_top.g_proc[proc].u_window_proc.u_read.tag_r1_q.var_bank)) &&
          (!u_top.u_chain_seq.retire_push_q ||
           (u_top.seq_proc_ctrl.start && !u_top.g_proc[proc].u_window_proc.phase_open_q));
    end

    always_comb begin
      cq_proc_pkg::cq_layer_t [1:0] queue;
      logic read_ptr;
      logic side;
      side = proc_side(proc, u_top.seq_proc_ctrl.phase);
      queue = u_top.g_proc[proc].u_window_proc.u_walk.queue_q;
      read_ptr = u_top.g_proc[proc].u_window_proc.u_walk.queue_read_addr;
      found_live[proc] = !u_top.g_proc[proc].u_window_proc.u_walk.found_valid_q ||
          layer_live(u_top.g_proc[proc].u_window_proc.u_walk.found_q, side);
      queue_live[proc] = 1'b1;
      if (u_top.g_proc[proc].u_window_proc.u_walk.queue_level != 2'd0) begin
        queue_live[proc] &= layer_live(queue[read_ptr], side);
      end
      if (u_top.g_proc[proc].u_window_proc.u_walk.queue_level == 2'd2) begin
        queue_live[proc] &= layer_live(queue[!read_ptr], side);
      end
      choice_live[proc] = 1'b1;
      if (u_top.g_proc[proc].u_window_proc.u_issue.choice_stay_q.valid) begin
        choice_live[proc] &= banks_live(
            u_top.g_proc[proc].u_window_proc.u_issue.choice_stay_q.check_bank,
            u_top.g_proc[proc].u_window_proc.u_issue.choice_stay_q.var_bank
        ) && (u_top.g_proc[proc].u_window_proc.u_issue.choice_stay_q.var_bank.side == side);
      end
      if (u_top.g_proc[proc].u_window_proc.u_issue.choice_after_q.valid) begin
        choice_live[proc] &= banks_live(
            u_top.g_proc[proc].u_window_proc.u_issue.choice_after_q.check_bank,
            u_top.g_proc[proc].u_window_proc.u_issue.choice_after_q.var_bank
        ) && (u_top.g_proc[proc].u_window_proc.u_issue.choice_after_q.var_bank.side == side);
      end
      tags_live[proc] = 1'b1;
      if (u_top.g_proc[proc].u_window_proc.u_read.valid_r1_q) begin
        tags_live[proc] &= banks_live(
            u_top.g_proc[proc].u_window_proc.u_read.tag_r1_q.check_bank,
            u_top.g_proc[proc].u_window_proc.u_read.tag_r1_q.var_bank
        ) && (u_top.g_proc[proc].u_window_proc.u_read.tag_r1_q.var_bank.side == side);
      end
      if (u_top.g_proc[proc].u_window_proc.u_read.valid_r2_q) begin
        tags_live[proc] &= bank_live(u_top.g_proc[proc].u_window_proc.u_read.tag_r2_q.check_bank);
      end
    end
  end

  always_comb begin
    if (started_q && u_top.rst_n_sync) begin
      h_window_formed : assert (window_formed);
      h_stream_agrees : assert (stream_agrees);
      h_match_agrees : assert (match_agrees);
      h_phase_agrees : assert (phase_agrees == '1);
      h_found_live : assert (found_live == '1);
      h_queue_live : assert (queue_live == '1);
      h_choice_live : assert (choice_live == '1);
      h_tags_live : assert (tags_live == '1);
    end
  end

  // Induction strengthening for the write proofs: the harness notes the accumulator, rank,
  // block and layer parity of every edge when its read is accepted
  localparam int unsigned EDGES = cq_proc_pkg::EDGE_DEPTH;
  localparam int unsigned EDGE_ADDR_W = cq_proc_pkg::EDGE_ADDR_W;
  localparam int unsigned ACCS = cq_proc_pkg::NUM_ACC;

  typedef struct packed {
    cq_bank_t        bank;
    logic [CB_W-1:0] col_block;
  } cq_block_ref_t;

  logic          [NUM_PROC-1:0][EDGES-1:0]              edge_free;
  logic          [NUM_PROC-1:0][EDGES-1:0]              edge_acc_q;
  logic          [NUM_PROC-1:0][EDGES-1:0][ENTRY_W-1:0] edge_rank_q;
  cq_block_ref_t [NUM_PROC-1:0][EDGES-1:0]              edge_block_q;
  logic          [NUM_PROC-1:0][EDGES-1:0]              edge_parity_q;
  cq_block_ref_t [NUM_PROC-1:0][EDGES-1:0]              edge_ram;
  logic          [NUM_PROC-1:0][ ACCS-1:0]              open_parity_q;
  logic          [NUM_PROC-1:0][ ACCS-1:0]              inflight_q;
  logic          [NUM_PROC-1:0][ ACCS-1:0][COUNT_W-1:0] issued_count_q;
  logic          [NUM_PROC-1:0][ ACCS-1:0][COUNT_W-1:0] new_count_q;
  logic          [NUM_PROC-1:0]                         stages_held;
  logic          [NUM_PROC-1:0]                         layers_held;
  logic          [NUM_PROC-1:0]                         choice_held;
  logic          [NUM_PROC-1:0]                         finish_held;
  logic          [NUM_PROC-1:0][ ACCS-1:0]              finish_waits;
  logic                                                 blocks_held;

  for (genvar proc = 0; proc < NUM_PROC; proc++) begin : g_edge_notes
    logic                   accept;
    logic [EDGE_ADDR_W-1:0] slot;
    logic                   acc;

    assign edge_free[proc] = u_top.g_proc[proc].u_window_proc.u_issue.edge_free_q;
    assign accept = u_top.g_proc[proc].u_window_proc.u_issue.accept;
    assign slot = u_top.g_proc[proc].u_window_proc.u_issue.edge_slot;
    assign acc = u_top.g_proc[proc].u_window_proc.u_issue.acc_q;

    for (genvar entry_slot = 0; entry_slot < EDGES; entry_slot++) begin : g_ram
      cq_proc_pkg::cq_edge_side_t side_word;
      assign side_word = u_top.g_proc[proc].u_window_proc.u_edge_side.mem_q[entry_slot];
      assign edge_ram[proc][entry_slot].bank = side_word.var_bank;
      assign edge_ram[proc][entry_slot].col_block = side_word.col_block;
    end

    // Note each accepted edge and the layers open on each accumulator
    always_ff @(posedge clk) begin
      if (!u_top.rst_n_sync) begin
        open_parity_q[proc] <= '0;
        inflight_q[proc] <= '0;
        issued_count_q[proc] <= '0;
        new_count_q[proc] <= '0;
      end else begin
        if (accept) begin
          edge_acc_q[proc][slot] <= acc;
          edge_rank_q[proc][slot] <= u_top.g_proc[proc].u_window_proc.u_issue.choice_q.rank;
          edge_block_q[proc][slot].bank <= u_top.proc_store_var_req[proc].bank;
          edge_block_q[proc][slot].col_block <= u_top.proc_store_var_req[proc].col_block;
          if (u_top.g_proc[proc].u_window_proc.u_issue.choice_q.first) begin
            open_parity_q[proc][acc] <= !open_parity_q[proc][acc];
            edge_parity_q[proc][slot] <= !open_parity_q[proc][acc];
            inflight_q[proc][acc] <= 1'b1;
            issued_count_q[proc][acc] <= COUNT_W'(1);
            new_count_q[proc][acc] <= u_top.g_proc[proc].u_window_proc.u_issue.choice_q.live_count;
          end else begin
            edge_parity_q[proc][slot] <= open_parity_q[proc][acc];
            issued_count_q[proc][acc] <= issued_count_q[proc][acc] + 1'b1;
          end
        end
        if (u_top.g_proc[proc].u_window_proc.u_read.read_writeback_ready.valid) begin
          inflight_q[proc][u_top.g_proc[proc].u_window_proc.u_read.read_writeback_ready.acc] <= 1'b0;
        end
      end
    end
  end

  // Every block's read count equals the edges held for it
  always_comb begin
    blocks_held = u_top.u_boundary_props_checker.reset_seen_q;
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int slot = 0; slot < WINDOW; slot++) begin
        for (int block = 0; block < COL_BLOCKS; block++) begin
          logic [5:0] held;
          held = '0;
          for (int proc = 0; proc < NUM_PROC; proc++) begin
            for (int e = 0; e < EDGES; e++) begin
              held += 6'(!edge_free[proc][e] &&
                         (edge_block_q[proc][e].bank.side == 1'(side)) &&
                         (edge_block_q[proc][e].bank.slot == SLOT_W'(slot)) &&
                         (edge_block_q[proc][e].col_block == CB_W'(block)));
            end
          end
          blocks_held &=
              (6'({u_top.u_boundary_props_checker.read_count_high_q[side*WINDOW+slot][block],
                   u_top.u_boundary_props_checker.read_count_low_q[side*WINDOW+slot][block]})
               == held);
        end
      end
    end
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      for (int e = 0; e < EDGES; e++) begin
        if (!edge_free[proc][e]) begin
          blocks_held &= (int'(edge_block_q[proc][e].bank.slot) < WINDOW) &&
              (int'(edge_block_q[proc][e].col_block) < COL_BLOCKS);
        end
      end
    end
  end

  for (genvar proc = 0; proc < NUM_PROC; proc++) begin : g_edge_invariants
    // Read stages hold allocated edges of the layer open on their accumulator
    always_comb begin
      logic r1_valid;
      logic r2_valid;
      logic r3_valid;
      cq_proc_pkg::cq_edge_tag_t r1_tag;
      cq_proc_pkg::cq_edge_tag_t r2_tag;
      cq_proc_pkg::cq_edge_tag_t r3_tag;
      r1_valid = u_top.g_proc[proc].u_window_proc.u_read.valid_r1_q;
      r2_valid = u_top.g_proc[proc].u_window_proc.u_read.valid_r2_q;
      r3_valid = u_top.g_proc[proc].u_window_proc.u_read.valid_r3_q;
      r1_tag = u_top.g_proc[proc].u_window_proc.u_read.tag_r1_q;
      r2_tag = u_top.g_proc[proc].u_window_proc.u_read.tag_r2_q;
      r3_tag = u_top.g_proc[proc].u_window_proc.u_read.tag_r3_q;
      stages_held[proc] = 1'b1;
      if (r1_valid) begin
        stages_held[proc] &= !edge_free[proc][r1_tag.edge_slot] &&
            (edge_acc_q[proc][r1_tag.edge_slot] == r1_tag.acc) &&
            (edge_rank_q[proc][r1_tag.edge_slot] == r1_tag.rank) &&
            (edge_block_q[proc][r1_tag.edge_slot].bank == r1_tag.var_bank) &&
            (edge_block_q[proc][r1_tag.edge_slot].col_block == r1_tag.col_block) &&
            inflight_q[proc][r1_tag.acc] &&
            (edge_parity_q[proc][r1_tag.edge_slot] == open_parity_q[proc][r1_tag.acc]) &&
            (r1_tag.live_count == new_count_q[proc][r1_tag.acc]);
      end
      if (r2_valid) begin
        stages_held[proc] &= !edge_free[proc][r2_tag.edge_slot] &&
            (edge_acc_q[proc][r2_tag.edge_slot] == r2_tag.acc) &&
            (edge_rank_q[proc][r2_tag.edge_slot] == r2_tag.rank) &&
            (edge_block_q[proc][r2_tag.edge_slot].bank == r2_tag.var_bank) &&
            (edge_block_q[proc][r2_tag.edge_slot].col_block == r2_tag.col_block) &&
            inflight_q[proc][r2_tag.acc] &&
            (edge_parity_q[proc][r2_tag.edge_slot] == open_parity_q[proc][r2_tag.acc]) &&
            (r2_tag.live_count == new_count_q[proc][r2_tag.acc]);
      end
      if (r3_valid) begin
        stages_held[proc] &= !edge_free[proc][r3_tag.edge_slot] &&
            (edge_acc_q[proc][r3_tag.edge_slot] == r3_tag.acc) &&
            (edge_rank_q[proc][r3_tag.edge_slot] == r3_tag.rank) &&
            inflight_q[proc][r3_tag.acc] &&
            (edge_parity_q[proc][r3_tag.edge_slot] == open_parity_q[proc][r3_tag.acc]) &&
            (r3_tag.live_count == new_count_q[proc][r3_tag.acc]) &&
            !u_top.g_proc[proc].u_window_proc.u_writeback.ready_q[r3_tag.acc];
      end
      if (r1_valid && r1_tag.last) begin
        stages_held[proc] &= (issued_count_q[proc][r1_tag.acc] == new_count_q[proc][r1_tag.acc]);
      end
      if (r2_valid && r2_tag.last) begin
        stages_held[proc] &= (issued_count_q[proc][r2_tag.acc] == new_count_q[proc][r2_tag.acc]) &&
            !(r1_valid && (r1_tag.acc == r2_tag.acc));
      end
      if (r3_valid && r3_tag.last) begin
        stages_held[proc] &= (issued_count_q[proc][r3_tag.acc] == new_count_q[proc][r3_tag.acc]) &&
            !(r1_valid && (r1_tag.acc == r3_tag.acc)) && !(r2_valid && (r2_tag.acc == r3_tag.acc));
      end
      for (int a = 0; a < ACCS; a++) begin
        if (inflight_q[proc][a] && (issued_count_q[proc][a] == new_count_q[proc][a])) begin
          stages_held[proc] &= (r1_valid && r1_tag.last && (r1_tag.acc == 1'(a))) ||
              (r2_valid && r2_tag.last && (r2_tag.acc == 1'(a))) ||
              (r3_valid && r3_tag.last && (r3_tag.acc == 1'(a))) || finish_waits[proc][a];
        end
      end
      if (r1_valid && r2_valid) begin
        stages_held[proc] &= (r1_tag.edge_slot != r2_tag.edge_slot);
      end
      if (r1_valid && r3_valid) begin
        stages_held[proc] &= (r1_tag.edge_slot != r3_tag.edge_slot);
      end
      if (r2_valid && r3_valid) begin
        stages_held[proc] &= (r2_tag.edge_slot != r3_tag.edge_slot);
      end
      // Edges past the second stage are in the buffer
      for (int e = 0; e < EDGES; e++) begin
        if (!edge_free[proc][e] && !(r1_valid && (r1_tag.edge_slot == EDGE_ADDR_W'(e))) &&
            !(r2_valid && (r2_tag.edge_slot == EDGE_ADDR_W'(e)))) begin
          stages_held[proc] &= (edge_ram[proc][e] == edge_block_q[proc][e]);
        end
      end
    end

    // Layers whose finish waits: queued, launched or finishing, one per accumulator, each fully
    // issued and in flight, and none of them read on a held syndrome
    always_comb begin
      cq_proc_pkg::cq_layer_ready_t launch;
      cq_proc_pkg::cq_layer_ready_t finish;
      logic [ACCS-1:0] taken;
      int unsigned count;
      cq_proc_pkg::cq_layer_ready_t entry;
      entry = '0;
      launch = u_top.g_proc[proc].u_window_proc.u_read.launch_q;
      finish = u_top.g_proc[proc].u_window_proc.u_read.finish_q;
      count = int'(u_top.g_proc[proc].u_window_proc.u_read.pending_level);
      taken = '0;
      finish_held[proc] = (count <= cq_proc_pkg::FINISH_DEPTH) &&
          (u_top.g_proc[proc].u_window_proc.u_read.pending_write_addr ==
           1'(int'(u_top.g_proc[proc].u_window_proc.u_read.pending_read_addr) + count));
      for (int i = 0; i < cq_proc_pkg::FINISH_DEPTH; i++) begin
        if (i < count) begin
          entry = u_top.g_proc[proc].u_window_proc.u_read.pending_q[
              (int'(u_top.g_proc[proc].u_window_proc.u_read.pending_read_addr) + i) %
              cq_proc_pkg::FINISH_DEPTH];
          finish_held[proc] &= entry.valid && !taken[entry.acc] && inflight_q[proc][entry.acc] &&
              bank_live(entry.check_bank) &&
              (issued_count_q[proc][entry.acc] == new_count_q[proc][entry.acc]) &&
              (entry.live_count == new_count_q[proc][entry.acc]);
          taken[entry.acc] = 1'b1;
        end
      end
      if (launch.valid) begin
        finish_held[proc] &= !taken[launch.acc] && inflight_q[proc][launch.acc] &&
            bank_live(launch.check_bank) &&
            (issued_count_q[proc][launch.acc] == new_count_q[proc][launch.acc]) &&
            (launch.live_count == new_count_q[proc][launch.acc]) &&
            !u_top.commit_proc_fold_hold[launch.check_bank.side][launch.check_bank.slot];
        taken[launch.acc] = 1'b1;
      end
      if (finish.valid) begin
        finish_held[proc] &= !taken[finish.acc] && inflight_q[proc][finish.acc] &&
            (issued_count_q[proc][finish.acc] == new_count_q[proc][finish.acc]) &&
            (finish.live_count == new_count_q[proc][finish.acc]) &&
            !(u_top.g_proc[proc].u_window_proc.u_read.valid_r3_q &&
              u_top.g_proc[proc].u_window_proc.u_read.tag_r3_q.last &&
              u_top.g_proc[proc].u_window_proc.u_read.finish_r3_q);
        taken[finish.acc] = 1'b1;
      end
      finish_waits[proc] = taken;

      // A layer that reaches its last entry with a finish waiting defers, and one that finishes
      // with its last entry reads its syndrome on a clear hold
      if (u_top.g_proc[proc].u_window_proc.u_read.valid_r2_q) begin
        finish_held[proc] &= !taken[u_top.g_proc[proc].u_window_proc.u_read.tag_r2_q.acc];
      end
      if (u_top.g_proc[proc].u_window_proc.u_read.valid_r3_q &&
          !u_top.g_proc[proc].u_window_proc.u_read.tag_r3_q.last) begin
        finish_held[proc] &= !taken[u_top.g_proc[proc].u_window_proc.u_read.tag_r3_q.acc];
      end
      if (u_top.g_proc[proc].u_window_proc.u_read.valid_r2_q &&
          u_top.g_proc[proc].u_window_proc.u_read.tag_r2_q.last) begin
        if (u_top.g_proc[proc].u_window_proc.u_read.finish_r2_q) begin
          finish_held[proc] &= (count == 0) && !launch.valid && !u_top.commit_proc_fold_hold[
              u_top.g_proc[proc].u_window_proc.u_read.tag_r2_q.check_bank.side][
              u_top.g_proc[proc].u_window_proc.u_read.tag_r2_q.check_bank.slot];
        end
      end
      if (u_top.g_proc[proc].u_window_proc.u_read.valid_r1_q) begin
        finish_held[proc] &= !taken[u_top.g_proc[proc].u_window_proc.u_read.tag_r1_q.acc];
      end
      if (u_top.g_proc[proc].u_window_proc.u_read.valid_r3_q &&
          u_top.g_proc[proc].u_window_proc.u_read.tag_r3_q.last &&
          u_top.g_proc[proc].u_window_proc.u_read.finish_r3_q) begin
        finish_held[proc] &= !taken[u_top.g_proc[proc].u_window_proc.u_read.tag_r3_q.acc];
      end
    end

    // Layers on each accumulator: the one open and the one written back
    always_comb begin
      logic [ACCS-1:0] ready;
      logic select;
      logic [COUNT_W-1:0] index;
      logic active;
      logic in_r1;
      logic in_r2;
      in_r1 = 1'b0;
      in_r2 = 1'b0;
      ready = u_top.g_proc[proc].u_window_proc.u_writeback.ready_q;
      select = u_top.g_proc[proc].u_window_proc.u_writeback.select_q;
      index = u_top.g_proc[proc].u_window_proc.u_writeback.index_q;
      active = ready[select];
      layers_held[proc] = 1'b1;
      if (!active) begin
        layers_held[proc] &= (index == '0);
      end
      for (int a = 0; a < ACCS; a++) begin
        logic [COUNT_W-1:0] old_count;
        logic [COUNT_W-1:0] start;
        logic old_parity;
        logic [3:0] new_edges;
        logic [3:0] old_edges;
        logic [LAYER_MAX-1:0] new_ranks;
        logic [LAYER_MAX-1:0] old_ranks;
        logic new_passed;
        logic new_in_r1;
        logic new_in_r2;
        old_count = u_top.g_proc[proc].u_window_proc.u_writeback.layer_q[a].live_count;
        start = (select == 1'(a)) ? index : '0;
        old_parity = inflight_q[proc][a] ? !open_parity_q[proc][a] : open_parity_q[proc][a];
        new_edges = '0;
        old_edges = '0;
        new_ranks = '0;
        old_ranks = '0;
        new_passed = 1'b0;
        new_in_r1 = 1'b0;
        new_in_r2 = 1'b0;
        layers_held[proc] &= (u_top.g_proc[proc].u_window_proc.u_writeback.busy_q[a] ==
                              2'(ready[a]) + 2'(inflight_q[proc][a]));
        for (int e = 0; e < EDGES; e++) begin
          if (!edge_free[proc][e] && (edge_acc_q[proc][e] == 1'(a))) begin
            in_r1 = u_top.g_proc[proc].u_window_proc.u_read.valid_r1_q &&
                (u_top.g_proc[proc].u_window_proc.u_read.tag_r1_q.edge_slot == EDGE_ADDR_W'(e));
            in_r2 = u_top.g_proc[proc].u_window_proc.u_read.valid_r2_q &&
                (u_top.g_proc[proc].u_window_proc.u_read.tag_r2_q.edge_slot == EDGE_ADDR_W'(e));
            if (inflight_q[proc][a] && (edge_parity_q[proc][e] == open_parity_q[proc][a])) begin
              new_edges += 4'd1;
              layers_held[proc] &= (COUNT_W'(edge_rank_q[proc][e]) < new_count_q[proc][a]) &&
                  !new_ranks[edge_rank_q[proc][e]];
              new_ranks[edge_rank_q[proc][e]] = 1'b1;
              new_passed |= !in_r1 && !in_r2;
              new_in_r1 |= in_r1;
              new_in_r2 |= in_r2;
              if (!in_r1 && !in_r2) begin
                layers_held[proc] &= (u_top.g_proc[proc].u_window_proc.u_writeback.slot_q[a][
                    edge_rank_q[proc][e]] == EDGE_ADDR_W'(e));
              end
            end else begin
              old_edges += 4'd1;
              layers_held[proc] &= ready[a] && (edge_parity_q[proc][e] == old_parity) &&
                  !in_r1 && !in_r2 && (COUNT_W'(edge_rank_q[proc][e]) >= start) &&
                  (COUNT_W'(edge_rank_q[proc][e]) < old_count) && !old_ranks[edge_rank_q[proc][e]];
              old_ranks[edge_rank_q[proc][e]] = 1'b1;
              if ((select == 1'(a)) && (COUNT_W'(edge_rank_q[proc][e]) == index)) begin
                layers_held[proc] &= (u_top.g_proc[proc].u_window_proc.u_writeback.slot_now_q ==
                                      EDGE_ADDR_W'(e));
              end else begin
                layers_held[proc] &= (u_top.g_proc[proc].u_window_proc.u_writeback.slot_q[a][
                    edge_rank_q[proc][e]] == EDGE_ADDR_W'(e));
              end
            end
          end
        end
        if (inflight_q[proc][a]) begin
          layers_held[proc] &= (4'(issued_count_q[proc][a]) == new_edges) &&
              (new_count_q[proc][a] != '0) && (issued_count_q[proc][a] <= new_count_q[proc][a]);
        end
        if (ready[a]) begin
          layers_held[proc] &= (old_count != '0) && (old_count <= COUNT_W'(LAYER_MAX)) &&
              (4'(old_count) == 4'(start) + old_edges);
          if (inflight_q[proc][a]) begin
            layers_held[proc] &= (select == 1'(a)) && !new_passed &&
                (!new_in_r1 || (old_count - index <= COUNT_W'(2))) &&
                (!new_in_r2 || (old_count - index <= COUNT_W'(1)));
          end
        end else begin
          layers_held[proc] &= (old_edges == '0);
        end
      end
      if (active) begin
        layers_held[proc] &= !edge_free[proc][u_top.g_proc[proc].u_window_proc.u_writeback.slot_now_q] &&
            (edge_acc_q[proc][u_top.g_proc[proc].u_window_proc.u_writeback.slot_now_q] == select) &&
            (COUNT_W'(edge_rank_q[proc][u_top.g_proc[proc].u_window_proc.u_writeback.slot_now_q]) == index) &&
            (u_top.g_proc[proc].u_window_proc.u_writeback.side_now_q.var_bank ==
             edge_block_q[proc][u_top.g_proc[proc].u_window_proc.u_writeback.slot_now_q].bank) &&
            (u_top.g_proc[proc].u_window_proc.u_writeback.side_now_q.col_block ==
             edge_block_q[proc][u_top.g_proc[proc].u_window_proc.u_writeback.slot_now_q].col_block);
      end
    end

    // The issue stage continues the layer open on its accumulator
    always_comb begin
      logic [LAYER_MAX-1:0] issued;
      logic acc;
      cq_proc_pkg::cq_layer_t layer;
      logic found;
      cq_proc_pkg::cq_layer_t queued;
      found = 1'b0;
      queued = '0;
      issued = u_top.g_proc[proc].u_window_proc.u_issue.issued_q;
      acc = u_top.g_proc[proc].u_window_proc.u_issue.acc_q;
      layer = u_top.g_proc[proc].u_window_proc.u_walk.walk_issue_layer;
      choice_held[proc] = 1'b1;
      // The walk's pairwise write-back order is a strict total order
      if (u_top.g_proc[proc].u_window_proc.u_walk.found_valid_q) begin
        for (int i = 0; i < LAYER_MAX; i++) begin
          choice_held[proc] &= !u_top.g_proc[proc].u_window_proc.u_walk.found_before_q[i][i];
          for (int k = 0; k < LAYER_MAX; k++) begin
            if (i != k) begin
              choice_held[proc] &= (u_top.g_proc[proc].u_window_proc.u_walk.found_before_q[k][i] !=
                                    u_top.g_proc[proc].u_window_proc.u_walk.found_before_q[i][k]);
            end
            for (int m = 0; m < LAYER_MAX; m++) begin
              if (u_top.g_proc[proc].u_window_proc.u_walk.found_before_q[k][i] &&
                  u_top.g_proc[proc].u_window_proc.u_walk.found_before_q[m][k]) begin
                choice_held[proc] &= u_top.g_proc[proc].u_window_proc.u_walk.found_before_q[m][i];
              end
            end
          end
        end
      end
      for (int a = 0; a < ACCS; a++) begin
        if (inflight_q[proc][a] && (issued_count_q[proc][a] != new_count_q[proc][a])) begin
          choice_held[proc] &= (acc == 1'(a)) && (issued != '0);
        end
      end
      if (issued != '0) begin
        choice_held[proc] &= inflight_q[proc][acc] &&
            (4'(issued_count_q[proc][acc]) == 4'($countones(
            issued
        ))) && u_top.g_proc[proc].u_window_proc.u_walk.walk_issue_valid &&
            (layer.live_count == new_count_q[proc][acc]) && ((issued & ~layer.live) == '0) &&
            ((layer.live & ~issued) != '0);
        for (int j = 0; j < LAYER_MAX; j++) begin
          if (issued[j]) begin
            found = 1'b0;
            for (int e = 0; e < EDGES; e++) begin
              found |= !edge_free[proc][e] && (edge_acc_q[proc][e] == acc) &&
                  (edge_parity_q[proc][e] == open_parity_q[proc][acc]) &&
                  (edge_rank_q[proc][e] == layer.rank[j]);
            end
            choice_held[proc] &= found;
          end
        end
      end
      for (int q = 0; q < 2; q++) begin
        queued = u_top.g_proc[proc].u_window_proc.u_walk.queue_q[q];
        if ((u_top.g_proc[proc].u_window_proc.u_walk.queue_level == 2'd2) ||
            ((u_top.g_proc[proc].u_window_proc.u_walk.queue_level == 2'd1) &&
             (u_top.g_proc[proc].u_window_proc.u_walk.queue_read_addr == 1'(q)))) begin
          choice_held[proc] &= (queued.live_count == COUNT_W'($countones(queued.live)));
          for (int j = 0; j < LAYER_MAX; j++) begin
            if (queued.live[j]) begin
              choice_held[proc] &= (COUNT_W'(queued.rank[j]) < queued.live_count);
              for (int i = 0; i < j; i++) begin
                if (queued.live[i]) begin
                  choice_held[proc] &= (queued.rank[i] != queued.rank[j]);
                end
              end
            end
          end
        end
      end
      if (u_top.g_proc[proc].u_window_proc.u_issue.choice_q.valid) begin
        choice_held[proc] &= u_top.g_proc[proc].u_window_proc.u_walk.walk_issue_valid &&
            layer.live[u_top.g_proc[proc].u_window_proc.u_issue.choice_q.entry] &&
            !issued[u_top.g_proc[proc].u_window_proc.u_issue.choice_q.entry] &&
            (u_top.g_proc[proc].u_window_proc.u_issue.choice_q.rank ==
             layer.rank[u_top.g_proc[proc].u_window_proc.u_issue.choice_q.entry]) &&
            (u_top.g_proc[proc].u_window_proc.u_issue.choice_q.live_count == layer.live_count) &&
            (u_top.g_proc[proc].u_window_proc.u_issue.choice_q.first == (issued == '0)) &&
            (u_top.g_proc[proc].u_window_proc.u_issue.choice_q.last ==
             ((layer.live & ~issued & ~(LAYER_MAX'(1) << u_top.g_proc[proc].u_window_proc.u_issue.choice_q.entry)) == '0));
      end
    end
  end


  always_comb begin
    if (started_q && u_top.rst_n_sync) begin
      w_blocks_held : assert (blocks_held);
      w_stages_held : assert (stages_held == '1);
      w_layers_held : assert (layers_held == '1);
      w_choice_held : assert (choice_held == '1);
      w_finish_held : assert (finish_held == '1);
    end
  end


  // Soft bins: the bin buffer holds the slots and soft flags of positions 0 to 2, one shift
  // behind the window while the store's shift pulse is high, and processor 0 finds its own
  // round's bins for every read of a soft measurement block from the check round at position 0
  typedef struct packed {
    logic             round;
    logic [EXP_W-1:0] experiment;
    logic [SEQ_W-1:0] seq;
  } cq_bin_round_t;

  cq_bin_round_t [BIN_POSITIONS-1:0] bin_loaded_q;
  logic                              bin_lag;
  logic                              bins_formed;
  logic                              soft_bins_own;

  assign bin_lag = u_top.seq_store_shift.valid;

  // Note the round whose bins each entry took at its shift
  always_ff @(posedge clk) begin
    if (!u_top.rst_n_sync) begin
      bin_loaded_q <= '0;
    end else if (u_top.seq_store_shift.valid) begin
      bin_loaded_q[0].round <= window[0].occupied && !window[0].abort_marker;
      bin_loaded_q[0].experiment <= window[0].experiment;
      bin_loaded_q[0].seq <= window[0].seq;
      for (int pos = 1; pos < BIN_POSITIONS; pos++) begin
        bin_loaded_q[pos] <= bin_loaded_q[pos-1];
      end
    end
  end

  always_comb begin
    bins_formed = 1'b1;
    for (int pos = 0; pos < WINDOW; pos++) begin
      if (!window[pos].occupied || window[pos].abort_marker) begin
        bins_formed &= !window[pos].soft_round;
      end
    end
    if (bin_lag) begin
      bins_formed &= (u_top.seq_store_shift.slot == window[0].slot) &&
          (u_top.seq_store_shift.soft_round == window[0].soft_round);
    end
    for (int pos = 0; pos < BIN_POSITIONS; pos++) begin
      int unsigned held;
      held = pos + int'(bin_lag);
      if (held < WINDOW) begin
        bins_formed &= (u_top.u_bin_buffer.entry_q[pos].slot == window[held].slot) &&
            (u_top.u_bin_buffer.entry_q[pos].soft_round == window[held].soft_round) &&
            (bin_loaded_q[pos].round == (window[held].occupied && !window[held].abort_marker));
        if (bin_loaded_q[pos].round) begin
          bins_formed &= (bin_loaded_q[pos].experiment == window[held].experiment) &&
              (bin_loaded_q[pos].seq == window[held].seq);
        end
      end
    end
  end

  always_comb begin
    cq_var_read_req_t request;
    cq_bank_t check_bank;
    request = u_top.proc_store_var_req[0];
    check_bank = u_top.g_proc[0].u_window_proc.u_issue.choice_q.check_bank;
    soft_bins_own = !(request.valid && bin_lag);
    if (request.valid && !bin_lag && window[0].occupied && (check_bank.slot == window[0].slot) &&
        (int'(request.col_block) >= DATA_BLOCKS) && (int'(request.col_block) < COL_BLOCKS)) begin
      for (int pos = 0; pos < WINDOW; pos++) begin
        if (window[pos].occupied && window[pos].valid && window[pos].soft_round &&
            (window[pos].slot == request.bank.slot)) begin
          soft_bins_own &= (pos < BIN_POSITIONS) && u_top.bin_proc_hit &&
              (u_top.u_bin_buffer.entry_match == BIN_POSITIONS'(1 << pos));
          if (pos < BIN_POSITIONS) begin
            soft_bins_own &= bin_loaded_q[pos].round &&
                (bin_loaded_q[pos].experiment == window[pos].experiment) &&
                (bin_loaded_q[pos].seq == window[pos].seq);
          end
        end
      end
    end
  end

  always_comb begin
    if (started_q && u_top.rst_n_sync) begin
      h_bins_formed : assert (bins_formed);
      a_soft_bins_own : assert (soft_bins_own);
    end
  end

endmodule
