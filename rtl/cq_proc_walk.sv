// Window processor layer walk

module cq_proc_walk
  import cq_pkg::*;
  import cq_proc_pkg::*;
#(
    parameter int unsigned PROC_INDEX = 0
) (
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // Shifts are looked up again at issue
    input cq_row_table_t [NUM_SIDES-1:0][BLOCK_ROWS-1:0] cfg_walk_row,
    // verilator lint_on UNUSEDSIGNAL
    input cq_seq_proc_t seq_walk_ctrl,

    input  logic            issue_walk_pop,
    output cq_layer_t       walk_issue_layer,
    output logic            walk_issue_valid,
    output cq_layer_t       walk_issue_next_layer,
    output logic            walk_issue_next_valid,
    output cq_layer_t       walk_issue_push_layer,
    output logic            walk_issue_push,
    output cq_layer_t [1:0] walk_issue_queue,
    output logic            walk_issue_read_ptr,
    output logic            walk_top_busy
);

  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(BLOCK_ROWS - 1);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(SPAN - 1);
  localparam int unsigned REACH_W = $clog2((1 << OFFSET_W) + COUPLING);
  localparam int unsigned REACH = 1 << REACH_W;
  localparam int unsigned COUPLINGS = 1 << COUPLING_W;

  logic                                           walk_active_q;
  cq_phase_e                                      phase_q;
  logic           [     ROW_W-1:0]                row_q;
  logic           [BLOCK_ROWS-1:0]                row_select_q;
  logic           [    STEP_W-1:0]                step_q;

  logic           [  OFFSET_W-1:0]                candidate_offset;
  logic                                           candidate_side;
  // verilator lint_off UNUSEDSIGNAL
  // Liveness needs only the count, couplings and column blocks
  cq_row_table_t                                  candidate_table;
  // verilator lint_on UNUSEDSIGNAL
  cq_pos_flags_t  [     REACH-1:0]                reach_flags;
  logic           [ COUPLINGS-1:0]                coupling_live;
  logic           [ COUPLINGS-1:0]                coupling_final;
  logic           [ LAYER_MAX-1:0]                entry_live;
  logic                                           candidate_any;
  logic                                           candidate_last;
  logic                                           candidate_advance;
  logic           [  OFFSET_W-1:0]                successor_offset;
  // verilator lint_off UNUSEDSIGNAL
  // Sharing needs only the count, couplings and column blocks
  cq_row_table_t                                  successor_table;
  // verilator lint_on UNUSEDSIGNAL
  logic           [ LAYER_MAX-1:0]                candidate_shared;
  cq_slot_entry_t [ LAYER_MAX-1:0]                candidate_order;
  logic           [ LAYER_MAX-1:0][LAYER_MAX-1:0] candidate_before;
  cq_word_t       [ LAYER_MAX-1:0]                candidate_word;
  cq_word_t       [ LAYER_MAX-1:0]                prior_word;
  logic           [ LAYER_MAX-1:0]                prior_live;
  logic           [ LAYER_MAX-1:0][  ENTRY_W-1:0] prior_rank;
  logic           [ LAYER_MAX-1:0]                candidate_depend;
  logic           [ LAYER_MAX-1:0][  ENTRY_W-1:0] candidate_depend_rank;

  logic                                           candidate_descending;
  logic                                           found_valid_q;
  logic           [ LAYER_MAX-1:0]                found_shared_q;
  logic           [ LAYER_MAX-1:0][LAYER_MAX-1:0] found_before_q;
  cq_layer_t                                      found_q;
  cq_layer_t                                      found_next;
  cq_word_t       [ LAYER_MAX-1:0]                found_word_q;
  cq_layer_t                                      ranked_layer;
  logic                                           found_push;
  logic                                           found_load;

  cq_word_t       [ LAYER_MAX-1:0]                previous_word_q;
  logic           [ LAYER_MAX-1:0]                previous_live_q;
  logic           [ LAYER_MAX-1:0][  ENTRY_W-1:0] previous_rank_q;
  cq_layer_t      [           1:0]                queue_q;
  logic                                           queue_write;
  logic                                           queue_write_addr;
  logic                                           queue_read_addr;
  logic                                           queue_not_empty;
  logic                                           queue_full;
  logic           [           1:0]                queue_free;
  logic           [           1:0]                queue_level;
  logic                                           unused_queue;

  // Take the flags of the rounds that the layers can reach, a position past the window reading
  // as an empty round
  for (genvar n = 0; n < REACH; n++) begin : g_reach
    if (SPAN * PROC_INDEX + n < WINDOW) begin : g_inside
      assign reach_flags[n] = seq_walk_ctrl.window[SPAN*PROC_INDEX+n];
    end else begin : g_outside
      assign reach_flags[n] = '0;
    end
  end

  // Select a row of the table by a one-hot mask, no row for an empty mask
  function automatic cq_row_table_t selected_row(input cq_row_table_t [BLOCK_ROWS-1:0] rows,
                                                 input logic [BLOCK_ROWS-1:0] select);
    cq_row_table_t result;
    result = '0;
    for (int r = 0; r < BLOCK_ROWS; r++) begin
      if (select[r]) begin
        result = result | rows[r];
      end
    end
    return result;
  endfunction

  // Evaluate the candidate layer
  always_comb begin
    candidate_offset = phase_offset(phase_q, int'(step_q));
    candidate_side   = proc_side(PROC_INDEX, phase_q);
    candidate_table  = selected_row(cfg_walk_row[candidate_side], row_select_q);
    candidate_descending = (phase_offset(phase_q, (int'(step_q) + 1) % SPAN) > candidate_offset);

    // Liveness per coupling from the window flags
    coupling_live = '0;
    coupling_final = '0;
    for (int k = 0; k <= COUPLING; k++) begin
      coupling_live[k] = reach_flags[REACH_W'(candidate_offset)].valid &&
          reach_flags[REACH_W'(candidate_offset)+REACH_W'(k)].valid;
      coupling_final[k] = reach_flags[REACH_W'(candidate_offset)+REACH_W'(k)].final_round;
      for (int d = 0; d < COUPLING; d++) begin
        if (d < k && reach_flags[REACH_W'(candidate_offset)+REACH_W'(d)].first_round) begin
          coupling_live[k] = 1'b0;
        end
      end
    end

    // Liveness per entry
    for (int j = 0; j < LAYER_MAX; j++) begin
      entry_live[j] = (COUNT_W'(j) < candidate_table.count) &&
          coupling_live[candidate_table.entry[j].coupling] &&
          !(coupling_final[candidate_table.entry[j].coupling] &&
            (int'(candidate_table.entry[j].col_block) >= DATA_BLOCKS));
    end
  end

  // Mark the candidate's words that the next layer in walk order also reads, whether or not that
  // layer turns out live, so that write-back can put them first
  always_comb begin
    successor_offset = phase_offset(phase_q, (step_q == LAST_STEP) ? 0 : int'(step_q) + 1);
    successor_table = (step_q == LAST_STEP) ?
        selected_row(cfg_walk_row[candidate_side], row_select_q << 1) : candidate_table;
    for (int j = 0; j < LAYER_MAX; j++) begin
      candidate_shared[j] = 1'b0;
      for (int i = 0; i < LAYER_MAX; i++) begin
        if (!candidate_last && (COUNT_W'(i) < successor_table.count) &&
            (int'(successor_offset) + int'(successor_table.entry[i].coupling) ==
             int'(candidate_offset) + int'(candidate_table.entry[j].coupling)) &&
            (successor_table.entry[i].col_block == candidate_table.entry[j].col_block)) begin
          candidate_shared[j] = 1'b1;
        end
      end
    end
  end

  // Order the candidate's entries for write-back. The order is registered with the found layer
  // beside the sharing, so that ranking only combines and counts them.
  always_comb begin
    for (int j = 0; j < LAYER_MAX; j++) begin
      candidate_order[j].valid = candidate_table.entry[j].valid;
      candidate_order[j].coupling = candidate_table.entry[j].coupling;
      candidate_order[j].col_block = candidate_table.entry[j].col_block;
    end
    candidate_before = writeback_order(candidate_order, candidate_descending);
  end

  // Find the candidate's entries that wait for a write-back of the layer queued before it. That
  // layer is the found one when it leaves in this cycle, so the dependencies are registered with
  // the found layer rather than formed from it at the push, which fed a deep cone into the issue.
  always_comb begin
    for (int j = 0; j < LAYER_MAX; j++) begin
      candidate_word[j].position = POS_W'(SPAN * PROC_INDEX) + POS_W'(candidate_offset) +
          POS_W'(candidate_table.entry[j].coupling);
      candidate_word[j].col_block = candidate_table.entry[j].col_block;
    end
    if (seq_walk_ctrl.start) begin
      prior_word = previous_word_q;
      prior_live = '0;
      prior_rank = previous_rank_q;
    end else if (found_push) begin
      prior_word = found_word_q;
      prior_live = found_q.live;
      prior_rank = ranked_layer.rank;
    end else begin
      prior_word = previous_word_q;
      prior_live = previous_live_q;
      prior_rank = previous_rank_q;
    end
    candidate_depend = '0;
    candidate_depend_rank = '0;
    for (int j = 0; j < LAYER_MAX; j++) begin
      for (int i = 0; i < LAYER_MAX; i++) begin
        if (entry_live[j] && prior_live[i] && (prior_word[i] == candidate_word[j])) begin
          candidate_depend[j] = 1'b1;
          candidate_depend_rank[j] = candidate_depend_rank[j] | prior_rank[i];
        end
      end
    end
  end

  always_comb begin
    found_next = '0;
    found_next.side = candidate_side;
    found_next.row = row_q;
    found_next.position = POS_W'(SPAN * PROC_INDEX) + POS_W'(candidate_offset);
    found_next.slot = reach_flags[REACH_W'(candidate_offset)].slot;
    found_next.live = entry_live;
    found_next.depend = candidate_depend;
    found_next.depend_rank = candidate_depend_rank;
  end

  assign candidate_any = |entry_live;
  assign candidate_last = (row_q == LAST_ROW) && (step_q == LAST_STEP);
  assign found_push = found_valid_q && !queue_full;
  assign candidate_advance = walk_active_q && (!candidate_any || !found_valid_q || found_push);
  assign found_load = candidate_advance && candidate_any;

  // Step through rows and offsets. The row is also kept one-hot, so that the table select
  // needs no decode ahead of the liveness and the found-layer load.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      phase_q <= PHASE_A;
      row_q <= '0;
      row_select_q <= BLOCK_ROWS'(1);
      step_q <= '0;
    end else if (seq_walk_ctrl.start) begin
      walk_active_q <= 1'b1;
      phase_q <= seq_walk_ctrl.phase;
      row_q <= '0;
      row_select_q <= BLOCK_ROWS'(1);
      step_q <= '0;
    end else if (candidate_advance) begin
      if (candidate_last) begin
        walk_active_q <= 1'b0;
      end else if (step_q == LAST_STEP) begin
        row_q <= row_q + 1'b1;
        row_select_q <= row_select_q << 1;
        step_q <= '0;
      end else begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  // Hold the live layer found
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_valid_q <= 1'b0;
      found_shared_q <= '0;
      found_before_q <= '0;
      found_q <= '0;
      found_word_q <= '0;
    end else begin
      if (found_load) begin
        found_valid_q <= 1'b1;
      end else if (found_push) begin
        found_valid_q <= 1'b0;
      end
      if (found_load) begin
        found_q <= found_next;
        found_shared_q <= candidate_shared;
        found_before_q <= candidate_before;
        found_word_q <= candidate_word;
      end else if (seq_walk_ctrl.start) begin
        found_q.depend <= '0;
        found_q.depend_rank <= '0;
      end
    end
  end

  // Rank the live entries in write-back order, the words that the next layer reads first. Results
  // do not depend on the order, so the table's own write-back order is not used.
  always_comb begin
    ranked_layer = found_q;
    ranked_layer.live_count = COUNT_W'($countones(found_q.live));
    ranked_layer.rank = writeback_rank(found_q.live, found_shared_q, found_before_q);
  end

  // Remember the words of the last layer queued in this phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_word_q <= '0;
      previous_live_q <= '0;
      previous_rank_q <= '0;
    end else if (seq_walk_ctrl.start) begin
      previous_live_q <= '0;
    end else if (found_push) begin
      previous_word_q <= found_word_q;
      previous_live_q <= found_q.live;
      previous_rank_q <= ranked_layer.rank;
    end
  end

  // Queue two layers ahead of the issue stage. The queue is read through a pointer, so that a
  // pop, which follows the store's late ready, loads no layer register.
  cq_fifo_ctrl #(
      .DEPTH(2)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (1'b0),
      .push        (found_push),
      .pop         (issue_walk_pop),
      .write_enable(queue_write),
      .write_addr  (queue_write_addr),
      .read_addr   (queue_read_addr),
      .not_empty   (queue_not_empty),
      .full        (queue_full),
      .free        (queue_free),
      .level       (queue_level)
  );

  assign unused_queue = ^{queue_free, queue_level};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_q <= '0;
    end else if (queue_write) begin
      queue_q[queue_write_addr] <= ranked_layer;
    end
  end

  assign walk_issue_layer = queue_q[queue_read_addr];
  assign walk_issue_valid = queue_not_empty;
  assign walk_issue_next_layer = queue_q[!queue_read_addr];
  assign walk_issue_next_valid = queue_full;
  assign walk_issue_push_layer = ranked_layer;
  assign walk_issue_push = found_push;
  assign walk_issue_queue = queue_q;
  assign walk_issue_read_ptr = queue_read_addr;
  assign walk_top_busy = walk_active_q || found_valid_q || queue_not_empty;

endmodule
