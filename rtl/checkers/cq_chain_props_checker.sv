// Chain ordering, isolation and flush checker

module cq_chain_props_checker
  import cq_pkg::*;
#(
    localparam int unsigned FF_LEVEL_W = $clog2(FF_DEPTH + 1),
    localparam int unsigned RECORD_LEVEL_W = $clog2(RECORD_QUEUE_DEPTH + 1)
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             enable,
    input logic                                             soft_clear,
    input logic                                             clear_busy,
    input logic                                             clear_active,
    input logic                                             clear_flush,
    input cq_seq_pos_t     [        WINDOW-1:0]             seq_window,
    input logic            [               2:0]             commit_queue_count,
    input logic            [               1:0]             frame_state,
    input logic            [    FF_LEVEL_W-1:0]             ff_level,
    input logic            [RECORD_LEVEL_W-1:0]             record_level,
    input logic            [RECORD_LEVEL_W-1:0]             record_tag_level,
    input cq_round_entry_t                                  ingest_seq_head,
    input logic                                             seq_ingest_pop,
    input logic                                             shift_fire,
    input cq_seq_proc_t                                     seq_proc_ctrl,
    input logic                                             commit_obs_valid,
    input logic                                             obs_commit_ready,
    input cq_commit_t                                       commit_obs_data,
    input logic            [               2:0]             commit_state,
    input logic                                             capture_z,
    input logic                                             capture_x,
    input cq_bank_t                                         commit_store_capture_bank,
    input logic            [        SLOT_W-1:0]             commit_store_syn_slot,
    input cq_syn_folds_t                                    commit_store_fold,
    input logic            [     NUM_SIDES-1:0]             commit_store_block_valid,
    input logic            [     NUM_SIDES-1:0][SLOT_W-1:0] commit_store_block_slot,
    input logic            [     NUM_SIDES-1:0][WINDOW-1:0] commit_proc_fold_hold,
    input logic            [     NUM_SIDES-1:0][WINDOW-1:0] commit_proc_post_hold,
    input logic                                             fold_correction,
    input logic                                             post_enable,
    input logic                                             memory3,
    input cq_proc_status_t [      NUM_PROC-1:0]             proc_seq_status,
    input logic                                             record_push,
    input cq_record_t                                       record_push_data,
    input logic                                             obs_dma_record_valid,
    input logic                                             dma_obs_record_ready,
    input logic            [      NUM_PROC-1:0]             issue_accept,
    input cq_bank_t        [      NUM_PROC-1:0]             issue_var_bank,
    input cq_bank_t        [      NUM_PROC-1:0]             issue_check_bank,
    input logic                                             ff_valid,
    input logic                                             ff_ready,
    input cq_ff_payload_t                                   ff_payload
);

  localparam int unsigned EXPECT_DEPTH = 8;
  localparam int unsigned EXPECT_W = $clog2(EXPECT_DEPTH);
  localparam int unsigned FLUSH_LIMIT = WINDOW * FLUSH_INTERVAL;
  localparam int unsigned AGE_W = $clog2(FLUSH_LIMIT + 2);
  localparam logic [2:0] ENGINE_IDLE = 3'd0;
  localparam logic [2:0] ENGINE_SYN = 3'd1;
  localparam logic [1:0] FRAME_IDLE = 2'd0;
  localparam int unsigned CLEAR_WAIT_W = $clog2(CLEAR_FLUSH_LIMIT + POST_D_LIMIT + 2);
  localparam int unsigned SINCE_W = 4;
  localparam int unsigned WALK_PIPELINE = 4;
  localparam int unsigned FOLD_WALK_LIMIT = 2 * (BLOCK_ROWS + WALK_PIPELINE);
  localparam int unsigned FOLD_AGE_W = $clog2(FOLD_WALK_LIMIT + 2);

  // Entry as the window holds it
  typedef cq_seq_pos_t cq_track_pos_t;

  // Round of a physical slot, kept until the slot is refilled
  typedef struct packed {
    logic             round;
    logic [EXP_W-1:0] experiment;
    logic [SEQ_W-1:0] seq;
  } cq_track_slot_t;

  // Check only once a first reset has cleared the design. The flag starts at zero before
  // any reset, so it carries an initial value on purpose.
  /* verilator lint_off PROCASSINIT */
  logic                                              reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic                                              checking;

  cq_track_pos_t  [      WINDOW-1:0]                 track_q;
  cq_track_pos_t  [      WINDOW-1:0]                 track_d;
  cq_track_pos_t                                     entering;
  cq_track_slot_t [      WINDOW-1:0]                 slot_tag_q;
  logic           [      SLOT_W-1:0]                 next_slot_q;
  logic                                              flushing_q;

  // Expected results in commit order, with one read pointer per observation point
  cq_track_pos_t  [EXPECT_DEPTH-1:0]                 expect_q;
  logic           [      EXPECT_W:0]                 push_count_q;
  logic           [      EXPECT_W:0]                 commit_count_q;
  logic           [      EXPECT_W:0]                 record_count_q;
  logic           [      EXPECT_W:0]                 ff_count_q;
  logic           [      EXPECT_W:0]                 ff_pending;
  logic                                              expect_push;
  cq_track_pos_t                                     commit_entry;
  cq_track_pos_t                                     commit_last_entry;
  cq_track_pos_t                                     record_entry;
  cq_track_pos_t                                     record_last_entry;
  cq_track_pos_t                                     ff_entry;

  // Flush of a final round with idle input
  logic                                              flush_track_q;
  logic           [       AGE_W-1:0]                 flush_age_q;
  logic           [       POS_W-1:0]                 flush_position_q;
  logic                                              flush_pushed_q;
  logic           [      EXPECT_W:0]                 flush_index_q;
  logic                                              flush_done_now;
  logic                                              flush_abandon;

  // Observation points
  logic                                              commit_taken;
  logic                                              ff_taken;
  logic                                              record_first;
  logic                                              record_end;
  logic                                              marker_entered_q;
  logic           [       EXP_W-1:0]                 marker_experiment_q;

  // Property terms
  logic                                              commit_match;
  logic                                              ff_match;
  logic                                              record_match;
  logic                                              end_match;
  logic                                              window_match;
  logic                                              window_isolated;
  logic                                              abort_cleared;
  logic                                              fold_isolated;
  logic                                              syn_isolated;
  logic                                              capture_isolated;
  logic                                              edge_isolated;
  logic                                              empty_behind_end;
  logic                                              flush_in_time;
  logic                                              pending_bounded;

  // Retired round whose folds may still be owed, and the phases of the slots around it
  logic                                              owing_q;
  logic           [      SLOT_W-1:0]                 owing_slot_q;
  logic           [       EXP_W-1:0]                 owing_experiment_q;
  logic           [       SEQ_W-1:0]                 owing_seq_q;
  logic           [      EXPECT_W:0]                 owing_index_q;
  logic           [    COUPLING-1:0]                 owing_live_q;
  logic           [   NUM_SIDES-1:0]                 owing_captured_q;
  logic           [   NUM_SIDES-1:0]                 oldest_captured_q;
  logic           [   NUM_SIDES-1:0]                 capture_side;
  logic           [    COUPLING-1:0]                 leaving_live;
  logic           [   NUM_SIDES-1:0][    WINDOW-1:0] owing_targets;
  logic           [   NUM_SIDES-1:0][FOLD_AGE_W-1:0] fold_owed_age_q;
  logic           [             1:0]                 starts_q;
  logic           [    NUM_PROC-1:0][           1:0] drains_owed_q;
  logic           [    NUM_PROC-1:0][           1:0] old_drains_owed_q;
  logic                                              fold_hold_live;
  logic                                              fold_owed_covers;
  logic                                              fold_owed_bound;
  logic                                              capture_drained;
  logic                                              retired_blocked;

  // Soft clear: time to the flush, state after it, and events since it
  logic                                              clear_request;
  logic                                              clear_flushed_q;
  logic           [CLEAR_WAIT_W-1:0]                 clear_wait_q;
  logic                                              clear_after_q;
  logic                                              clear_kept_q;
  logic                                              units_empty;
  logic           [     SINCE_W-1:0]                 entered_since_q;
  logic           [     SINCE_W-1:0]                 results_since_q;
  logic           [     SINCE_W-1:0]                 records_since_q;
  logic           [     SINCE_W-1:0]                 ff_since_q;
  logic                                              since_counting;
  logic                                              clear_in_time;
  logic                                              clear_no_stale;

  logic                                              unused_fields;

  assign unused_fields = ^{ingest_seq_head.events, commit_obs_data.faults,
                           commit_obs_data.residual, commit_obs_data.cause,
                           commit_obs_data.post_processed, commit_obs_data.unsolved,
                           commit_obs_data.first_round, record_push_data.body, ff_payload.frame,
                           ff_payload.flips, commit_store_fold, seq_proc_ctrl.phase};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen_q;

  // Form the entering position
  always_comb begin
    entering = '0;
    entering.slot = next_slot_q;
    if (seq_ingest_pop) begin
      entering.occupied = 1'b1;
      entering.valid = !ingest_seq_head.abort_marker;
      entering.first_round = !ingest_seq_head.abort_marker && ingest_seq_head.first_round;
      entering.final_round = !ingest_seq_head.abort_marker && ingest_seq_head.final_round;
      entering.soft_round = !ingest_seq_head.abort_marker && ingest_seq_head.soft_round;
      entering.abort_marker = ingest_seq_head.abort_marker;
      entering.cause = ingest_seq_head.abort_marker ? ingest_seq_head.cause : CAUSE_NONE;
      entering.experiment = ingest_seq_head.experiment;
      entering.seq = ingest_seq_head.seq;
    end
  end

  // Shift the window and clear the rounds of an aborted experiment
  always_comb begin
    track_d = track_q;
    if (shift_fire) begin
      track_d[0] = entering;
      for (int pos = 1; pos < WINDOW; pos++) begin
        track_d[pos] = track_q[pos-1];
        if (entering.abort_marker && (track_q[pos-1].experiment == entering.experiment)) begin
          track_d[pos].valid = 1'b0;
        end
      end
    end
  end

  assign expect_push = shift_fire && (track_d[WINDOW-1].valid || track_d[WINDOW-1].abort_marker);

  // Observation points
  assign commit_taken = commit_obs_valid && obs_commit_ready;
  assign ff_taken = ff_valid && ff_ready;
  assign record_first = record_push && ((record_push_data.header.record_type == RECORD_ROUND) ||
                                        (record_push_data.header.record_type == RECORD_ERROR));
  assign record_end = record_push && (record_push_data.header.record_type == RECORD_END);

  assign commit_entry = expect_q[commit_count_q[EXPECT_W-1:0]];
  assign commit_last_entry = expect_q[commit_count_q[EXPECT_W-1:0]-1'b1];
  assign record_entry = expect_q[record_count_q[EXPECT_W-1:0]];
  assign record_last_entry = expect_q[record_count_q[EXPECT_W-1:0]-1'b1];
  assign ff_entry = expect_q[ff_count_q[EXPECT_W-1:0]];
  assign ff_pending = push_count_q - ff_count_q;

  // Window and slot tracking
  // A clear drops every entry but keeps the slot numbers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_q <= '0;
      marker_entered_q <= 1'b0;
    end else if (clear_flush) begin
      for (int pos = 0; pos < WINDOW; pos++) begin
        track_q[pos] <= '{slot: track_q[pos].slot, cause: CAUSE_NONE, default: '0};
      end
      marker_entered_q <= 1'b0;
    end else begin
      track_q <= track_d;
      marker_entered_q <= shift_fire && entering.abort_marker;
      if (shift_fire) begin
        marker_experiment_q <= entering.experiment;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_slot_q <= '0;
      flushing_q  <= 1'b0;
      slot_tag_q  <= '0;
    end else if (clear_flush) begin
      flushing_q <= 1'b0;
    end else if (shift_fire) begin
      next_slot_q <= (next_slot_q == SLOT_W'(WINDOW - 1)) ? '0 : next_slot_q + 1'b1;
      slot_tag_q[next_slot_q].round <= entering.valid;
      slot_tag_q[next_slot_q].experiment <= entering.experiment;
      slot_tag_q[next_slot_q].seq <= entering.seq;
      if (seq_ingest_pop) begin
        flushing_q <= entering.abort_marker || entering.final_round;
      end
    end
  end

  // Expected results, emptied by a clear apart from a transfer on offer
  always_ff @(posedge clk) begin
    if (expect_push) begin
      expect_q[push_count_q[EXPECT_W-1:0]] <= track_d[WINDOW-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_count_q <= '0;
      commit_count_q <= '0;
      record_count_q <= '0;
      ff_count_q <= '0;
    end else if (clear_flush) begin
      push_count_q <= ff_count_q + (EXPECT_W + 1)'(ff_valid);
      commit_count_q <= ff_count_q + (EXPECT_W + 1)'(ff_valid);
      record_count_q <= ff_count_q + (EXPECT_W + 1)'(ff_valid);
      ff_count_q <= ff_count_q + (EXPECT_W + 1)'(ff_taken);
    end else begin
      push_count_q <= push_count_q + (EXPECT_W + 1)'(expect_push);
      commit_count_q <= commit_count_q + (EXPECT_W + 1)'(commit_taken);
      record_count_q <= record_count_q + (EXPECT_W + 1)'(record_first);
      ff_count_q <= ff_count_q + (EXPECT_W + 1)'(ff_taken);
    end
  end

  // Results leave in commit order, each exactly once
  assign commit_match = (commit_count_q != push_count_q) &&
      (commit_obs_data.experiment == commit_entry.experiment) &&
      (commit_obs_data.seq == commit_entry.seq) &&
      (commit_obs_data.abort_marker == commit_entry.abort_marker) &&
      (commit_obs_data.round_valid == commit_entry.valid) &&
      (commit_obs_data.final_round == commit_entry.final_round);

  assign ff_match = (ff_count_q != push_count_q) &&
      (ff_payload.experiment == ff_entry.experiment) && (ff_payload.seq == ff_entry.seq) &&
      (ff_payload.aborted == ff_entry.abort_marker) &&
      (ff_payload.final_round == ff_entry.final_round);

  assign record_match = (record_count_q != push_count_q) &&
      (record_push_data.header.record_type ==
       (record_entry.abort_marker ? RECORD_ERROR : RECORD_ROUND)) &&
      (record_push_data.header.experiment == record_entry.experiment) &&
      (record_push_data.header.seq == record_entry.seq) &&
      (record_push_data.header.aborted == record_entry.abort_marker) &&
      (record_push_data.header.cause == record_entry.cause);

  assign end_match = record_last_entry.valid && record_last_entry.final_round &&
      (record_push_data.header.experiment == record_last_entry.experiment) &&
      (record_push_data.header.seq == record_last_entry.seq);

  assign pending_bounded = (ff_pending <= (EXPECT_W + 1)'(FF_DEPTH));

  // Window flags seen by the processors match the entered rounds
  always_comb begin
    window_match = 1'b1;
    for (int pos = 0; pos < WINDOW; pos++) begin
      window_match &= (seq_proc_ctrl.window[pos].valid == track_q[pos].valid) &&
          (seq_proc_ctrl.window[pos].first_round == track_q[pos].first_round) &&
          (seq_proc_ctrl.window[pos].final_round == track_q[pos].final_round) &&
          (seq_proc_ctrl.window[pos].soft_round == track_q[pos].soft_round) &&
          (seq_proc_ctrl.window[pos].abort_marker == track_q[pos].abort_marker) &&
          (seq_proc_ctrl.window[pos].slot == track_q[pos].slot);
    end
  end

  // Rounds that the live-edge rule joins belong to one experiment
  always_comb begin
    window_isolated = 1'b1;
    for (int newer = 0; newer < WINDOW; newer++) begin
      for (int older = newer + 1; older < WINDOW; older++) begin
        logic first_between;
        first_between = 1'b0;
        for (int pos = newer; pos < older; pos++) begin
          first_between |= seq_proc_ctrl.window[pos].first_round;
        end
        if (seq_proc_ctrl.window[newer].valid && seq_proc_ctrl.window[older].valid &&
            !first_between) begin
          window_isolated &= (track_q[newer].experiment == track_q[older].experiment);
        end
      end
    end
  end

  // An entered marker leaves no round of its experiment valid
  always_comb begin
    abort_cleared = 1'b1;
    for (int pos = 1; pos < WINDOW; pos++) begin
      abort_cleared &= !(seq_proc_ctrl.window[pos].valid &&
                         (track_q[pos].experiment == marker_experiment_q));
    end
  end

  // Folds, syndrome copies and captures stay with the committing round. Element k - 1 of
  // the fold lands in the round k younger. A correction's folds may follow the round's result,
  // so they may also come from the round committed last.
  // verilator lint_off UNUSEDSIGNAL
  // Only the round's validity, slot and numbers are compared
  function automatic logic fold_of(input cq_track_pos_t entry, input int unsigned k,
                                   input logic [SLOT_W-1:0] target);
    return entry.valid && (target == SLOT_W'((int'(entry.slot) + k) % WINDOW)) &&
        slot_tag_q[target].round && (slot_tag_q[target].experiment == entry.experiment) &&
        (slot_tag_q[target].seq == entry.seq + SEQ_W'(k));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    fold_isolated = 1'b1;
    for (int k = 1; k <= COUPLING; k++) begin
      logic [SLOT_W-1:0] target;
      target = commit_store_fold[k-1].bank.slot;
      if (commit_store_fold[k-1].valid) begin
        fold_isolated &= ((commit_count_q != push_count_q) && fold_of(commit_entry, k, target)) ||
            (fold_correction && fold_of(commit_last_entry, k, target));
      end
    end
  end

  assign syn_isolated = (commit_count_q != push_count_q) && commit_entry.valid &&
      (commit_store_syn_slot == commit_entry.slot) &&
      slot_tag_q[commit_entry.slot].round &&
      (slot_tag_q[commit_entry.slot].experiment == commit_entry.experiment) &&
      (slot_tag_q[commit_entry.slot].seq == commit_entry.seq);

  assign capture_isolated = (commit_count_q != push_count_q) && commit_entry.valid &&
      (commit_store_capture_bank.slot == commit_entry.slot) &&
      (commit_store_capture_bank.side == (capture_z ? 1'(SIDE_Z) : 1'(SIDE_X)));

  // Find the live folds of the round at the oldest position
  always_comb begin
    logic first_between;
    first_between = 1'b0;
    leaving_live  = '0;
    for (int k = 1; k <= COUPLING; k++) begin
      if (WINDOW - 1 >= k) begin
        first_between |= track_q[WINDOW-1-k].first_round;
        leaving_live[k-1] = track_q[WINDOW-1].valid && track_q[WINDOW-1-k].valid && !first_between;
      end
    end
  end

  assign capture_side[SIDE_Z] = capture_z;
  assign capture_side[SIDE_X] = capture_x;

  // Note the round that leaves at each shift, and the captures of it and of the oldest round
  always_ff @(posedge clk) begin
    if (!rst_n || clear_flush) begin
      owing_q <= 1'b0;
      owing_live_q <= '0;
      owing_captured_q <= '0;
      oldest_captured_q <= '0;
    end else if (shift_fire) begin
      owing_q <= track_q[WINDOW-1].valid;
      owing_slot_q <= track_q[WINDOW-1].slot;
      owing_experiment_q <= track_q[WINDOW-1].experiment;
      owing_seq_q <= track_q[WINDOW-1].seq;
      owing_index_q <= push_count_q - 1'b1;
      owing_live_q <= leaving_live;
      for (int side = 0; side < NUM_SIDES; side++) begin
        owing_captured_q[side] <= oldest_captured_q[side] || (capture_side[side] &&
            (commit_store_capture_bank.slot == track_q[WINDOW-1].slot));
      end
      oldest_captured_q <= '0;
    end else begin
      for (int side = 0; side < NUM_SIDES; side++) begin
        if (capture_side[side] && track_q[WINDOW-1].valid &&
            (commit_store_capture_bank.slot == track_q[WINDOW-1].slot)) begin
          oldest_captured_q[side] <= 1'b1;
        end
        if (capture_side[side] && owing_q && (commit_store_capture_bank.slot == owing_slot_q)) begin
          owing_captured_q[side] <= 1'b1;
        end
      end
    end
  end

  // Mark the live fold targets of the round that left. A memory-2 bank has no H3 entry, so
  // only a memory-3 bank folds into the round three younger.
  always_comb begin
    owing_targets = '0;
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int k = 1; k <= COUPLING; k++) begin
        if (owing_q && owing_live_q[k-1] && ((k <= COUPLING_MEM2) || memory3)) begin
          owing_targets[side][(int'(owing_slot_q)+k)%WINDOW] = 1'b1;
        end
      end
    end
  end

  // The hold of a side covers exactly the live targets of the round that owes the fold
  always_comb begin
    fold_hold_live = 1'b1;
    for (int side = 0; side < NUM_SIDES; side++) begin
      if (commit_proc_fold_hold[side] != '0) begin
        fold_hold_live &= (commit_proc_fold_hold[side] == owing_targets[side]);
      end
    end
  end

  // A fold of the round that left lands only while its target is held, from the cycle after
  // the first phase start of the new slot. No layer of that slot can finish before then. A
  // correction of a retired round is always held by the post-processor's hold.
  always_comb begin
    fold_owed_covers = 1'b1;
    for (int k = 1; k <= COUPLING; k++) begin
      if (commit_store_fold[k-1].valid && fold_correction) begin
        fold_owed_covers &= commit_proc_post_hold[commit_store_fold[k-1].bank.side][
            commit_store_fold[k-1].bank.slot];
      end else if (commit_store_fold[k-1].valid && owing_q && (starts_q != '0) &&
          (commit_count_q != push_count_q) && (commit_count_q == owing_index_q)) begin
        fold_owed_covers &= commit_proc_fold_hold[commit_store_fold[k-1].bank.side][
            commit_store_fold[k-1].bank.slot];
      end
    end
  end

  // Age of each side's hold from the capture that starts its walk
  always_ff @(posedge clk) begin
    if (!rst_n || clear_flush) begin
      fold_owed_age_q <= '0;
    end else begin
      for (int side = 0; side < NUM_SIDES; side++) begin
        if (commit_proc_fold_hold[side] == '0) begin
          fold_owed_age_q[side] <= '0;
        end else if (owing_captured_q[side] && (fold_owed_age_q[side] != '1)) begin
          fold_owed_age_q[side] <= fold_owed_age_q[side] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    fold_owed_bound = 1'b1;
    for (int side = 0; side < NUM_SIDES; side++) begin
      fold_owed_bound &= (commit_proc_fold_hold[side] == '0) ||
          (32'(fold_owed_age_q[side]) <= FOLD_WALK_LIMIT);
    end
  end

  // Count the phases started since the shift and the drains that each processor owes
  always_ff @(posedge clk) begin
    if (!rst_n || clear_flush) begin
      starts_q <= '0;
      drains_owed_q <= '0;
      old_drains_owed_q <= '0;
    end else begin
      if (shift_fire) begin
        starts_q <= '0;
      end else if (seq_proc_ctrl.start && (starts_q != 2'd3)) begin
        starts_q <= starts_q + 1'b1;
      end
      for (int proc = 0; proc < NUM_PROC; proc++) begin
        drains_owed_q[proc] <= drains_owed_q[proc] + 2'(seq_proc_ctrl.start) -
            2'(proc_seq_status[proc].drained);
        if (shift_fire) begin
          old_drains_owed_q[proc] <= drains_owed_q[proc] - 2'(proc_seq_status[proc].drained);
        end else if (proc_seq_status[proc].drained && (old_drains_owed_q[proc] != '0)) begin
          old_drains_owed_q[proc] <= old_drains_owed_q[proc] - 1'b1;
        end
      end
    end
  end

  // A capture comes after the drains of every processor that reaches the oldest position, each
  // through the phase in which it works on the captured side. A round that left before the last
  // shift has all its drains in, because each processor drains in order and a shift waits for
  // the phase A drains of the slot that it ends.
  always_comb begin
    logic still_oldest;
    logic left;
    logic reaches;
    logic phase_a;
    capture_drained = 1'b1;
    still_oldest = track_q[WINDOW-1].valid &&
        (commit_store_capture_bank.slot == track_q[WINDOW-1].slot);
    left = owing_q && (commit_store_capture_bank.slot == owing_slot_q);
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int proc = 0; proc < NUM_PROC; proc++) begin
        reaches = (SPAN * proc + SPAN - 1 + (memory3 ? COUPLING : COUPLING_MEM2) >= WINDOW - 1);
        phase_a = ((proc % 2) == 1) == (side == SIDE_Z);
        if (capture_side[side] && reaches && still_oldest && phase_a) begin
          capture_drained &= (starts_q != '0) && (drains_owed_q[proc] < starts_q);
        end else if (capture_side[side] && reaches && still_oldest) begin
          capture_drained &= (starts_q == 2'd2) && (drains_owed_q[proc] == '0);
        end else if (capture_side[side] && reaches && left && !phase_a) begin
          capture_drained &= (old_drains_owed_q[proc] == '0);
        end
      end
    end
  end

  // The store refuses reads of a bank whose retired round still owes its capture
  always_comb begin
    retired_blocked = 1'b1;
    for (int side = 0; side < NUM_SIDES; side++) begin
      if (owing_q && !owing_captured_q[side] && (starts_q != '0)) begin
        retired_blocked &= commit_store_block_valid[side] &&
            (commit_store_block_slot[side] == owing_slot_q);
      end
    end
  end

  // Every read that a processor issues joins a check round and a variable round of one
  // experiment, the variable round at most the coupling memory older
  always_comb begin
    edge_isolated = 1'b1;
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      if (issue_accept[proc]) begin
        edge_isolated &= slot_tag_q[issue_var_bank[proc].slot].round &&
            slot_tag_q[issue_check_bank[proc].slot].round &&
            (issue_var_bank[proc].side == issue_check_bank[proc].side) &&
            (slot_tag_q[issue_var_bank[proc].slot].experiment ==
             slot_tag_q[issue_check_bank[proc].slot].experiment) &&
            (slot_tag_q[issue_check_bank[proc].slot].seq -
             slot_tag_q[issue_var_bank[proc].slot].seq <= SEQ_W'(COUPLING));
      end
    end
  end

  // Empty rounds enter only behind the end of an experiment, while the window still holds a
  // valid round or a marker
  always_comb begin
    empty_behind_end = 1'b0;
    for (int pos = 0; pos < WINDOW; pos++) begin
      empty_behind_end |= track_q[pos].valid || track_q[pos].abort_marker;
    end
    empty_behind_end &= flushing_q;
  end

  // Track a final round that enters with the input idle until the frame unit takes its
  // result. Its result is found by its place in the expected results, which the ordering
  // properties tie to its experiment and sequence number.
  assign flush_done_now = flush_pushed_q && commit_taken && (commit_count_q == flush_index_q);
  assign flush_abandon = !enable || clear_active || (ff_valid && !ff_ready) ||
      (obs_dma_record_valid && !dma_obs_record_ready) || (seq_ingest_pop && !entering.final_round);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_track_q <= 1'b0;
      flush_age_q <= '0;
      flush_position_q <= '0;
      flush_pushed_q <= 1'b0;
      flush_index_q <= '0;
    end else if (shift_fire && entering.final_round) begin
      flush_track_q <= 1'b1;
      flush_age_q <= '0;
      flush_position_q <= '0;
      flush_pushed_q <= 1'b0;
    end else if (flush_track_q) begin
      if (flush_abandon || flush_done_now) begin
        flush_track_q <= 1'b0;
      end
      if (flush_age_q != '1) begin
        flush_age_q <= flush_age_q + 1'b1;
      end
      if (shift_fire && !flush_pushed_q) begin
        flush_position_q <= flush_position_q + 1'b1;
        if (flush_position_q == POS_W'(WINDOW - 2)) begin
          flush_pushed_q <= 1'b1;
          flush_index_q  <= push_count_q;
        end
      end
    end
  end

  assign flush_in_time = (flush_age_q < AGE_W'(FLUSH_LIMIT));

  // Time each soft clear from its request to its flush
  assign clear_request = soft_clear && !clear_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_flushed_q <= 1'b0;
      clear_wait_q <= '0;
    end else if (clear_request) begin
      clear_flushed_q <= 1'b0;
      clear_wait_q <= CLEAR_WAIT_W'(1);
    end else begin
      if (clear_flush) begin
        clear_flushed_q <= 1'b1;
      end
      if (clear_busy && !clear_flushed_q && !clear_flush && (clear_wait_q != '1)) begin
        clear_wait_q <= clear_wait_q + 1'b1;
      end
    end
  end

  // A started phase B may wait for a correction, which lands within POST_D_LIMIT of its shift
  assign clear_in_time = (32'(clear_wait_q) <=
      (post_enable ? CLEAR_FLUSH_LIMIT + POST_D_LIMIT : CLEAR_FLUSH_LIMIT));

  // Every unit that holds a round is empty in the cycle after the flush, apart from a
  // feed-forward transfer that was on offer and not taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_after_q <= 1'b0;
      clear_kept_q  <= 1'b0;
    end else begin
      clear_after_q <= clear_flush;
      if (clear_flush) begin
        clear_kept_q <= ff_valid && !ff_ready;
      end
    end
  end

  always_comb begin
    units_empty = (commit_queue_count == '0) && (commit_state == ENGINE_IDLE) &&
        (frame_state == FRAME_IDLE) && (ff_level == FF_LEVEL_W'(clear_kept_q)) &&
        (record_level == '0) && (record_tag_level == '0);
    for (int pos = 0; pos < WINDOW; pos++) begin
      units_empty &= !seq_window[pos].occupied && !seq_window[pos].valid &&
          !seq_window[pos].abort_marker;
    end
  end

  // Count entries, results, records and transfers from the flush on, until the count of
  // entries saturates
  assign since_counting = (entered_since_q != '1);

  always_ff @(posedge clk) begin
    if (!rst_n || clear_flush) begin
      entered_since_q <= '0;
      results_since_q <= '0;
      records_since_q <= '0;
      ff_since_q <= '0;
    end else if (since_counting) begin
      entered_since_q <= entered_since_q + SINCE_W'(seq_ingest_pop);
      results_since_q <= results_since_q + SINCE_W'(commit_taken);
      records_since_q <= records_since_q + SINCE_W'(record_first);
      ff_since_q <= ff_since_q + SINCE_W'(ff_taken);
    end
  end

  // Each result, record and transfer since the flush has an entry since the flush before it
  assign clear_no_stale = !since_counting ||
      ((!commit_taken || (results_since_q < entered_since_q)) &&
       (!record_first || (records_since_q < results_since_q)) &&
       (!ff_taken || (ff_since_q < results_since_q + SINCE_W'(clear_kept_q))));

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (checking) begin
      a_commit_order : assert (!commit_taken || commit_match);
      a_ff_order : assert (!ff_taken || ff_match);
      a_record_order : assert (!record_first || record_match);
      a_end_record : assert (!record_end || end_match);
      a_pending_bounded : assert (pending_bounded);
      a_window_flags : assert (window_match);
      a_window_isolated : assert (window_isolated);
      a_abort_cleared : assert (!marker_entered_q || abort_cleared);
      a_fold_isolated : assert (fold_isolated);
      a_syn_isolated : assert ((commit_state != ENGINE_SYN) || syn_isolated);
      a_capture_isolated : assert (!(capture_z || capture_x) || capture_isolated);
      a_empty_behind_end : assert (!(shift_fire && !seq_ingest_pop) || empty_behind_end);
      a_fold_hold_live : assert (fold_hold_live);
      a_fold_owed_covers : assert (fold_owed_covers);
      a_fold_owed_bound : assert (fold_owed_bound);
      a_capture_drained : assert (capture_drained);
      a_retired_blocked : assert (retired_blocked);
      a_flush_bound : assert (!flush_track_q || flush_in_time);
      a_clear_bound : assert (!(clear_busy && !clear_flushed_q) || clear_in_time);
      a_clear_empties : assert (!clear_after_q || units_empty);
      a_clear_no_stale : assert (clear_no_stale);
    end
  end
`else
  a_commit_order :
  assert property (@(posedge clk) disable iff (!checking) commit_taken |-> commit_match)
  else $error("chain props: commit result out of entry order, repeated or not expected");

  a_ff_order :
  assert property (@(posedge clk) disable iff (!checking) ff_taken |-> ff_match)
  else $error("chain props: feed-forward transfer out of commit order, repeated or lost");

  a_record_order :
  assert property (@(posedge clk) disable iff (!checking) record_first |-> record_match)
  else $error("chain props: round or error record out of commit order");

  a_end_record :
  assert property (@(posedge clk) disable iff (!checking) record_end |-> end_match)
  else $error("chain props: end record without the final round's records before it");

  a_pending_bounded :
  assert property (@(posedge clk) disable iff (!checking) pending_bounded)
  else $error("chain props: more results owed than feed-forward credits");

  a_window_flags :
  assert property (@(posedge clk) disable iff (!checking) window_match)
  else $error("chain props: window flags differ from the entered rounds");

  a_window_isolated :
  assert property (@(posedge clk) disable iff (!checking) window_isolated)
  else $error("chain props: live-edge rule joins rounds of two experiments");

  a_abort_cleared :
  assert property (@(posedge clk) disable iff (!checking) marker_entered_q |-> abort_cleared)
  else $error("chain props: round of an aborted experiment still valid");

  a_fold_isolated :
  assert property (@(posedge clk) disable iff (!checking) fold_isolated)
  else $error("chain props: fold into a round that is not k younger in its experiment");

  a_syn_isolated :
  assert property (@(posedge clk) disable iff (!checking)
      (commit_state == ENGINE_SYN) |-> syn_isolated)
  else $error("chain props: residual copied from another round's syndromes");

  a_capture_isolated :
  assert property (@(posedge clk) disable iff (!checking)
      (capture_z || capture_x) |-> capture_isolated)
  else $error("chain props: capture of another round's bank");

  // The processors are cut in the proofs, so this one runs in simulation only
  a_edge_isolated :
  assert property (@(posedge clk) disable iff (!checking) edge_isolated)
  else $error("chain props: processor read joins rounds of two experiments");

  a_empty_behind_end :
  assert property (@(posedge clk) disable iff (!checking)
      shift_fire && !seq_ingest_pop |-> empty_behind_end)
  else $error("chain props: empty round outside a flush or with nothing left to flush");

  a_fold_hold_live :
  assert property (@(posedge clk) disable iff (!checking) fold_hold_live)
  else $error("chain props: fold hold differs from the live targets of the round that owes it");

  a_fold_owed_covers :
  assert property (@(posedge clk) disable iff (!checking) fold_owed_covers)
  else $error("chain props: fold of a retired round lands while its target is not held");

  a_fold_owed_bound :
  assert property (@(posedge clk) disable iff (!checking) fold_owed_bound)
  else $error("chain props: fold hold set more than %0d cycles after its capture", FOLD_WALK_LIMIT);

  a_capture_drained :
  assert property (@(posedge clk) disable iff (!checking) capture_drained)
  else $error("chain props: capture before the drains of the processors that write its side");

  a_retired_blocked :
  assert property (@(posedge clk) disable iff (!checking) retired_blocked)
  else $error("chain props: retired bank not blocked before its capture");

  a_flush_bound :
  assert property (@(posedge clk) disable iff (!checking) flush_track_q |-> flush_in_time)
  else $error("chain props: final round not committed within the flush bound");

  a_clear_bound :
  assert property (@(posedge clk) disable iff (!checking)
      clear_busy && !clear_flushed_q |-> clear_in_time)
  else $error("chain props: soft clear took more than %0d cycles to its flush", CLEAR_FLUSH_LIMIT);

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!checking) clear_flush |=> units_empty)
  else $error("chain props: window, commit queue or frame unit not empty after a soft clear");

  a_clear_no_stale :
  assert property (@(posedge clk) disable iff (!checking) clear_no_stale)
  else $error("chain props: result, record or transfer of a round entered before the soft clear");
`endif

endmodule
