// Table check memory-3 slot terms

module cq_cfg_slot_memory3
  import cq_pkg::*;
  import cq_cfg_slot_pkg::*;
  import cq_proc_pkg::ACC_REUSE_LEFT;
  import cq_proc_pkg::EDGE_DEPTH;
(
    input logic clk,
    input logic rst_n,

    input cq_slot_table_t cfg_slot_table,
    input logic           cfg_slot_start,
    input logic           cfg_slot_post,

    input cq_slot_layer_t                  slot_memory3_layer_s1,
    input logic                            slot_memory3_walk_end,
    input logic           [    WALK_W-1:0] slot_memory3_walk,
    input logic           [SLOT_SUM_W-1:0] slot_memory3_figure,
    input logic           [   STALL_W-1:0] slot_memory3_backlog,
    input logic                            slot_memory3_start,

    output logic memory3_slot_done,
    output logic memory3_slot_over
);

  localparam int unsigned PAIRS = 3;
  localparam int unsigned PAIR_W = 2;
  localparam int unsigned READS_W = $clog2(BLOCK_ROWS * SPAN * LAYER_MAX + 1);
  localparam int unsigned RELATIVE_W = $clog2(2 * SPAN + COUPLING + 1);
  localparam int unsigned TERM_W = SLOT_SUM_W + 1;
  localparam int unsigned CANDIDATE_W = COUNT_W + 1;

  // A neighbour's last read to the first read of the next phase takes the same cycles as the
  // phase overhead (issued two cycles after the last read, start pulse, first read four later)
  localparam int unsigned BARRIER_GAP = SLOT_PHASE_CYCLES;

  // Shift to the first read of phase A, and last read of a layer to its finish (r2)
  localparam int unsigned FIRST_READ = 5;
  localparam int unsigned FINISH_LAG = 2;

  // Shift to the first cycle that the held X bank can be read and that each side's fold hold is
  // low. The drains follow their issued pulses, which come no later than the shift, within
  // PROC_DRAIN_LIMIT. The registered drain pulse and the drained flag lead to the Z capture,
  // and the X capture follows a cycle later. Each walk issues one block row a cycle through
  // four stages, Z first, and the hold falls the cycle after the last row.
  localparam int unsigned CAPTURE_Z_LAG = 2;
  localparam int unsigned FOLD_WALK_PIPE = 4;
  localparam int unsigned CAPTURE_DONE = PROC_DRAIN_LIMIT + CAPTURE_Z_LAG + 2;
  localparam int unsigned FOLD_Z_DONE =
      PROC_DRAIN_LIMIT + CAPTURE_Z_LAG + FOLD_WALK_PIPE + BLOCK_ROWS;
  localparam int unsigned FOLD_X_DONE = FOLD_Z_DONE + BLOCK_ROWS;

  // Step of the pair pass as it moves down the stages
  typedef struct packed {
    logic valid;
    logic exists;
    logic walk_end;
    logic last;
    logic [WALK_W-1:0] walk;
  } cq_pair_step_t;

  // Recorded layer
  cq_slot_layer_t                                    record_q;
  logic           [    COUNT_W-1:0]                  record_count;
  logic           [    COUNT_W-1:0]                  record_unshared;
  logic           [            1:0]                  seen_next;
  logic           [    READS_W-1:0]                  reads_next;
  logic                                              zero_seen_next;

  // Head and tail of every walk
  logic           [            1:0]                  seen_q;
  logic           [    READS_W-1:0]                  reads_q;
  logic                                              zero_seen_q;
  cq_layer_ref_t  [      WALKS-1:0]                  head_q;
  cq_layer_ref_t  [      WALKS-1:0]                  tail_q;
  cq_layer_ref_t  [      WALKS-1:0]                  before_tail_q;
  logic           [      WALKS-1:0][    COUNT_W-1:0] second_count_q;
  logic           [      WALKS-1:0][    COUNT_W-1:0] second_unshared_q;
  logic           [      WALKS-1:0][    READS_W-1:0] zero_reads_q;
  logic           [      WALKS-1:0][    STALL_W-1:0] tail_backlog_q;
  logic           [      WALKS-1:0][ SLOT_SUM_W-1:0] walk_figure_q;

  // Pair pass
  logic                                              pair_run_q;
  logic           [     WALK_W-1:0]                  pair_walk_q;
  logic           [     PAIR_W-1:0]                  pair_index_q;
  logic                                              pair_exists;
  logic                                              pair_down;
  logic           [     WALK_W-1:0]                  pair_neighbour;
  cq_pair_step_t                                     pair_step;

  // Stage 1
  cq_pair_step_t                                     step_x1_q;
  logic           [ RELATIVE_W-1:0]                  pair_reader_base_x1_q;
  logic           [ RELATIVE_W-1:0]                  pair_tail_base_x1_q;
  logic           [ RELATIVE_W-1:0]                  pair_before_base_x1_q;
  logic           [    STALL_W-1:0]                  pair_backlog_x1_q;
  logic                                              pair_present_x1_q;
  // verilator lint_off UNUSEDSIGNAL
  // The pair stage needs only some fields of each recorded layer
  cq_layer_ref_t                                     pair_head_x1_q;
  cq_layer_ref_t                                     pair_tail_x1_q;
  cq_layer_ref_t                                     pair_before_x1_q;
  // verilator lint_on UNUSEDSIGNAL
  cq_slot_row_t                                      pair_head_row_x1_q;
  cq_slot_row_t                                      pair_tail_row_x1_q;
  cq_slot_row_t                                      pair_before_row_x1_q;
  cq_slot_row_t                                      pair_next_row_x1_q;
  logic           [    COUNT_W-1:0]                  second_count_x1_q;
  logic           [    COUNT_W-1:0]                  second_unshared_x1_q;
  logic           [    READS_W-1:0]                  zero_reads_x1_q;
  logic           [  LAYER_MAX-1:0][    COUNT_W-1:0] pair_tail_rank;
  logic           [  LAYER_MAX-1:0][  LAYER_MAX-1:0] pair_tail_hit;
  logic           [  LAYER_MAX-1:0]                  pair_before_hit;
  logic           [  LAYER_MAX-1:0][    COUNT_W-1:0] pair_reads_before;

  // Stage 2
  cq_pair_step_t                                     step_x2_q;
  logic                                              pair_present_x2_q;
  logic           [    STALL_W-1:0]                  pair_backlog_x2_q;
  logic           [    COUNT_W-1:0]                  pair_head_count_x2_q;
  logic           [    COUNT_W-1:0]                  pair_tail_count_x2_q;
  logic           [  LAYER_MAX-1:0][    COUNT_W-1:0] pair_tail_rank_x2_q;
  logic           [  LAYER_MAX-1:0][  LAYER_MAX-1:0] pair_tail_hit_x2_q;
  logic           [  LAYER_MAX-1:0]                  pair_before_hit_x2_q;
  logic           [  LAYER_MAX-1:0][    COUNT_W-1:0] pair_reads_before_x2_q;
  logic                                              head_valid_x2_q;
  logic           [    COUNT_W-1:0]                  second_count_x2_q;
  logic           [    COUNT_W-1:0]                  second_unshared_x2_q;
  logic           [    READS_W-1:0]                  zero_reads_x2_q;
  logic           [  LAYER_MAX-1:0][CANDIDATE_W-1:0] pair_candidate;
  logic           [  LAYER_MAX-1:0]                  pair_candidate_valid;
  logic signed    [CANDIDATE_W-1:0]                  pair_lead_start;
  logic signed    [     TERM_W-1:0]                  pair_base;
  logic signed    [     TERM_W-1:0]                  hold_slack;
  logic signed    [     TERM_W-1:0]                  capture_term;

  // Stage 3
  cq_pair_step_t                                     step_x3_q;
  logic                                              pair_present_x3_q;
  logic           [  LAYER_MAX-1:0][CANDIDATE_W-1:0] pair_candidate_x3_q;
  logic           [  LAYER_MAX-1:0]                  pair_candidate_valid_x3_q;
  logic signed    [CANDIDATE_W-1:0]                  pair_lead_start_x3_q;
  logic signed    [     TERM_W-1:0]                  pair_base_x3_q;
  logic                                              head_valid_x3_q;
  logic           [    COUNT_W-1:0]                  head_count_x3_q;
  logic signed    [     TERM_W-1:0]                  hold_slack_x3_q;
  logic signed    [     TERM_W-1:0]                  capture_term_x3_q;
  logic           [CANDIDATE_W-1:0]                  pair_lead;
  logic           [    STALL_W-1:0]                  walk_hold;

  // Stage 4
  cq_pair_step_t                                     step_x4_q;
  logic                                              pair_present_x4_q;
  logic signed    [     TERM_W-1:0]                  pair_base_x4_q;
  logic           [CANDIDATE_W-1:0]                  pair_lead_x4_q;
  logic           [    STALL_W-1:0]                  walk_hold_x4_q;
  logic           [    STALL_W-1:0]                  pair_wait;
  logic           [    STALL_W-1:0]                  barrier_q;
  logic           [    STALL_W-1:0]                  barrier_next;

  // Stage 5
  cq_pair_step_t                                     step_x5_q;
  logic           [    STALL_W-1:0]                  barrier_x5_q;
  logic           [    STALL_W-1:0]                  walk_hold_x5_q;

  // Stage 6 and the bound
  // verilator lint_off UNUSEDSIGNAL
  // The last stage needs only the walk and its valid and last flags
  cq_pair_step_t                                     step_x6_q;
  // verilator lint_on UNUSEDSIGNAL
  logic           [ SLOT_SUM_W-1:0]                  walk_total_x6_q;
  logic           [    STALL_W-1:0]                  walk_hold_x6_q;
  logic           [ SLOT_SUM_W-1:0]                  largest_a_q;
  logic           [ SLOT_SUM_W-1:0]                  largest_b_q;
  logic                                              bound_ready_q;
  logic                                              memory3_done_q;
  logic                                              memory3_over_q;

  // Walks whose first layer finishes behind the folds of the retired round
  function automatic logic fold_target_of(input logic [WALK_W-1:0] walk);
    int unsigned proc;
    cq_phase_e   phase;
    proc  = walk[WALK_W-1] ? NUM_PROC - 1 : NUM_PROC - 2;
    phase = walk[0] ? PHASE_B : PHASE_A;
    return (SPAN * proc + SPAN - 1 >= WINDOW - COUPLING) && (proc_side(proc, phase) == walk[1]);
  endfunction

  // Walks over every entry that read the bank held for the retired round's capture
  function automatic logic capture_reader_of(input logic [WALK_W-1:0] walk);
    return !walk[WALK_W-1] && (proc_side(0, walk[0] ? PHASE_B : PHASE_A) == walk[1]);
  endfunction

  // Register each position of the walks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q <= '0;
    end else if (slot_memory3_layer_s1.valid || record_q.valid) begin
      record_q <= slot_memory3_layer_s1;
    end
  end

  // Record the first two and the last two live layers of each walk, and the reads before its
  // first layer at offset 0
  assign record_count = COUNT_W'($countones(record_q.layer.live));
  assign record_unshared = record_count - COUNT_W'($countones(record_q.depend));
  assign seen_next = record_q.first ? '0 : seen_q;
  assign reads_next = record_q.first ? '0 : reads_q;
  assign zero_seen_next = record_q.first ? 1'b0 : zero_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
      reads_q <= '0;
      zero_seen_q <= 1'b0;
      head_q <= '0;
      tail_q <= '0;
      before_tail_q <= '0;
      second_count_q <= '0;
      second_unshared_q <= '0;
      zero_reads_q <= '0;
    end else if (record_q.valid) begin
      seen_q <= seen_next;
      reads_q <= reads_next;
      zero_seen_q <= zero_seen_next;
      if (record_q.first) begin
        head_q[record_q.walk] <= '0;
        tail_q[record_q.walk] <= '0;
        before_tail_q[record_q.walk] <= '0;
        second_count_q[record_q.walk] <= '0;
        second_unshared_q[record_q.walk] <= '0;
        zero_reads_q[record_q.walk] <= '1;
      end
      if (record_q.layer.valid) begin
        if (seen_next == 2'd0) begin
          head_q[record_q.walk] <= record_q.layer;
        end
        if (seen_next == 2'd1) begin
          second_count_q[record_q.walk] <= record_count;
          second_unshared_q[record_q.walk] <= record_unshared;
        end
        if (seen_next != 2'd2) begin
          seen_q <= seen_next + 2'd1;
        end
        tail_q[record_q.walk] <= record_q.layer;
        before_tail_q[record_q.walk] <= record_q.first ? '0 : tail_q[record_q.walk];
        if (!zero_seen_next && (record_q.layer.offset == '0)) begin
          zero_seen_q <= 1'b1;
          zero_reads_q[record_q.walk] <= reads_next;
        end
        reads_q <= reads_next + READS_W'(record_count);
      end
    end
  end

  // Keep the figure and final backlog of each walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_figure_q  <= '0;
      tail_backlog_q <= '0;
    end else if (slot_memory3_walk_end) begin
      walk_figure_q[slot_memory3_walk]  <= slot_memory3_figure;
      tail_backlog_q[slot_memory3_walk] <= slot_memory3_backlog;
    end
  end

  // Pair each walk with the walks of its neighbours in the other phase, on the same side. The
  // pairs are the lower and upper neighbour of a middle processor, the oldest processor above
  // the one below it, and the one below the oldest processor.
  always_comb begin
    logic last_proc;
    logic neighbour_last;
    last_proc = pair_walk_q[2];
    pair_exists = 1'b0;
    pair_down = 1'b0;
    neighbour_last = 1'b0;
    if (!last_proc) begin
      unique case (pair_index_q)
        2'd0: begin
          pair_exists = (NUM_PROC > 2);
          pair_down   = 1'b1;
        end
        2'd1: pair_exists = (NUM_PROC > 2);
        2'd2: begin
          pair_exists = 1'b1;
          neighbour_last = 1'b1;
        end
        default: ;
      endcase
    end else if (pair_index_q == 2'd0) begin
      pair_exists = 1'b1;
      pair_down   = 1'b1;
    end
    pair_neighbour = {neighbour_last, pair_walk_q[1], !pair_walk_q[0]};

    pair_step.valid = pair_run_q && !cfg_slot_start;
    pair_step.exists = pair_exists;
    pair_step.walk_end = (pair_index_q == PAIR_W'(PAIRS - 1));
    pair_step.last = pair_step.walk_end && (pair_walk_q == WALK_W'(WALKS - 1));
    pair_step.walk = pair_walk_q;
  end

  // Step through the pairs after the walks of a memory-3 bank, one a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_run_q   <= 1'b0;
      pair_walk_q  <= '0;
      pair_index_q <= '0;
    end else if (cfg_slot_start) begin
      pair_run_q   <= 1'b0;
      pair_walk_q  <= '0;
      pair_index_q <= '0;
    end else if (slot_memory3_start) begin
      pair_run_q <= 1'b1;
    end else if (pair_run_q) begin
      if (pair_index_q != PAIR_W'(PAIRS - 1)) begin
        pair_index_q <= pair_index_q + 1'b1;
      end else begin
        pair_index_q <= '0;
        pair_walk_q  <= pair_walk_q + 1'b1;
        if (pair_walk_q == WALK_W'(WALKS - 1)) begin
          pair_run_q <= 1'b0;
        end
      end
    end
  end

  // Select the reading walk's first layer, the neighbour's last two layers and the layer that
  // follows the last one in walk order, which decides its write-back order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_x1_q <= '0;
      pair_reader_base_x1_q <= '0;
      pair_tail_base_x1_q <= '0;
      pair_before_base_x1_q <= '0;
      pair_backlog_x1_q <= '0;
      pair_present_x1_q <= 1'b0;
      pair_head_x1_q <= '0;
      pair_tail_x1_q <= '0;
      pair_before_x1_q <= '0;
      pair_head_row_x1_q <= '0;
      pair_tail_row_x1_q <= '0;
      pair_before_row_x1_q <= '0;
      pair_next_row_x1_q <= '0;
      second_count_x1_q <= '0;
      second_unshared_x1_q <= '0;
      zero_reads_x1_q <= '0;
    end else begin
      step_x1_q <= pair_step;
      if (pair_run_q) begin
        // Add the pair's word offsets here, so that the pair flags do not fan out into every
        // word compare of the next stage
        pair_reader_base_x1_q <= RELATIVE_W'(head_q[pair_walk_q].offset) +
            (pair_down ? RELATIVE_W'(SPAN) : '0);
        pair_tail_base_x1_q <= RELATIVE_W'(tail_q[pair_neighbour].offset) +
            RELATIVE_W'(!pair_walk_q[0]) + (pair_down ? '0 : RELATIVE_W'(SPAN));
        pair_before_base_x1_q <= RELATIVE_W'(before_tail_q[pair_neighbour].offset) +
            RELATIVE_W'(!pair_walk_q[0]) + (pair_down ? '0 : RELATIVE_W'(SPAN));
        pair_backlog_x1_q <= tail_backlog_q[pair_neighbour];
        pair_present_x1_q <= head_q[pair_walk_q].valid && tail_q[pair_neighbour].valid;
        pair_head_x1_q <= head_q[pair_walk_q];
        pair_tail_x1_q <= tail_q[pair_neighbour];
        pair_before_x1_q <= before_tail_q[pair_neighbour];
        pair_head_row_x1_q <= table_row_of(cfg_slot_table, pair_walk_q[1], head_q[pair_walk_q].row);
        pair_tail_row_x1_q <= table_row_of(
            cfg_slot_table, pair_walk_q[1], tail_q[pair_neighbour].row
        );
        pair_before_row_x1_q <= table_row_of(
            cfg_slot_table, pair_walk_q[1], before_tail_q[pair_neighbour].row
        );
        pair_next_row_x1_q <= table_row_of(
            cfg_slot_table, pair_walk_q[1], tail_q[pair_neighbour].next_row
        );
        second_count_x1_q <= second_count_q[pair_walk_q];
        second_unshared_x1_q <= second_unshared_q[pair_walk_q];
        zero_reads_x1_q <= zero_reads_q[pair_walk_q];
      end
    end
  end

  // Rank the neighbour's last layer in write-back order and find the words that the first layer
  // shares with it and with the layer before it
  always_comb begin
    logic [LAYER_MAX-1:0] tail_marked;
    logic [LAYER_MAX-1:0][LAYER_MAX-1:0] tail_ahead;
    logic [LAYER_MAX-1:0][ENTRY_W-1:0] tail_rank;
    for (int f = 0; f < LAYER_MAX; f++) begin
      tail_marked[f] = 1'b0;
      for (int g = 0; g < LAYER_MAX; g++) begin
        if (pair_tail_x1_q.next_valid && pair_next_row_x1_q[g].valid && same_word(
                pair_tail_x1_q.next_offset,
                pair_next_row_x1_q[g],
                pair_tail_x1_q.offset,
                pair_tail_row_x1_q[f]
            )) begin
          tail_marked[f] = 1'b1;
        end
      end
    end
    tail_ahead = writeback_order(pair_tail_row_x1_q, pair_tail_x1_q.descending);
    tail_rank  = writeback_rank(pair_tail_x1_q.live, tail_marked, tail_ahead);
    for (int f = 0; f < LAYER_MAX; f++) begin
      pair_tail_rank[f] = COUNT_W'(tail_rank[f]);
    end

    for (int e = 0; e < LAYER_MAX; e++) begin
      logic [RELATIVE_W-1:0] reader;
      reader = pair_reader_base_x1_q + RELATIVE_W'(pair_head_row_x1_q[e].coupling);
      pair_before_hit[e] = 1'b0;
      for (int f = 0; f < LAYER_MAX; f++) begin
        logic [RELATIVE_W-1:0] tail_word;
        logic [RELATIVE_W-1:0] before_word;
        tail_word = pair_tail_base_x1_q + RELATIVE_W'(pair_tail_row_x1_q[f].coupling);
        before_word = pair_before_base_x1_q + RELATIVE_W'(pair_before_row_x1_q[f].coupling);
        pair_tail_hit[e][f] = pair_head_x1_q.live[e] && pair_tail_x1_q.live[f] &&
            (tail_word == reader) &&
            (pair_tail_row_x1_q[f].col_block == pair_head_row_x1_q[e].col_block);
        if (pair_head_x1_q.live[e] && pair_before_x1_q.live[f] && (before_word == reader) &&
            (pair_before_row_x1_q[f].col_block == pair_head_row_x1_q[e].col_block)) begin
          pair_before_hit[e] = 1'b1;
        end
      end
      pair_reads_before[e] = COUNT_W'($countones(pair_head_x1_q.live & LAYER_MAX'((1 << e) - 1)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_x2_q <= '0;
      pair_present_x2_q <= 1'b0;
      pair_backlog_x2_q <= '0;
      pair_head_count_x2_q <= '0;
      pair_tail_count_x2_q <= '0;
      pair_tail_rank_x2_q <= '0;
      pair_tail_hit_x2_q <= '0;
      pair_before_hit_x2_q <= '0;
      pair_reads_before_x2_q <= '0;
      head_valid_x2_q <= 1'b0;
      second_count_x2_q <= '0;
      second_unshared_x2_q <= '0;
      zero_reads_x2_q <= '0;
    end else begin
      step_x2_q <= step_x1_q;
      step_x2_q.valid <= step_x1_q.valid && !cfg_slot_start;
      if (step_x1_q.valid) begin
        pair_present_x2_q <= pair_present_x1_q;
        pair_backlog_x2_q <= pair_backlog_x1_q;
        pair_head_count_x2_q <= COUNT_W'($countones(pair_head_x1_q.live));
        pair_tail_count_x2_q <= COUNT_W'($countones(pair_tail_x1_q.live));
        pair_tail_rank_x2_q <= pair_tail_rank;
        pair_tail_hit_x2_q <= pair_tail_hit;
        pair_before_hit_x2_q <= pair_before_hit;
        pair_reads_before_x2_q <= pair_reads_before;
        head_valid_x2_q <= pair_head_x1_q.valid;
        second_count_x2_q <= second_count_x1_q;
        second_unshared_x2_q <= second_unshared_x1_q;
        zero_reads_x2_q <= zero_reads_x1_q;
      end
    end
  end

  // Reduce each read of the first layer to one candidate. A read that meets the neighbour's
  // last layer waits for the latest of those words, rank plus one, which is never below the 0
  // of a read that meets only the layer before it. The ranks of a layer differ, so the latest
  // is taken from a mask of the ranks met rather than by comparing them.
  always_comb begin
    logic [LAYER_MAX-1:0][LAYER_MAX-1:0] rank_mask;
    for (int f = 0; f < LAYER_MAX; f++) begin
      rank_mask[f] = LAYER_MAX'(1) << pair_tail_rank_x2_q[f];
    end
    for (int e = 0; e < LAYER_MAX; e++) begin
      logic [LAYER_MAX-1:0] ranks_met;
      logic [  COUNT_W-1:0] latest;
      ranks_met = '0;
      for (int f = 0; f < LAYER_MAX; f++) begin
        if (pair_tail_hit_x2_q[e][f]) ranks_met = ranks_met | rank_mask[f];
      end
      latest = '0;
      for (int rank = 0; rank < LAYER_MAX; rank++) begin
        if (ranks_met[rank]) latest = COUNT_W'(rank + 1);
      end
      pair_candidate[e] = CANDIDATE_W'(latest) - CANDIDATE_W'(pair_reads_before_x2_q[e]);
      pair_candidate_valid[e] = (ranks_met != '0) || pair_before_hit_x2_q[e];
    end
    pair_lead_start = CANDIDATE_W'(pair_tail_count_x2_q) - CANDIDATE_W'(pair_head_count_x2_q);
    pair_base = TERM_W'(SLOT_WRITE_LATENCY) + TERM_W'(pair_backlog_x2_q) - TERM_W'(BARRIER_GAP);
  end

  // Reads that the next layers can make while the first layer's finish is held: the free
  // edge words, the unshared entries of the second layer, or the whole second layer before
  // the third needs the first layer's accumulator
  always_comb begin
    logic signed [TERM_W-1:0] first_count;
    logic signed [TERM_W-1:0] second_count;
    logic signed [TERM_W-1:0] second_unshared;
    logic signed [TERM_W-1:0] candidate;
    first_count = TERM_W'(pair_head_count_x2_q);
    second_count = TERM_W'(second_count_x2_q);
    second_unshared = TERM_W'(second_unshared_x2_q);
    hold_slack = TERM_W'(EDGE_DEPTH) - first_count - TERM_W'(SLOT_WRITE_LATENCY);
    if (second_unshared < second_count) begin
      candidate = second_unshared - TERM_W'(SLOT_WRITE_LATENCY);
      if (candidate < hold_slack) hold_slack = candidate;
    end
    candidate = second_count - TERM_W'(SLOT_WRITE_LATENCY);
    if (first_count > TERM_W'(ACC_REUSE_LEFT)) begin
      candidate = candidate - first_count + TERM_W'(ACC_REUSE_LEFT);
    end
    if (candidate < hold_slack) hold_slack = candidate;
    if (hold_slack < 0) hold_slack = '0;
    capture_term = TERM_W'(CAPTURE_DONE) - TERM_W'(FIRST_READ) - TERM_W'(zero_reads_x2_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_x3_q <= '0;
      pair_present_x3_q <= 1'b0;
      pair_candidate_x3_q <= '0;
      pair_candidate_valid_x3_q <= '0;
      pair_lead_start_x3_q <= '0;
      pair_base_x3_q <= '0;
      head_valid_x3_q <= 1'b0;
      head_count_x3_q <= '0;
      hold_slack_x3_q <= '0;
      capture_term_x3_q <= '0;
    end else begin
      step_x3_q <= step_x2_q;
      step_x3_q.valid <= step_x2_q.valid && !cfg_slot_start;
      if (step_x2_q.valid) begin
        pair_present_x3_q <= pair_present_x2_q;
        pair_candidate_x3_q <= pair_candidate;
        pair_candidate_valid_x3_q <= pair_candidate_valid;
        pair_lead_start_x3_q <= pair_lead_start;
        pair_base_x3_q <= pair_base;
        head_valid_x3_q <= head_valid_x2_q;
        head_count_x3_q <= pair_head_count_x2_q;
        hold_slack_x3_q <= hold_slack;
        capture_term_x3_q <= capture_term;
      end
    end
  end

  // Take the latest of the candidates and of the reads after the first layer
  always_comb begin
    logic [LAYER_MAX:0][CANDIDATE_W-1:0] level;
    for (int e = 0; e < LAYER_MAX; e++) begin
      level[e] = pair_candidate_valid_x3_q[e] ? pair_candidate_x3_q[e] : pair_lead_start_x3_q;
    end
    level[LAYER_MAX] = pair_lead_start_x3_q;
    for (int width = 1; width <= LAYER_MAX; width = width * 2) begin
      for (int e = 0; e + width <= LAYER_MAX; e = e + 2 * width) begin
        if ($signed(level[e+width]) > $signed(level[e])) level[e] = level[e+width];
      end
    end
    pair_lead = level[0];
  end

  // Hold of the walk's first reads or finish after the shift
  always_comb begin
    logic signed [TERM_W-1:0] fold_term;
    logic signed [TERM_W-1:0] hold;
    fold_term = TERM_W'((step_x3_q.walk[1] == 1'(SIDE_Z)) ? FOLD_Z_DONE : FOLD_X_DONE) -
        TERM_W'(head_count_x3_q) - TERM_W'(FIRST_READ + FINISH_LAG - 1) - hold_slack_x3_q;
    hold = '0;
    if (fold_target_of(step_x3_q.walk) && head_valid_x3_q && (fold_term > hold)) hold = fold_term;
    if (capture_reader_of(step_x3_q.walk) && (capture_term_x3_q > hold)) hold = capture_term_x3_q;
    walk_hold = STALL_W'(hold);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_x4_q <= '0;
      pair_present_x4_q <= 1'b0;
      pair_base_x4_q <= '0;
      pair_lead_x4_q <= '0;
      walk_hold_x4_q <= '0;
    end else begin
      step_x4_q <= step_x3_q;
      step_x4_q.valid <= step_x3_q.valid && !cfg_slot_start;
      if (step_x3_q.valid) begin
        pair_present_x4_q <= pair_present_x3_q;
        pair_base_x4_q <= pair_base_x3_q;
        pair_lead_x4_q <= pair_lead;
        walk_hold_x4_q <= walk_hold;
      end
    end
  end

  // Wait of the first layer at the barrier. The neighbour's last layer writes its word of rank r
  // R + B + r cycles after its last read, and the layer before it writes all of its words
  // earlier. A read q cycles into the next phase that meets such a word waits at most
  // R + B + r + 1 - GAP - q cycles. Reads after the first layer are taken to meet the last word.
  always_comb begin
    logic signed [TERM_W-1:0] lead;
    lead = pair_base_x4_q + TERM_W'($signed(pair_lead_x4_q));
    pair_wait = (pair_present_x4_q && (lead > 0)) ? STALL_W'(lead) : '0;
  end

  // Keep the largest wait of the walk's pairs
  always_comb begin
    barrier_next = barrier_q;
    if (step_x4_q.exists && (pair_wait > barrier_q)) begin
      barrier_next = pair_wait;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      barrier_q <= '0;
      step_x5_q <= '0;
      barrier_x5_q <= '0;
      walk_hold_x5_q <= '0;
    end else begin
      step_x5_q <= step_x4_q;
      step_x5_q.valid <= step_x4_q.valid && step_x4_q.walk_end && !cfg_slot_start;
      if (cfg_slot_start) begin
        barrier_q <= '0;
      end else if (step_x4_q.valid) begin
        barrier_q <= step_x4_q.walk_end ? '0 : barrier_next;
      end
      if (step_x4_q.valid && step_x4_q.walk_end) begin
        barrier_x5_q   <= barrier_next;
        walk_hold_x5_q <= walk_hold_x4_q;
      end
    end
  end

  // Add the memory-3 waits to each walk. A hold that ends a fixed time after the shift delays
  // phase A by its excess over the phase's own progress. In phase B the same hold matters only
  // when phase A is shorter than it, so there it sets a floor under phase A. The barrier wait
  // and the hold each give the latest that one read may come, and issue is in order, so a walk
  // is delayed by the larger of the two, not by their sum.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_x6_q <= '0;
      walk_total_x6_q <= '0;
      walk_hold_x6_q <= '0;
    end else begin
      step_x6_q <= step_x5_q;
      step_x6_q.valid <= step_x5_q.valid && !cfg_slot_start;
      if (step_x5_q.valid) begin
        walk_total_x6_q <= walk_figure_q[step_x5_q.walk] + SLOT_SUM_W'((!step_x5_q.walk[0] &&
            (walk_hold_x5_q > barrier_x5_q)) ? walk_hold_x5_q : barrier_x5_q);
        walk_hold_x6_q <= walk_hold_x5_q;
      end
    end
  end

  // Keep the largest walk of each phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      largest_a_q   <= '0;
      largest_b_q   <= '0;
      bound_ready_q <= 1'b0;
    end else begin
      bound_ready_q <= step_x6_q.valid && step_x6_q.last && !cfg_slot_start;
      if (cfg_slot_start) begin
        largest_a_q <= '0;
        largest_b_q <= '0;
      end else if (step_x6_q.valid && !step_x6_q.walk[0]) begin
        if (walk_total_x6_q > largest_a_q) begin
          largest_a_q <= walk_total_x6_q;
        end
      end else if (step_x6_q.valid) begin
        if (SLOT_SUM_W'(walk_hold_x6_q) > largest_a_q) begin
          largest_a_q <= SLOT_SUM_W'(walk_hold_x6_q);
        end
        if (walk_total_x6_q > largest_b_q) begin
          largest_b_q <= walk_total_x6_q;
        end
      end
    end
  end

  // Compare the memory-3 bound with the budget
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      memory3_done_q <= 1'b0;
      memory3_over_q <= 1'b0;
    end else begin
      memory3_done_q <= bound_ready_q && !cfg_slot_start;
      if (bound_ready_q) begin
        memory3_over_q <= bound_over(cfg_slot_post, largest_a_q, largest_b_q);
      end
    end
  end

  assign memory3_slot_done = memory3_done_q;
  assign memory3_slot_over = memory3_over_q;

endmodule
