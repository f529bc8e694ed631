// Table check slot-time bound

module cq_cfg_slot_check
  import cq_pkg::*;
  import cq_cfg_slot_pkg::*;
  import cq_proc_pkg::ACC_REUSE_LEFT;
  import cq_proc_pkg::lowest;
(
    input logic clk,
    input logic rst_n,

    input cq_slot_table_t cfg_slot_table,
    input logic           cfg_slot_memory3,
    input logic           cfg_slot_post,
    input logic           cfg_slot_start,

    output logic slot_cfg_done,
    output logic slot_cfg_over
);

  localparam int unsigned POSITIONS = BLOCK_ROWS * SPAN;
  localparam int unsigned POSN_W = $clog2(POSITIONS);
  localparam int unsigned STEP_W = (SPAN > 1) ? $clog2(SPAN) : 1;
  localparam int unsigned PICKS = 3;
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(BLOCK_ROWS - 1);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(SPAN - 1);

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
  logic                                            running_q;
  logic            [           2:0]                sequence_q;
  logic            [     ROW_W-1:0]                row_q;
  logic            [    STEP_W-1:0]                step_q;
  logic            [    POSN_W-1:0]                position_q;
  cq_check_layer_t                                 previous_q;
  cq_check_layer_t                                 older_q;

  // Stage 0
  cq_phase_e                                       phase;
  cq_check_ctrl_t                                  ctrl_s0;
  cq_check_layer_t                                 layer_s0;
  cq_check_layer_t                                 previous_s0;
  cq_check_layer_t                                 older_s0;
  cq_slot_row_t                                    row_s0;
  cq_slot_row_t                                    previous_row_s0;
  cq_slot_row_t                                    older_row_s0;
  cq_slot_row_t                                    older_next_row_s0;
  logic            [    STEP_W-1:0]                next_step;

  // Stage 1
  cq_check_ctrl_t                                  ctrl_s1_q;
  // verilator lint_off UNUSEDSIGNAL
  // Each layer of a stage needs only some of the fields that the walk records
  cq_check_layer_t                                 layer_s1_q;
  cq_check_layer_t                                 previous_s1_q;
  cq_check_layer_t                                 older_s1_q;
  // verilator lint_on UNUSEDSIGNAL
  cq_slot_row_t                                    layer_row_s1_q;
  cq_slot_row_t                                    previous_row_s1_q;
  cq_slot_row_t                                    older_row_s1_q;
  cq_slot_row_t                                    older_next_row_s1_q;
  logic            [ LAYER_MAX-1:0]                depend;
  logic            [ LAYER_MAX-1:0]                older_shared;
  logic            [ LAYER_MAX-1:0][LAYER_MAX-1:0] older_before;
  logic            [ LAYER_MAX-1:0][LAYER_MAX-1:0] older_match;

  // Stage 2
  cq_check_ctrl_t                                  ctrl_s2_q;
  logic                                            layer_valid_s2_q;
  logic                                            previous_valid_s2_q;
  logic                                            older_valid_s2_q;
  logic                                            adjacent_s2_q;
  logic                                            end_wait_s2_q;
  logic            [ LAYER_MAX-1:0]                layer_live_s2_q;
  logic            [ LAYER_MAX-1:0]                previous_live_s2_q;
  logic            [ LAYER_MAX-1:0]                older_live_s2_q;
  logic            [ LAYER_MAX-1:0]                depend_s2_q;
  logic            [ LAYER_MAX-1:0]                older_shared_s2_q;
  logic            [ LAYER_MAX-1:0][LAYER_MAX-1:0] older_before_s2_q;
  logic            [ LAYER_MAX-1:0][LAYER_MAX-1:0] older_match_s2_q;
  logic            [ LAYER_MAX-1:0][  COUNT_W-1:0] older_rank;
  logic            [     PICKS-1:0][LAYER_MAX-1:0] pick;
  logic            [     PICKS-1:0][LAYER_MAX-1:0] pick_word;

  // Stage 3
  cq_check_ctrl_t                                  ctrl_s3_q;
  logic                                            layer_valid_s3_q;
  logic                                            previous_valid_s3_q;
  logic                                            older_valid_s3_q;
  logic                                            adjacent_s3_q;
  logic                                            end_wait_s3_q;
  logic            [   COUNT_W-1:0]                layer_count_s3_q;
  logic            [   COUNT_W-1:0]                previous_count_s3_q;
  logic            [   COUNT_W-1:0]                older_count_s3_q;
  logic            [   COUNT_W-1:0]                depend_count_s3_q;
  logic            [ LAYER_MAX-1:0][  COUNT_W-1:0] older_rank_s3_q;
  logic            [     PICKS-1:0][LAYER_MAX-1:0] pick_word_s3_q;
  logic            [   STALL_W-1:0]                shared_wait;
  logic            [   STALL_W-1:0]                refused_wait;
  logic            [   STALL_W-1:0]                backlog;

  // Stage 4
  // verilator lint_off UNUSEDSIGNAL
  // The last stage no longer needs the side and the walk's entry set
  cq_check_ctrl_t                                  ctrl_s4_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                                            layer_valid_s4_q;
  logic                                            previous_valid_s4_q;
  logic                                            end_wait_s4_q;
  logic            [   COUNT_W-1:0]                layer_count_s4_q;
  logic            [   STALL_W-1:0]                shared_wait_s4_q;
  logic            [   STALL_W-1:0]                refused_wait_s4_q;
  logic            [   STALL_W-1:0]                backlog_s4_q;

  // Sums
  logic            [SLOT_SUM_W-1:0]                phase_sum_q;
  logic            [   STALL_W-1:0]                last_backlog_q;
  logic                                            last_end_wait_q;
  logic            [SLOT_SUM_W-1:0]                phase_sum_next;
  logic            [   STALL_W-1:0]                last_backlog_next;
  logic                                            last_end_wait_next;
  logic            [SLOT_SUM_W-1:0]                phase_figure;

  // Stage 5
  // verilator lint_off UNUSEDSIGNAL
  // The compare stage needs only the phase, the walk end and the check end
  cq_check_ctrl_t                                  ctrl_s5_q;
  // verilator lint_on UNUSEDSIGNAL
  logic            [SLOT_SUM_W-1:0]                phase_figure_s5_q;
  logic            [SLOT_SUM_W-1:0]                largest_a_q;
  logic            [SLOT_SUM_W-1:0]                largest_b_q;
  logic                                            done_q;

  // Memory-3 terms
  cq_slot_layer_t                                  slot_memory3_layer_s1;
  logic                                            slot_memory3_walk_end;
  logic            [    WALK_W-1:0]                slot_memory3_walk;
  logic                                            slot_memory3_start;
  logic                                            memory3_slot_done;
  logic                                            memory3_slot_over;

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
        if (sequence_q == WALK_W'(WALKS - 1)) begin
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
    ctrl_s0.check_end = ctrl_s0.sequence_end && (sequence_q == WALK_W'(WALKS - 1));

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

  // Select the rows that stage 1 compares here, because the side select fans out to every word
  // of the four rows and the compares do not fit behind it in one cycle
  always_comb begin
    previous_row_s0 = table_row_of(cfg_slot_table, sequence_q[1], previous_s0.row);
    older_row_s0 = table_row_of(cfg_slot_table, sequence_q[1], older_s0.row);
    older_next_row_s0 = table_row_of(cfg_slot_table, sequence_q[1], older_s0.next_row);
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
      layer_row_s1_q <= '0;
      previous_row_s1_q <= '0;
      older_row_s1_q <= '0;
      older_next_row_s1_q <= '0;
    end else begin
      ctrl_s1_q <= ctrl_s0;
      if (running_q) begin
        layer_s1_q <= layer_s0;
        previous_s1_q <= previous_s0;
        older_s1_q <= older_s0;
        layer_row_s1_q <= row_s0;
        previous_row_s1_q <= previous_row_s0;
        older_row_s1_q <= older_row_s0;
        older_next_row_s1_q <= older_next_row_s0;
      end
    end
  end

  // Compare the words of the layer with the two layers before it, and those of the older layer
  // with the layer that followed it in walk order, which decides its write-back order
  always_comb begin
    older_before = writeback_order(older_row_s1_q, older_s1_q.descending);
    for (int j = 0; j < LAYER_MAX; j++) begin
      depend[j] = 1'b0;
      older_shared[j] = 1'b0;
      for (int i = 0; i < LAYER_MAX; i++) begin
        if (layer_s1_q.live[j] && previous_s1_q.live[i] && same_word(
                previous_s1_q.offset, previous_row_s1_q[i], layer_s1_q.offset, layer_row_s1_q[j]
            )) begin
          depend[j] = 1'b1;
        end
        if (older_s1_q.next_valid && older_next_row_s1_q[i].valid && same_word(
                older_s1_q.next_offset, older_next_row_s1_q[i], older_s1_q.offset, older_row_s1_q[j]
            )) begin
          older_shared[j] = 1'b1;
        end
        older_match[j][i] = older_s1_q.live[i] &&
            same_word(older_s1_q.offset, older_row_s1_q[i], layer_s1_q.offset, layer_row_s1_q[j]);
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

  // Rank the older layer's words in write-back order, pick the first three reads of the layer
  // that do not wait for the previous layer, and find the older layer's entry of each
  always_comb begin
    logic [LAYER_MAX-1:0] free;
    logic [LAYER_MAX-1:0][ENTRY_W-1:0] rank;
    rank = writeback_rank(older_live_s2_q, older_shared_s2_q, older_before_s2_q);
    for (int j = 0; j < LAYER_MAX; j++) begin
      older_rank[j] = COUNT_W'(rank[j]);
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
    end else if (cfg_slot_start) begin
      phase_sum_q <= '0;
      last_backlog_q <= '0;
      last_end_wait_q <= 1'b0;
    end else if (ctrl_s4_q.valid) begin
      if (ctrl_s4_q.sequence_end) begin
        phase_sum_q <= '0;
        last_backlog_q <= '0;
        last_end_wait_q <= 1'b0;
      end else begin
        phase_sum_q <= phase_sum_next;
        last_backlog_q <= last_backlog_next;
        last_end_wait_q <= last_end_wait_next;
      end
    end
  end

  // Register the figure of each walk before the compare, because the sum and the compare
  // together do not fit in one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_s5_q <= '0;
      phase_figure_s5_q <= '0;
    end else begin
      ctrl_s5_q <= cfg_slot_start ? '0 : ctrl_s4_q;
      if (ctrl_s4_q.valid && ctrl_s4_q.sequence_end) begin
        phase_figure_s5_q <= phase_figure;
      end
    end
  end

  // Keep the largest figure of each phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      largest_a_q <= '0;
      largest_b_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (cfg_slot_start) begin
        largest_a_q <= '0;
        largest_b_q <= '0;
      end else if (ctrl_s5_q.valid && ctrl_s5_q.sequence_end) begin
        if (!ctrl_s5_q.phase_b && (phase_figure_s5_q > largest_a_q)) begin
          largest_a_q <= phase_figure_s5_q;
        end
        if (ctrl_s5_q.phase_b && (phase_figure_s5_q > largest_b_q)) begin
          largest_b_q <= phase_figure_s5_q;
        end
        done_q <= ctrl_s5_q.check_end;
      end
    end
  end

  // Add the barrier wait and the holds of a memory-3 bank
  always_comb begin
    slot_memory3_layer_s1.valid = ctrl_s1_q.valid;
    slot_memory3_layer_s1.walk = {ctrl_s1_q.last_proc, ctrl_s1_q.side, ctrl_s1_q.phase_b};
    slot_memory3_layer_s1.first = (layer_s1_q.position == '0);
    slot_memory3_layer_s1.layer = '{
        valid: layer_s1_q.valid,
        row: layer_s1_q.row,
        offset: layer_s1_q.offset,
        live: layer_s1_q.live,
        descending: layer_s1_q.descending,
        next_valid: layer_s1_q.next_valid,
        next_row: layer_s1_q.next_row,
        next_offset: layer_s1_q.next_offset
    };
    slot_memory3_layer_s1.depend = depend;
  end

  assign slot_memory3_walk_end = !cfg_slot_start && ctrl_s4_q.valid && ctrl_s4_q.sequence_end;
  assign slot_memory3_walk = {ctrl_s4_q.last_proc, ctrl_s4_q.side, ctrl_s4_q.phase_b};

  // Start the pair pass two cycles before the last walk's sum is known, because the first pair
  // that reads the last walk comes eight steps in
  assign slot_memory3_start = ctrl_s3_q.valid && ctrl_s3_q.check_end && cfg_slot_memory3;

  cq_cfg_slot_memory3 u_memory3 (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_slot_table       (cfg_slot_table),
      .cfg_slot_start       (cfg_slot_start),
      .cfg_slot_post        (cfg_slot_post),
      .slot_memory3_layer_s1(slot_memory3_layer_s1),
      .slot_memory3_walk_end(slot_memory3_walk_end),
      .slot_memory3_walk    (slot_memory3_walk),
      .slot_memory3_figure  (phase_figure),
      .slot_memory3_backlog (last_backlog_next),
      .slot_memory3_start   (slot_memory3_start),
      .memory3_slot_done    (memory3_slot_done),
      .memory3_slot_over    (memory3_slot_over)
  );

  // Compare the slot bound with the budget once every walk is added
  always_comb begin
    if (cfg_slot_memory3) begin
      slot_cfg_done = memory3_slot_done;
      slot_cfg_over = memory3_slot_over;
    end else begin
      slot_cfg_done = done_q;
      slot_cfg_over = bound_over(cfg_slot_post, largest_a_q, largest_b_q);
    end
  end

endmodule
