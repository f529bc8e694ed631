// Table check slot-time bound

module cq_cfg_slot_check
  import cq_pkg::*;
  import cq_proc_pkg::ACC_REUSE_LEFT;
  import cq_proc_pkg::EDGE_DEPTH;
  import cq_proc_pkg::lowest;
(
    input logic clk,
    input logic rst_n,

    input cq_slot_table_t cfg_slot_table,
    input logic           cfg_slot_memory3,
    input logic           cfg_slot_start,

    output logic slot_cfg_done,
    output logic slot_cfg_over
);

  localparam int unsigned POSITIONS = BLOCK_ROWS * SPAN;
  localparam int unsigned POSN_W = $clog2(POSITIONS);
  localparam int unsigned STEP_W = (SPAN > 1) ? $clog2(SPAN) : 1;
  localparam int unsigned SEQ_COUNT = 8;
  localparam int unsigned REACH_W = ((OFFSET_W > COUPLING_W) ? OFFSET_W : COUPLING_W) + 1;
  localparam int unsigned STALL_W = 6;
  localparam int unsigned PICKS = 3;
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(BLOCK_ROWS - 1);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(SPAN - 1);

  // Memory-3 terms: walks, neighbour pairs per walk and their widths
  localparam int unsigned WALKS = SEQ_COUNT;
  localparam int unsigned WALK_W = 3;
  localparam int unsigned PAIRS = 3;
  localparam int unsigned PAIR_W = 2;
  localparam int unsigned READS_W = $clog2(BLOCK_ROWS * SPAN * LAYER_MAX + 1);
  localparam int unsigned RELATIVE_W = $clog2(2 * SPAN + COUPLING + 1);
  localparam int unsigned TERM_W = SLOT_SUM_W + 1;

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

  typedef cq_slot_entry_t [LAYER_MAX-1:0] cq_slot_row_t;

  // A live layer as the memory-3 terms keep it
  typedef struct packed {
    logic valid;
    logic [ROW_W-1:0] row;
    logic [OFFSET_W-1:0] offset;
    logic [LAYER_MAX-1:0] live;
    logic descending;
    logic next_valid;
    logic [ROW_W-1:0] next_row;
    logic [OFFSET_W-1:0] next_offset;
  } cq_layer_ref_t;

  // One layer of the walk and the layer that follows it in walk order
  typedef struct packed {
    logic valid;
    logic [ROW_W-1:0] row;
    logic [OFFSET_W-1:0] offset;
    logic [POSN_W-1:0] position;
    logic [LAYER_MAX-1:0] live;
    logic descending;
    logic next_valid;
    logic [ROW_W-1:0] next_row;
    logic [OFFSET_W-1:0] next_offset;
  } cq_check_layer_t;

  // Sequence flags that travel with each position
  typedef struct packed {
    logic valid;
    logic phase_b;
    logic side;
    logic last_proc;
    logic sequence_end;
    logic check_end;
  } cq_check_ctrl_t;

  // Walk counters
  logic                                                  running_q;
  logic            [           2:0]                      sequence_q;
  logic            [     ROW_W-1:0]                      row_q;
  logic            [    STEP_W-1:0]                      step_q;
  logic            [    POSN_W-1:0]                      position_q;
  cq_check_layer_t                                       previous_q;
  cq_check_layer_t                                       older_q;

  // Stage 0
  cq_phase_e                                             phase;
  cq_check_ctrl_t                                        ctrl_s0;
  cq_check_layer_t                                       layer_s0;
  cq_check_layer_t                                       previous_s0;
  cq_check_layer_t                                       older_s0;
  cq_slot_row_t                                          row_s0;
  logic            [    STEP_W-1:0]                      next_step;

  // Stage 1
  cq_check_ctrl_t                                        ctrl_s1_q;
  // verilator lint_off UNUSEDSIGNAL
  // Each layer of a stage needs only some of the fields that the walk records
  cq_check_layer_t                                       layer_s1_q;
  cq_check_layer_t                                       previous_s1_q;
  cq_check_layer_t                                       older_s1_q;
  // verilator lint_on UNUSEDSIGNAL
  cq_slot_row_t                                          layer_row;
  cq_slot_row_t                                          previous_row;
  cq_slot_row_t                                          older_row;
  cq_slot_row_t                                          older_next_row;
  logic            [ LAYER_MAX-1:0]                      depend;
  logic            [ LAYER_MAX-1:0]                      older_shared;
  logic            [ LAYER_MAX-1:0][      LAYER_MAX-1:0] older_before;
  logic            [ LAYER_MAX-1:0][      LAYER_MAX-1:0] older_match;
  logic            [ LAYER_MAX-1:0][COUPLING_W+CB_W-1:0] older_key;

  // Stage 2
  cq_check_ctrl_t                                        ctrl_s2_q;
  logic                                                  layer_valid_s2_q;
  logic                                                  previous_valid_s2_q;
  logic                                                  older_valid_s2_q;
  logic                                                  adjacent_s2_q;
  logic                                                  end_wait_s2_q;
  logic            [ LAYER_MAX-1:0]                      layer_live_s2_q;
  logic            [ LAYER_MAX-1:0]                      previous_live_s2_q;
  logic            [ LAYER_MAX-1:0]                      older_live_s2_q;
  logic            [ LAYER_MAX-1:0]                      depend_s2_q;
  logic            [ LAYER_MAX-1:0]                      older_shared_s2_q;
  logic            [ LAYER_MAX-1:0][      LAYER_MAX-1:0] older_before_s2_q;
  logic            [ LAYER_MAX-1:0][      LAYER_MAX-1:0] older_match_s2_q;
  logic            [ LAYER_MAX-1:0][        COUNT_W-1:0] older_rank;
  logic            [     PICKS-1:0][      LAYER_MAX-1:0] pick;
  logic            [     PICKS-1:0][      LAYER_MAX-1:0] pick_word;

  // Stage 3
  cq_check_ctrl_t                                        ctrl_s3_q;
  logic                                                  layer_valid_s3_q;
  logic                                                  previous_valid_s3_q;
  logic                                                  older_valid_s3_q;
  logic                                                  adjacent_s3_q;
  logic                                                  end_wait_s3_q;
  logic            [   COUNT_W-1:0]                      layer_count_s3_q;
  logic            [   COUNT_W-1:0]                      previous_count_s3_q;
  logic            [   COUNT_W-1:0]                      older_count_s3_q;
  logic            [   COUNT_W-1:0]                      depend_count_s3_q;
  logic            [ LAYER_MAX-1:0][        COUNT_W-1:0] older_rank_s3_q;
  logic            [     PICKS-1:0][      LAYER_MAX-1:0] pick_word_s3_q;
  logic            [   STALL_W-1:0]                      shared_wait;
  logic            [   STALL_W-1:0]                      refused_wait;
  logic            [   STALL_W-1:0]                      backlog;

  // Stage 4
  // verilator lint_off UNUSEDSIGNAL
  // The last stage no longer needs the side and the walk's entry set
  cq_check_ctrl_t                                        ctrl_s4_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                  layer_valid_s4_q;
  logic                                                  previous_valid_s4_q;
  logic                                                  end_wait_s4_q;
  logic            [   COUNT_W-1:0]                      layer_count_s4_q;
  logic            [   STALL_W-1:0]                      shared_wait_s4_q;
  logic            [   STALL_W-1:0]                      refused_wait_s4_q;
  logic            [   STALL_W-1:0]                      backlog_s4_q;

  // Sums
  logic            [SLOT_SUM_W-1:0]                      phase_sum_q;
  logic            [   STALL_W-1:0]                      last_backlog_q;
  logic                                                  last_end_wait_q;
  logic            [SLOT_SUM_W-1:0]                      phase_sum_next;
  logic            [   STALL_W-1:0]                      last_backlog_next;
  logic                                                  last_end_wait_next;
  logic            [SLOT_SUM_W-1:0]                      phase_figure;
  logic            [SLOT_SUM_W-1:0]                      largest_a_q;
  logic            [SLOT_SUM_W-1:0]                      largest_b_q;
  logic                                                  done_q;

  // Head and tail of every walk
  logic            [    WALK_W-1:0]                      walk_s1;
  logic                                                  walk_first_s1;
  logic            [   COUNT_W-1:0]                      live_count_s1;
  logic            [   COUNT_W-1:0]                      unshared_s1;
  logic            [           1:0]                      seen_s1;
  logic            [   READS_W-1:0]                      reads_s1;
  logic                                                  zero_seen_s1;
  cq_layer_ref_t                                         layer_ref_s1;
  logic            [           1:0]                      seen_q;
  logic            [   READS_W-1:0]                      reads_q;
  logic                                                  zero_seen_q;
  cq_layer_ref_t   [     WALKS-1:0]                      head_q;
  cq_layer_ref_t   [     WALKS-1:0]                      tail_q;
  cq_layer_ref_t   [     WALKS-1:0]                      before_tail_q;
  logic            [     WALKS-1:0][        COUNT_W-1:0] second_count_q;
  logic            [     WALKS-1:0][        COUNT_W-1:0] second_unshared_q;
  logic            [     WALKS-1:0][        READS_W-1:0] zero_reads_q;
  logic            [     WALKS-1:0][        STALL_W-1:0] tail_backlog_q;
  logic            [     WALKS-1:0][     SLOT_SUM_W-1:0] walk_figure_q;
  logic            [    WALK_W-1:0]                      walk_s4;

  // Neighbour pass
  logic                                                  pair_run_q;
  logic            [    WALK_W-1:0]                      pair_walk_q;
  logic            [    PAIR_W-1:0]                      pair_index_q;
  logic                                                  pair_exists;
  logic                                                  pair_down;
  logic            [    WALK_W-1:0]                      pair_neighbour;
  logic                                                  pair_valid_x1_q;
  logic                                                  pair_last_x1_q;
  logic            [    WALK_W-1:0]                      pair_walk_x1_q;
  logic                                                  pair_down_x1_q;
  logic                                                  pair_shifted_x1_q;
  logic            [   STALL_W-1:0]                      pair_backlog_x1_q;
  logic                                                  pair_present_x1_q;
  // verilator lint_off UNUSEDSIGNAL
  // The pair stage needs only some fields of each recorded layer
  cq_layer_ref_t                                         pair_head_x1_q;
  cq_layer_ref_t                                         pair_tail_x1_q;
  cq_layer_ref_t                                         pair_before_x1_q;
  // verilator lint_on UNUSEDSIGNAL
  cq_slot_row_t                                          pair_head_row_x1_q;
  cq_slot_row_t                                          pair_tail_row_x1_q;
  cq_slot_row_t                                          pair_before_row_x1_q;
  cq_slot_row_t                                          pair_next_row_x1_q;
  logic            [ LAYER_MAX-1:0][        COUNT_W-1:0] pair_tail_rank;
  logic            [ LAYER_MAX-1:0][      LAYER_MAX-1:0] pair_tail_hit;
  logic            [ LAYER_MAX-1:0]                      pair_before_hit;
  logic            [ LAYER_MAX-1:0][        COUNT_W-1:0] pair_reads_before;
  logic                                                  pair_valid_x2_q;
  logic                                                  pair_last_x2_q;
  logic            [    WALK_W-1:0]                      pair_walk_x2_q;
  logic                                                  pair_present_x2_q;
  logic            [   STALL_W-1:0]                      pair_backlog_x2_q;
  logic            [   COUNT_W-1:0]                      pair_head_count_x2_q;
  logic            [   COUNT_W-1:0]                      pair_tail_count_x2_q;
  logic            [ LAYER_MAX-1:0][        COUNT_W-1:0] pair_tail_rank_x2_q;
  logic            [ LAYER_MAX-1:0][      LAYER_MAX-1:0] pair_tail_hit_x2_q;
  logic            [ LAYER_MAX-1:0]                      pair_before_hit_x2_q;
  logic            [ LAYER_MAX-1:0][        COUNT_W-1:0] pair_reads_before_x2_q;
  logic            [   STALL_W-1:0]                      pair_wait;
  logic                                                  pair_valid_x3_q;
  logic                                                  pair_last_x3_q;
  logic            [    WALK_W-1:0]                      pair_walk_x3_q;
  logic            [   STALL_W-1:0]                      pair_wait_x3_q;
  logic            [     WALKS-1:0][        STALL_W-1:0] barrier_wait_q;

  // Memory-3 bound
  logic            [     WALKS-1:0][        STALL_W-1:0] walk_hold;
  logic                                                  pair_done_q;
  logic                                                  total_done_q;
  logic            [     WALKS-1:0][     SLOT_SUM_W-1:0] walk_total_q;
  logic            [     WALKS-1:0][        STALL_W-1:0] walk_floor_q;
  logic            [SLOT_SUM_W-1:0]                      memory3_bound;
  logic                                                  memory3_done_q;
  logic                                                  memory3_over_q;

  // Read one row of one side
  function automatic cq_slot_row_t table_row_of(input cq_slot_table_t image, input logic side,
                                                input logic [ROW_W-1:0] row);
    cq_slot_row_t result;
    result = '0;
    for (int unsigned s = 0; s < NUM_SIDES; s++) begin
      for (int unsigned r = 0; r < BLOCK_ROWS; r++) begin
        if (side == 1'(s) && row == ROW_W'(r)) begin
          result = image[s][r];
        end
      end
    end
    return result;
  endfunction

  // Two entries of layers at the given offsets read the same word
  // verilator lint_off UNUSEDSIGNAL
  // The valid bits are tested by the callers
  function automatic logic same_word(
      input logic [OFFSET_W-1:0] offset_a, input cq_slot_entry_t entry_a,
      input logic [OFFSET_W-1:0] offset_b, input cq_slot_entry_t entry_b);
    return (REACH_W'(offset_a) + REACH_W'(entry_a.coupling) ==
            REACH_W'(offset_b) + REACH_W'(entry_b.coupling)) &&
        (entry_a.col_block == entry_b.col_block);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Step through the positions of the eight walks
  assign phase = sequence_q[0] ? PHASE_B : PHASE_A;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      sequence_q <= '0;
      row_q <= '0;
      step_q <= '0;
      position_q <= '0;
    end else if (cfg_slot_start) begin
      running_q <= 1'b1;
      sequence_q <= '0;
      row_q <= '0;
      step_q <= '0;
      position_q <= '0;
    end else if (running_q) begin
      if (step_q != LAST_STEP) begin
        step_q <= step_q + 1'b1;
        position_q <= position_q + 1'b1;
      end else if (row_q != LAST_ROW) begin
        step_q <= '0;
        row_q <= row_q + 1'b1;
        position_q <= position_q + 1'b1;
      end else begin
        step_q <= '0;
        row_q <= '0;
        position_q <= '0;
        sequence_q <= sequence_q + 1'b1;
        if (sequence_q == 3'(SEQ_COUNT - 1)) begin
          running_q <= 1'b0;
        end
      end
    end
  end

  // Describe the current position, its live entries and the position after it
  assign next_step = (step_q == LAST_STEP) ? '0 : step_q + 1'b1;

  always_comb begin
    ctrl_s0.valid = running_q;
    ctrl_s0.phase_b = sequence_q[0];
    ctrl_s0.side = sequence_q[1];
    ctrl_s0.last_proc = sequence_q[2];
    ctrl_s0.sequence_end = (row_q == LAST_ROW) && (step_q == LAST_STEP);
    ctrl_s0.check_end = ctrl_s0.sequence_end && (sequence_q == 3'(SEQ_COUNT - 1));

    row_s0 = table_row_of(cfg_slot_table, sequence_q[1], row_q);
    layer_s0 = '0;
    layer_s0.row = row_q;
    layer_s0.offset = phase_offset(phase, int'(step_q));
    layer_s0.position = position_q;
    for (int j = 0; j < LAYER_MAX; j++) begin
      layer_s0.live[j] = row_s0[j].valid && (!sequence_q[2] ||
          (REACH_W'(layer_s0.offset) + REACH_W'(row_s0[j].coupling) <= REACH_W'(SPAN - 1)));
    end
    layer_s0.valid = running_q && (layer_s0.live != '0);
    layer_s0.descending = (phase_offset(phase, int'(next_step)) > layer_s0.offset);
    layer_s0.next_valid = !ctrl_s0.sequence_end;
    layer_s0.next_row = (step_q == LAST_STEP) ? row_q + 1'b1 : row_q;
    layer_s0.next_offset = phase_offset(phase, int'(next_step));

    previous_s0 = (position_q == '0) ? '0 : previous_q;
    older_s0 = (position_q == '0) ? '0 : older_q;
  end

  // Remember the last two live layers of the walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_q <= '0;
      older_q <= '0;
    end else if (running_q) begin
      if (layer_s0.valid) begin
        previous_q <= layer_s0;
        older_q <= previous_s0;
      end else if (position_q == '0) begin
        previous_q <= '0;
        older_q <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_s1_q <= '0;
      layer_s1_q <= '0;
      previous_s1_q <= '0;
      older_s1_q <= '0;
    end else begin
      ctrl_s1_q <= ctrl_s0;
      if (running_q) begin
        layer_s1_q <= layer_s0;
        previous_s1_q <= previous_s0;
        older_s1_q <= older_s0;
      end
    end
  end

  // Compare the words of the layer with the two layers before it, and those of the older layer
  // with the layer that followed it in walk order, which decides its write-back order
  always_comb begin
    layer_row = table_row_of(cfg_slot_table, ctrl_s1_q.side, layer_s1_q.row);
    previous_row = table_row_of(cfg_slot_table, ctrl_s1_q.side, previous_s1_q.row);
    older_row = table_row_of(cfg_slot_table, ctrl_s1_q.side, older_s1_q.row);
    older_next_row = table_row_of(cfg_slot_table, ctrl_s1_q.side, older_s1_q.next_row);

    // Order by coupling, falling when the next layer of the walk sits higher, then column block
    for (int j = 0; j < LAYER_MAX; j++) begin
      older_key[j] = {
        older_row[j].coupling ^ {COUPLING_W{older_s1_q.descending}}, older_row[j].col_block
      };
    end
    for (int j = 0; j < LAYER_MAX; j++) begin
      depend[j] = 1'b0;
      older_shared[j] = 1'b0;
      for (int i = 0; i < LAYER_MAX; i++) begin
        if (layer_s1_q.live[j] && previous_s1_q.live[i] && same_word(
                previous_s1_q.offset, previous_row[i], layer_s1_q.offset, layer_row[j]
            )) begin
          depend[j] = 1'b1;
        end
        if (older_s1_q.next_valid && older_next_row[i].valid && same_word(
                older_s1_q.next_offset, older_next_row[i], older_s1_q.offset, older_row[j]
            )) begin
          older_shared[j] = 1'b1;
        end
        older_before[j][i] = (older_key[i] < older_key[j]) ||
            ((older_key[i] == older_key[j]) && (i < j));
        older_match[j][i] = older_s1_q.live[i] &&
            same_word(older_s1_q.offset, older_row[i], layer_s1_q.offset, layer_row[j]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_s2_q <= '0;
      layer_valid_s2_q <= 1'b0;
      previous_valid_s2_q <= 1'b0;
      older_valid_s2_q <= 1'b0;
      adjacent_s2_q <= 1'b0;
      end_wait_s2_q <= 1'b0;
      layer_live_s2_q <= '0;
      previous_live_s2_q <= '0;
      older_live_s2_q <= '0;
      depend_s2_q <= '0;
      older_shared_s2_q <= '0;
      older_before_s2_q <= '0;
      older_match_s2_q <= '0;
    end else begin
      ctrl_s2_q <= ctrl_s1_q;
      if (ctrl_s1_q.valid) begin
        layer_valid_s2_q <= layer_s1_q.valid;
        previous_valid_s2_q <= previous_s1_q.valid;
        older_valid_s2_q <= older_s1_q.valid;
        adjacent_s2_q <= (previous_s1_q.position + 1'b1 == layer_s1_q.position);
        end_wait_s2_q <= ctrl_s1_q.last_proc && !ctrl_s1_q.phase_b &&
            (layer_s1_q.offset == OFFSET_W'(SPAN - 1));
        layer_live_s2_q <= layer_s1_q.live;
        previous_live_s2_q <= previous_s1_q.live;
        older_live_s2_q <= older_s1_q.live;
        depend_s2_q <= depend;
        older_shared_s2_q <= older_shared;
        older_before_s2_q <= older_before;
        older_match_s2_q <= older_match;
      end
    end
  end

  // Record the first two and the last two live layers of each walk, and the reads before its
  // first layer at offset 0
  assign walk_s1 = {ctrl_s1_q.last_proc, ctrl_s1_q.side, ctrl_s1_q.phase_b};
  assign walk_first_s1 = (layer_s1_q.position == '0);
  assign live_count_s1 = COUNT_W'($countones(layer_s1_q.live));
  assign unshared_s1 = live_count_s1 - COUNT_W'($countones(depend));
  assign seen_s1 = walk_first_s1 ? '0 : seen_q;
  assign reads_s1 = walk_first_s1 ? '0 : reads_q;
  assign zero_seen_s1 = walk_first_s1 ? 1'b0 : zero_seen_q;
  assign layer_ref_s1 = '{
          valid: 1'b1,
          row: layer_s1_q.row,
          offset: layer_s1_q.offset,
          live: layer_s1_q.live,
          descending: layer_s1_q.descending,
          next_valid: layer_s1_q.next_valid,
          next_row: layer_s1_q.next_row,
          next_offset: layer_s1_q.next_offset
      };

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
    end else if (ctrl_s1_q.valid) begin
      seen_q <= seen_s1;
      reads_q <= reads_s1;
      zero_seen_q <= zero_seen_s1;
      if (walk_first_s1) begin
        head_q[walk_s1] <= '0;
        tail_q[walk_s1] <= '0;
        before_tail_q[walk_s1] <= '0;
        second_count_q[walk_s1] <= '0;
        second_unshared_q[walk_s1] <= '0;
        zero_reads_q[walk_s1] <= '1;
      end
      if (layer_s1_q.valid) begin
        if (seen_s1 == 2'd0) begin
          head_q[walk_s1] <= layer_ref_s1;
        end
        if (seen_s1 == 2'd1) begin
          second_count_q[walk_s1] <= live_count_s1;
          second_unshared_q[walk_s1] <= unshared_s1;
        end
        if (seen_s1 != 2'd2) begin
          seen_q <= seen_s1 + 2'd1;
        end
        tail_q[walk_s1] <= layer_ref_s1;
        before_tail_q[walk_s1] <= walk_first_s1 ? '0 : tail_q[walk_s1];
        if (!zero_seen_s1 && (layer_s1_q.offset == '0)) begin
          zero_seen_q <= 1'b1;
          zero_reads_q[walk_s1] <= reads_s1;
        end
        reads_q <= reads_s1 + READS_W'(live_count_s1);
      end
    end
  end

  // Rank the older layer's words in write-back order, pick the first three reads of the layer
  // that do not wait for the previous layer, and find the older layer's entry of each
  always_comb begin
    logic [LAYER_MAX-1:0] free;
    for (int j = 0; j < LAYER_MAX; j++) begin
      logic [LAYER_MAX-1:0] earlier;
      for (int i = 0; i < LAYER_MAX; i++) begin
        earlier[i] = older_live_s2_q[i] && ((older_shared_s2_q[i] && !older_shared_s2_q[j]) ||
            ((older_shared_s2_q[i] == older_shared_s2_q[j]) && older_before_s2_q[j][i]));
      end
      older_rank[j] = COUNT_W'($countones(earlier));
    end
    free = layer_live_s2_q & ~depend_s2_q;
    for (int p = 0; p < PICKS; p++) begin
      pick[p] = lowest(free);
      free = free & ~pick[p];
      for (int i = 0; i < LAYER_MAX; i++) begin
        pick_word[p][i] = 1'b0;
        for (int j = 0; j < LAYER_MAX; j++) begin
          if (pick[p][j] && older_match_s2_q[j][i]) begin
            pick_word[p][i] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_s3_q <= '0;
      layer_valid_s3_q <= 1'b0;
      previous_valid_s3_q <= 1'b0;
      older_valid_s3_q <= 1'b0;
      adjacent_s3_q <= 1'b0;
      end_wait_s3_q <= 1'b0;
      layer_count_s3_q <= '0;
      previous_count_s3_q <= '0;
      older_count_s3_q <= '0;
      depend_count_s3_q <= '0;
      older_rank_s3_q <= '0;
      pick_word_s3_q <= '0;
    end else begin
      ctrl_s3_q <= ctrl_s2_q;
      if (ctrl_s2_q.valid) begin
        layer_valid_s3_q <= layer_valid_s2_q;
        previous_valid_s3_q <= previous_valid_s2_q;
        older_valid_s3_q <= older_valid_s2_q;
        adjacent_s3_q <= adjacent_s2_q;
        end_wait_s3_q <= end_wait_s2_q;
        layer_count_s3_q <= COUNT_W'($countones(layer_live_s2_q));
        previous_count_s3_q <= COUNT_W'($countones(previous_live_s2_q));
        older_count_s3_q <= COUNT_W'($countones(older_live_s2_q));
        depend_count_s3_q <= COUNT_W'($countones(depend_s2_q));
        older_rank_s3_q <= older_rank;
        pick_word_s3_q <= pick_word;
      end
    end
  end

  // Form the three waits of the layer
  always_comb begin
    logic signed [STALL_W:0] unshared;
    logic signed [STALL_W:0] wait_value;
    logic signed [STALL_W:0] larger_count;
    logic signed [STALL_W:0] refused;
    logic signed [STALL_W:0] left;

    // Wait for the words shared with the previous layer
    unshared = (STALL_W + 1)'(layer_count_s3_q) - (STALL_W + 1)'(depend_count_s3_q);
    if (adjacent_s3_q || (depend_count_s3_q == '0)) begin
      wait_value = (STALL_W + 1)'(SLOT_WRITE_LATENCY) - unshared;
    end else begin
      wait_value = (STALL_W + 1)'(SLOT_WRITE_LATENCY) + (STALL_W + 1)'(previous_count_s3_q) -
          (STALL_W + 1)'(layer_count_s3_q);
    end
    shared_wait = (previous_valid_s3_q && (wait_value > 0)) ? STALL_W'(wait_value) : '0;

    // Reads refused while the older layer writes its last words
    larger_count = (STALL_W + 1)'((previous_count_s3_q > older_count_s3_q) ?
                                  previous_count_s3_q : older_count_s3_q);
    refused_wait = '0;
    for (int p = 0; p < PICKS; p++) begin
      logic hit;
      logic [COUNT_W-1:0] rank;
      hit  = 1'b0;
      rank = '0;
      for (int i = 0; i < LAYER_MAX; i++) begin
        if (pick_word_s3_q[p][i]) begin
          hit  = 1'b1;
          rank = rank | older_rank_s3_q[i];
        end
      end
      refused = (STALL_W + 1)'(rank) + (STALL_W + 1)'(ACC_REUSE_LEFT + 1) - larger_count -
          (STALL_W + 1)'(p);
      if (older_valid_s3_q && hit && (refused > 0) && (STALL_W'(refused) > refused_wait)) begin
        refused_wait = STALL_W'(refused);
      end
    end

    // Write-back backlog that this layer leaves to the next one
    left = (STALL_W + 1)'(previous_count_s3_q) - (STALL_W + 1)'(layer_count_s3_q) -
        (STALL_W + 1)'(shared_wait);
    backlog = (previous_valid_s3_q && (left > 0)) ? STALL_W'(left) : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_s4_q <= '0;
      layer_valid_s4_q <= 1'b0;
      previous_valid_s4_q <= 1'b0;
      end_wait_s4_q <= 1'b0;
      layer_count_s4_q <= '0;
      shared_wait_s4_q <= '0;
      refused_wait_s4_q <= '0;
      backlog_s4_q <= '0;
    end else begin
      ctrl_s4_q <= ctrl_s3_q;
      if (ctrl_s3_q.valid) begin
        layer_valid_s4_q <= layer_valid_s3_q;
        previous_valid_s4_q <= previous_valid_s3_q;
        end_wait_s4_q <= end_wait_s3_q;
        layer_count_s4_q <= layer_count_s3_q;
        shared_wait_s4_q <= shared_wait;
        refused_wait_s4_q <= refused_wait;
        backlog_s4_q <= backlog;
      end
    end
  end

  assign walk_s4 = {ctrl_s4_q.last_proc, ctrl_s4_q.side, ctrl_s4_q.phase_b};

  // Add the reads and stalls of each live layer, with the backlog of the layer before it
  always_comb begin
    phase_sum_next = phase_sum_q;
    last_backlog_next = last_backlog_q;
    last_end_wait_next = last_end_wait_q;
    if (ctrl_s4_q.valid && layer_valid_s4_q) begin
      phase_sum_next = phase_sum_q + SLOT_SUM_W'(layer_count_s4_q) + SLOT_SUM_W'(shared_wait_s4_q) +
          SLOT_SUM_W'(refused_wait_s4_q) + (previous_valid_s4_q ? SLOT_SUM_W'(last_backlog_q) : '0);
      last_backlog_next = backlog_s4_q;
      last_end_wait_next = end_wait_s4_q;
    end

    // The last processor issues phase A only once the message row at the oldest position is
    // written, which its last layer does a full read-to-write latency after its last read
    phase_figure = SLOT_SUM_W'(SLOT_PHASE_CYCLES) + phase_sum_next;
    if (last_end_wait_next) begin
      phase_figure = phase_figure + SLOT_SUM_W'(SLOT_WRITE_LATENCY - 1) +
          SLOT_SUM_W'(last_backlog_next);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_sum_q <= '0;
      last_backlog_q <= '0;
      last_end_wait_q <= 1'b0;
      largest_a_q <= '0;
      largest_b_q <= '0;
      walk_figure_q <= '0;
      tail_backlog_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (cfg_slot_start) begin
        phase_sum_q <= '0;
        last_backlog_q <= '0;
        last_end_wait_q <= 1'b0;
        largest_a_q <= '0;
        largest_b_q <= '0;
      end else if (ctrl_s4_q.valid) begin
        if (ctrl_s4_q.sequence_end) begin
          phase_sum_q <= '0;
          last_backlog_q <= '0;
          last_end_wait_q <= 1'b0;
          if (!ctrl_s4_q.phase_b && (phase_figure > largest_a_q)) begin
            largest_a_q <= phase_figure;
          end
          if (ctrl_s4_q.phase_b && (phase_figure > largest_b_q)) begin
            largest_b_q <= phase_figure;
          end
          walk_figure_q[walk_s4]  <= phase_figure;
          tail_backlog_q[walk_s4] <= last_backlog_next;
        end else begin
          phase_sum_q <= phase_sum_next;
          last_backlog_q <= last_backlog_next;
          last_end_wait_q <= last_end_wait_next;
        end
        done_q <= ctrl_s4_q.check_end;
      end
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
  end

  // Step through the pairs after the walks of a memory-3 bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_run_q   <= 1'b0;
      pair_walk_q  <= '0;
      pair_index_q <= '0;
    end else if (cfg_slot_start) begin
      pair_run_q   <= 1'b0;
      pair_walk_q  <= '0;
      pair_index_q <= '0;
    end else if (done_q && cfg_slot_memory3) begin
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
      pair_valid_x1_q <= 1'b0;
      pair_last_x1_q <= 1'b0;
      pair_walk_x1_q <= '0;
      pair_down_x1_q <= 1'b0;
      pair_shifted_x1_q <= 1'b0;
      pair_backlog_x1_q <= '0;
      pair_present_x1_q <= 1'b0;
      pair_head_x1_q <= '0;
      pair_tail_x1_q <= '0;
      pair_before_x1_q <= '0;
      pair_head_row_x1_q <= '0;
      pair_tail_row_x1_q <= '0;
      pair_before_row_x1_q <= '0;
      pair_next_row_x1_q <= '0;
    end else begin
      pair_valid_x1_q <= pair_run_q && pair_exists && !cfg_slot_start;
      pair_last_x1_q <= pair_run_q && (pair_walk_q == WALK_W'(WALKS - 1)) &&
          (pair_index_q == PAIR_W'(PAIRS - 1)) && !cfg_slot_start;
      if (pair_run_q) begin
        pair_walk_x1_q <= pair_walk_q;
        pair_down_x1_q <= pair_down;
        pair_shifted_x1_q <= !pair_walk_q[0];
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
      end
    end
  end

  // Rank the neighbour's last layer in write-back order and find the words that the first layer
  // shares with it and with the layer before it
  always_comb begin
    logic [LAYER_MAX-1:0][COUPLING_W+CB_W-1:0] tail_key;
    logic [LAYER_MAX-1:0] tail_marked;
    for (int f = 0; f < LAYER_MAX; f++) begin
      tail_key[f] = {
        pair_tail_row_x1_q[f].coupling ^ {COUPLING_W{pair_tail_x1_q.descending}},
        pair_tail_row_x1_q[f].col_block
      };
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
    for (int f = 0; f < LAYER_MAX; f++) begin
      logic [LAYER_MAX-1:0] earlier;
      for (int g = 0; g < LAYER_MAX; g++) begin
        earlier[g] = pair_tail_x1_q.live[g] && (g != f) && ((tail_marked[g] && !tail_marked[f]) ||
            ((tail_marked[g] == tail_marked[f]) && ((tail_key[g] < tail_key[f]) ||
            ((tail_key[g] == tail_key[f]) && (g < f)))));
      end
      pair_tail_rank[f] = COUNT_W'($countones(earlier));
    end

    for (int e = 0; e < LAYER_MAX; e++) begin
      logic [RELATIVE_W-1:0] reader;
      reader = RELATIVE_W'(pair_head_x1_q.offset) + RELATIVE_W'(pair_head_row_x1_q[e].coupling) +
          (pair_down_x1_q ? RELATIVE_W'(SPAN) : '0);
      pair_before_hit[e] = 1'b0;
      for (int f = 0; f < LAYER_MAX; f++) begin
        logic [RELATIVE_W-1:0] tail_word;
        logic [RELATIVE_W-1:0] before_word;
        tail_word = RELATIVE_W'(pair_tail_x1_q.offset) +
            RELATIVE_W'(pair_tail_row_x1_q[f].coupling) + RELATIVE_W'(pair_shifted_x1_q) +
            (pair_down_x1_q ? '0 : RELATIVE_W'(SPAN));
        before_word = RELATIVE_W'(pair_before_x1_q.offset) +
            RELATIVE_W'(pair_before_row_x1_q[f].coupling) + RELATIVE_W'(pair_shifted_x1_q) +
            (pair_down_x1_q ? '0 : RELATIVE_W'(SPAN));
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
      pair_valid_x2_q <= 1'b0;
      pair_last_x2_q <= 1'b0;
      pair_walk_x2_q <= '0;
      pair_present_x2_q <= 1'b0;
      pair_backlog_x2_q <= '0;
      pair_head_count_x2_q <= '0;
      pair_tail_count_x2_q <= '0;
      pair_tail_rank_x2_q <= '0;
      pair_tail_hit_x2_q <= '0;
      pair_before_hit_x2_q <= '0;
      pair_reads_before_x2_q <= '0;
    end else begin
      pair_valid_x2_q <= pair_valid_x1_q && !cfg_slot_start;
      pair_last_x2_q <= pair_last_x1_q && !cfg_slot_start;
      pair_walk_x2_q <= pair_walk_x1_q;
      pair_present_x2_q <= pair_present_x1_q;
      pair_backlog_x2_q <= pair_backlog_x1_q;
      pair_head_count_x2_q <= COUNT_W'($countones(pair_head_x1_q.live));
      pair_tail_count_x2_q <= COUNT_W'($countones(pair_tail_x1_q.live));
      pair_tail_rank_x2_q <= pair_tail_rank;
      pair_tail_hit_x2_q <= pair_tail_hit;
      pair_before_hit_x2_q <= pair_before_hit;
      pair_reads_before_x2_q <= pair_reads_before;
    end
  end

  // Wait of the first layer at the barrier. The neighbour's last layer writes its word of rank r
  // R + B + r cycles after its last read, and the layer before it writes all of its words
  // earlier. A read q cycles into the next phase that meets such a word waits at most
  // R + B + r + 1 - GAP - q cycles. Reads after the first layer are taken to meet the last word.
  always_comb begin
    logic signed [TERM_W-1:0] lead;
    logic signed [TERM_W-1:0] base;
    base = TERM_W'(SLOT_WRITE_LATENCY) + TERM_W'(pair_backlog_x2_q) - TERM_W'(BARRIER_GAP);
    lead = base + TERM_W'(pair_tail_count_x2_q) - TERM_W'(pair_head_count_x2_q);
    for (int e = 0; e < LAYER_MAX; e++) begin
      logic signed [TERM_W-1:0] candidate;
      candidate = base - TERM_W'(pair_reads_before_x2_q[e]);
      if (pair_before_hit_x2_q[e] && (candidate > lead)) begin
        lead = candidate;
      end
      for (int f = 0; f < LAYER_MAX; f++) begin
        if (pair_tail_hit_x2_q[e][f]) begin
          candidate = base + TERM_W'(pair_tail_rank_x2_q[f]) + 1 -
              TERM_W'(pair_reads_before_x2_q[e]);
          if (candidate > lead) lead = candidate;
        end
      end
    end
    pair_wait = (pair_present_x2_q && (lead > 0)) ? STALL_W'(lead) : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_x3_q <= 1'b0;
      pair_last_x3_q  <= 1'b0;
      pair_walk_x3_q  <= '0;
      pair_wait_x3_q  <= '0;
    end else begin
      pair_valid_x3_q <= pair_valid_x2_q && !cfg_slot_start;
      pair_last_x3_q  <= pair_last_x2_q && !cfg_slot_start;
      pair_walk_x3_q  <= pair_walk_x2_q;
      pair_wait_x3_q  <= pair_wait;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      barrier_wait_q <= '0;
    end else if (cfg_slot_start) begin
      barrier_wait_q <= '0;
    end else if (pair_valid_x3_q && (pair_wait_x3_q > barrier_wait_q[pair_walk_x3_q])) begin
      barrier_wait_q[pair_walk_x3_q] <= pair_wait_x3_q;
    end
  end

  // Add the memory-3 waits to each walk. A hold that ends a fixed time after the shift delays
  // phase A by its excess over the phase's own progress. In phase B the same hold matters only
  // when phase A is shorter than it, so there it sets a floor under phase A. The barrier wait
  // and the hold each give the latest that one read may come, and issue is in order, so a walk
  // is delayed by the larger of the two, not by their sum.
  always_comb begin
    for (int w = 0; w < WALKS; w++) begin
      logic phase_b;
      logic side;
      int unsigned proc;
      logic fold_target;
      logic capture_reader;
      logic signed [TERM_W-1:0] first_count;
      logic signed [TERM_W-1:0] second_count;
      logic signed [TERM_W-1:0] second_unshared;
      logic signed [TERM_W-1:0] slack;
      logic signed [TERM_W-1:0] candidate;
      logic signed [TERM_W-1:0] fold_term;
      logic signed [TERM_W-1:0] capture_term;
      logic signed [TERM_W-1:0] hold;

      phase_b = 1'(w);
      side = 1'(w >> 1);
      proc = (w >= WALKS / 2) ? NUM_PROC - 1 : NUM_PROC - 2;
      fold_target = (SPAN * proc + SPAN - 1 >= WINDOW - COUPLING) &&
          (proc_side(proc, phase_b ? PHASE_B : PHASE_A) == side);
      capture_reader = (w < WALKS / 2) && (proc_side(0, phase_b ? PHASE_B : PHASE_A) == side);

      // Reads that the next layers can make while the first layer's finish is held: the free
      // edge words, the unshared entries of the second layer, or the whole second layer before
      // the third needs the first layer's accumulator
      first_count = TERM_W'($countones(head_q[w].live));
      second_count = TERM_W'(second_count_q[w]);
      second_unshared = TERM_W'(second_unshared_q[w]);
      slack = TERM_W'(EDGE_DEPTH) - first_count - TERM_W'(SLOT_WRITE_LATENCY);
      if (second_unshared < second_count) begin
        candidate = second_unshared - TERM_W'(SLOT_WRITE_LATENCY);
        if (candidate < slack) slack = candidate;
      end
      candidate = second_count - TERM_W'(SLOT_WRITE_LATENCY);
      if (first_count > TERM_W'(ACC_REUSE_LEFT)) begin
        candidate = candidate - first_count + TERM_W'(ACC_REUSE_LEFT);
      end
      if (candidate < slack) slack = candidate;
      if (slack < 0) slack = '0;

      fold_term = TERM_W'((side == 1'(SIDE_Z)) ? FOLD_Z_DONE : FOLD_X_DONE) - first_count -
          TERM_W'(FIRST_READ + FINISH_LAG - 1) - slack;
      capture_term = TERM_W'(CAPTURE_DONE) - TERM_W'(FIRST_READ) - TERM_W'(zero_reads_q[w]);

      hold = '0;
      if (fold_target && head_q[w].valid && (fold_term > hold)) hold = fold_term;
      if (capture_reader && (capture_term > hold)) hold = capture_term;
      walk_hold[w] = STALL_W'(hold);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_done_q  <= 1'b0;
      total_done_q <= 1'b0;
      walk_total_q <= '0;
      walk_floor_q <= '0;
    end else begin
      pair_done_q  <= pair_last_x3_q && !cfg_slot_start;
      total_done_q <= pair_done_q && !cfg_slot_start;
      if (pair_done_q) begin
        for (int w = 0; w < WALKS; w++) begin
          walk_total_q[w] <= walk_figure_q[w] + SLOT_SUM_W'(((w % 2 == 0) &&
              (walk_hold[w] > barrier_wait_q[w])) ? walk_hold[w] : barrier_wait_q[w]);
          walk_floor_q[w] <= (w % 2 == 1) ? walk_hold[w] : '0;
        end
      end
    end
  end

  // Form the memory-3 bound from the largest walk of each phase
  always_comb begin
    logic [SLOT_SUM_W-1:0] largest_a;
    logic [SLOT_SUM_W-1:0] largest_b;
    largest_a = '0;
    largest_b = '0;
    for (int w = 0; w < WALKS; w++) begin
      if ((w % 2 == 0) && (walk_total_q[w] > largest_a)) largest_a = walk_total_q[w];
      if ((w % 2 == 1) && (walk_total_q[w] > largest_b)) largest_b = walk_total_q[w];
      if (SLOT_SUM_W'(walk_floor_q[w]) > largest_a) largest_a = SLOT_SUM_W'(walk_floor_q[w]);
    end
    memory3_bound = largest_a + largest_b;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      memory3_done_q <= 1'b0;
      memory3_over_q <= 1'b0;
    end else begin
      memory3_done_q <= total_done_q && !cfg_slot_start;
      if (total_done_q) begin
        memory3_over_q <= memory3_bound > SLOT_SUM_W'(SLOT_BUDGET);
      end
    end
  end

  // Compare the slot bound with the budget once every walk is added
  always_comb begin
    if (cfg_slot_memory3) begin
      slot_cfg_done = memory3_done_q;
      slot_cfg_over = memory3_over_q;
    end else begin
      slot_cfg_done = done_q;
      slot_cfg_over = (largest_a_q + largest_b_q) > SLOT_SUM_W'(SLOT_BUDGET);
    end
  end

endmodule
