// Commit unit checker

module cq_commit_checker
  import cq_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input cq_clear_t                                       seq_core_clear,
    input logic                                            cfg_memory3,
    input logic                                            seq_proc_start,
    input cq_phase_e                                       seq_proc_phase,
    input cq_proc_status_t [ NUM_PROC-1:0]                 proc_seq_status,
    input logic                                            seq_commit_retire_push,
    input cq_retire_t                                      seq_commit_retire,
    input logic                                            seq_commit_drain_z,
    input logic                                            seq_commit_drain_x,
    input logic                                            commit_seq_shift_ready,
    input logic            [NUM_SIDES-1:0][    WINDOW-1:0] commit_proc_fold_hold,
    input logic            [NUM_SIDES-1:0][    WINDOW-1:0] commit_proc_post_hold,
    input logic            [NUM_SIDES-1:0]                 seq_commit_post_release,
    input logic                                            post_enable,
    input cq_row_table_t   [NUM_SIDES-1:0][BLOCK_ROWS-1:0] cfg_row,
    input cq_window_t                                      seq_proc_window,
    input cq_post_job_t    [NUM_SIDES-1:0]                 commit_post_job,
    input cq_post_result_t [NUM_SIDES-1:0]                 post_commit_result,
    input logic            [NUM_SIDES-1:0]                 correction_owed,
    input logic            [NUM_SIDES-1:0]                 correction_pending,
    input logic                                            fold_correction,
    input cq_bank_t                                        commit_store_capture_bank,
    input cq_syn_folds_t                                   commit_store_fold,
    input logic            [NUM_SIDES-1:0]                 commit_store_block_valid,
    input logic            [NUM_SIDES-1:0][    SLOT_W-1:0] commit_store_block_slot,
    input logic                                            commit_obs_valid,
    input logic                                            obs_commit_ready,
    input cq_commit_t                                      commit_obs_data,
    input cq_row_req_t     [ NUM_PROC-1:0]                 proc_store_syn_req,
    input logic                                            syn_copy,
    input logic                                            capture_z,
    input logic                                            capture_x,
    input logic            [NUM_SIDES-1:0]                 walk_done,
    input logic            [NUM_SIDES-1:0]                 walk_start,
    input logic            [NUM_SIDES-1:0]                 walk_correction_start,
    input logic            [ COUPLING-1:0]                 walk_live,
    input logic            [ COUPLING-1:0]                 walk_correction_live,
    input logic            [ COUPLING-1:0][    SLOT_W-1:0] walk_target_slot
);

  localparam int unsigned HISTORY = 16;

  // Cycles from the later of a fold-owed bit's set and the last drain pulse of the round that
  // owes it until the bit reads clear: the drained flag and the Z capture, the X capture, the
  // rows of both sides and three walk stages.
  localparam int unsigned FOLD_OWED_LIMIT = 2 * BLOCK_ROWS + 5;

  // Check only once a first reset has cleared the design. The flag starts at zero in
  // simulation, before any reset, so it carries an initial value on purpose.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic checking;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen_q;

  // Only the flush of a soft clear acts on the unit
  logic unused_clear;

  assign unused_clear = seq_core_clear.active;

  // Descriptors by push order
  cq_retire_t                              history_q            [  HISTORY];
  logic                                    history_z_done_q     [  HISTORY];
  logic                                    history_x_done_q     [  HISTORY];
  logic                                    history_copied_q     [  HISTORY];
  logic        [NUM_SIDES-1:0]             history_walked_q     [  HISTORY];
  int unsigned                             push_count_q;
  int unsigned                             z_drain_count_q;
  int unsigned                             x_drain_count_q;
  int unsigned                             report_next_q;
  int unsigned                             z_capture_index;
  int unsigned                             x_capture_index;
  int unsigned                             report_index;
  int unsigned                             copy_index;
  logic                                    z_capture_found;
  logic                                    x_capture_found;
  logic                                    report_found;
  logic                                    copy_found;
  logic                                    retired_uncaptured_z;
  logic                                    retired_uncaptured_x;
  logic        [   SLOT_W-1:0]             retired_slot_z;
  logic        [   SLOT_W-1:0]             retired_slot_x;
  logic                                    newest_owes_z;
  logic                                    newest_owes_copy;
  logic                                    newest_slot_held;

  // Walks, fold-owed bits and pending folds
  int unsigned                             walk_index           [NUM_SIDES];
  logic        [NUM_SIDES-1:0]             walk_found;
  logic        [NUM_SIDES-1:0][WINDOW-1:0] pending_slots;
  logic        [NUM_SIDES-1:0]             owed_model_q;
  int unsigned                             owed_index_q         [NUM_SIDES];
  int unsigned                             owed_age_q           [NUM_SIDES];
  logic        [NUM_SIDES-1:0]             owed_set;
  logic        [NUM_SIDES-1:0]             owed_clear;
  logic        [NUM_SIDES-1:0]             owed_restart;
  logic        [NUM_SIDES-1:0][WINDOW-1:0] hold_expected;
  logic                                    flushed_q;
  logic        [   COUPLING:1]             history_live         [  HISTORY];
  logic        [   COUPLING:1]             history_post_live    [  HISTORY];

  // Phase starts and processor drains since the last reset or flush
  int unsigned                             start_count_q;
  int unsigned                             drained_count_q      [ NUM_PROC];

  // Post-processing: the round a side last walked and the round whose correction it walks,
  // the phase-A barrier of each processor in the slot, and the ages of the owed bits and of
  // the result
  int unsigned                             last_walked_q        [NUM_SIDES];
  int unsigned                             correction_index_q   [NUM_SIDES];
  logic        [ NUM_PROC-1:0]             phase_b_open_q;
  logic        [ NUM_PROC-1:0]             phase_a_issued_q;
  int unsigned                             owed_post_age_q      [NUM_SIDES];
  int unsigned                             release_age_q        [NUM_SIDES];
  logic        [NUM_SIDES-1:0]             correction_owed_q;
  int unsigned                             since_walk_q;
  logic                                    commit_obs_valid_q;
  logic        [NUM_SIDES-1:0][CHECKS-1:0] correction_h0;

  // H0 part of a correction, with check k of a row seeing lane k + shift of its column block
  function automatic logic [CHECKS-1:0] h0_syndrome(input cq_row_table_t [BLOCK_ROWS-1:0] rows,
                                                    input logic [VARS-1:0] faults);
    logic [CHECKS-1:0] syndrome;
    syndrome = '0;
    for (int row = 0; row < BLOCK_ROWS; row++) begin
      for (int entry = 0; entry < LAYER_MAX; entry++) begin
        if (rows[row].entry[entry].valid && (COUNT_W'(entry) < rows[row].count) &&
            (rows[row].entry[entry].coupling == '0)) begin
          for (int lane = 0; lane < CIRC; lane++) begin
            syndrome[row*CIRC+lane] ^= faults[int'(rows[row].entry[entry].col_block) * CIRC +
                (lane + int'(rows[row].entry[entry].shift)) % CIRC];
          end
        end
      end
    end
    return syndrome;
  endfunction

  function automatic logic [SLOT_W-1:0] slot_after(input logic [SLOT_W-1:0] slot,
                                                   input int unsigned steps);
    return SLOT_W'((int'(slot) + steps) % WINDOW);
  endfunction

  // H3 folds exist only in a memory-3 bank
  function automatic logic [COUPLING:1] live_folds(input logic live_1, input logic live_2,
                                                   input logic live_3, input logic bank_memory3);
    return {live_3 && bank_memory3, live_2, live_1};
  endfunction

  // Correction targets after the retiring shift, from the next descriptor's flags (Decoder
  // document, Where the correction takes effect)
  function automatic logic [COUPLING:1] correction_folds(
      input logic next_valid, input logic next_first, input logic next_live_1,
      input logic next_live_2, input logic bank_memory3);
    return {
      next_live_2 && !next_first && bank_memory3,
      next_live_1 && !next_first,
      next_valid && !next_first
    };
  endfunction

  function automatic logic [WINDOW-1:0] fold_targets(input logic [SLOT_W-1:0] slot,
                                                     input logic [COUPLING:1] live);
    logic [WINDOW-1:0] targets;
    targets = '0;
    for (int unsigned k = 1; k <= COUPLING; k++) begin
      if (live[k]) begin
        targets[slot_after(slot, k)] = 1'b1;
      end
    end
    return targets;
  endfunction

  // Fold flags of every history entry

  always_comb begin
    for (int index = 0; index < HISTORY; index++) begin
      history_live[index] = live_folds(
        history_q[index].fold_live_1,
        history_q[index].fold_live_2,
        history_q[index].fold_live_3,
        cfg_memory3
      );
      history_post_live[index] = correction_folds(
        history_q[(index+1)%HISTORY].valid,
        history_q[(index+1)%HISTORY].first_round,
        history_q[(index+1)%HISTORY].fold_live_1,
        history_q[(index+1)%HISTORY].fold_live_2,
        cfg_memory3
      );
    end
  end

  // Oldest descriptors still owing a copy, a capture, a walk or a result
  always_comb begin
    z_capture_found = 1'b0;
    x_capture_found = 1'b0;
    report_found = 1'b0;
    copy_found = 1'b0;
    z_capture_index = 0;
    x_capture_index = 0;
    report_index = 0;
    copy_index = 0;
    retired_uncaptured_z = 1'b0;
    retired_uncaptured_x = 1'b0;
    retired_slot_z = '0;
    retired_slot_x = '0;
    walk_found = '0;
    pending_slots = '0;
    for (int side = 0; side < NUM_SIDES; side++) begin
      walk_index[side] = 0;
    end
    for (int unsigned index = report_next_q; index < push_count_q; index++) begin
      if (!copy_found && history_q[index%HISTORY].valid && !history_copied_q[index%HISTORY]) begin
        copy_found = 1'b1;
        copy_index = index;
      end
      if (!z_capture_found && history_q[index%HISTORY].valid &&
          !history_z_done_q[index%HISTORY]) begin
        z_capture_found = 1'b1;
        z_capture_index = index;
        retired_uncaptured_z = (index + 1 < push_count_q);
        retired_slot_z = history_q[index%HISTORY].slot;
      end
      if (!x_capture_found && history_q[index%HISTORY].valid &&
          !history_x_done_q[index%HISTORY]) begin
        x_capture_found = 1'b1;
        x_capture_index = index;
        retired_uncaptured_x = (index + 1 < push_count_q);
        retired_slot_x = history_q[index%HISTORY].slot;
      end
      for (int side = 0; side < NUM_SIDES; side++) begin
        if (!walk_found[side] && history_q[index%HISTORY].valid &&
            !history_walked_q[index%HISTORY][side]) begin
          walk_found[side] = 1'b1;
          walk_index[side] = index;
          // A drained side's walk may be due, so its fold targets must not be read
          if (((side == SIDE_Z) ? z_drain_count_q : x_drain_count_q) > index) begin
            pending_slots[side] =
                fold_targets(history_q[index%HISTORY].slot, history_live[index%HISTORY]);
          end
        end
      end
    end
    for (int unsigned index = report_next_q; index < push_count_q; index++) begin
      if (!report_found &&
          (history_q[index%HISTORY].valid || history_q[index%HISTORY].abort_marker)) begin
        report_found = 1'b1;
        report_index = index;
      end
    end
    newest_owes_z = (push_count_q != 0) && history_q[(push_count_q-1)%HISTORY].valid &&
        !history_z_done_q[(push_count_q-1)%HISTORY];
    newest_owes_copy = (push_count_q != 0) && history_q[(push_count_q-1)%HISTORY].valid &&
        !history_copied_q[(push_count_q-1)%HISTORY];
    newest_slot_held = (push_count_q != 0) &&
        ((commit_proc_fold_hold[SIDE_X][history_q[(push_count_q-1)%HISTORY].slot]) ||
         (commit_proc_fold_hold[SIDE_Z][history_q[(push_count_q-1)%HISTORY].slot]));
  end

  // Model the fold-owed bits from the retire order and the walk ends
  always_comb begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      owed_set[side] = seq_commit_retire_push && (push_count_q != 0) &&
          history_q[(push_count_q-1)%HISTORY].valid &&
          (history_live[(push_count_q-1)%HISTORY] != '0) &&
          !history_walked_q[(push_count_q-1)%HISTORY][side] &&
          !(walk_done[side] && walk_found[side] && (walk_index[side] == push_count_q - 1));
      owed_clear[side] = owed_model_q[side] && walk_done[side] && walk_found[side] &&
          (walk_index[side] == owed_index_q[side]);
      owed_restart[side] = owed_set[side] ||
          (seq_commit_drain_z && (z_drain_count_q == owed_index_q[side])) ||
          (seq_commit_drain_x && (x_drain_count_q == owed_index_q[side]));
      hold_expected[side] = owed_model_q[side] ?
          fold_targets(history_q[owed_index_q[side]%HISTORY].slot,
                       history_live[owed_index_q[side]%HISTORY]) : '0;
    end
  end

  // A soft clear empties the unit, so the history restarts with it
  always_ff @(posedge clk) begin
    if (!rst_n || seq_core_clear.flush) begin
      push_count_q <= 0;
      z_drain_count_q <= 0;
      x_drain_count_q <= 0;
      report_next_q <= 0;
      start_count_q <= 0;
      owed_model_q <= '0;
      for (int side = 0; side < NUM_SIDES; side++) begin
        owed_index_q[side] <= 0;
        owed_age_q[side]   <= 0;
      end
      for (int proc = 0; proc < NUM_PROC; proc++) begin
        drained_count_q[proc] <= 0;
      end
      for (int index = 0; index < HISTORY; index++) begin
        history_q[index] <= '0;
        history_z_done_q[index] <= 1'b0;
        history_x_done_q[index] <= 1'b0;
        history_copied_q[index] <= 1'b0;
        history_walked_q[index] <= '0;
      end
    end else begin
      if (seq_commit_retire_push) begin
        history_q[push_count_q%HISTORY] <= seq_commit_retire;
        history_z_done_q[push_count_q%HISTORY] <= 1'b0;
        history_x_done_q[push_count_q%HISTORY] <= 1'b0;
        history_copied_q[push_count_q%HISTORY] <= 1'b0;
        history_walked_q[push_count_q%HISTORY] <= '0;
        push_count_q <= push_count_q + 1;
      end
      if (seq_commit_drain_z) begin
        z_drain_count_q <= z_drain_count_q + 1;
      end
      if (seq_commit_drain_x) begin
        x_drain_count_q <= x_drain_count_q + 1;
      end
      if (syn_copy && copy_found) begin
        history_copied_q[copy_index%HISTORY] <= 1'b1;
      end
      if (capture_z && z_capture_found) begin
        history_z_done_q[z_capture_index%HISTORY] <= 1'b1;
      end
      if (capture_x && x_capture_found) begin
        history_x_done_q[x_capture_index%HISTORY] <= 1'b1;
      end
      for (int side = 0; side < NUM_SIDES; side++) begin
        if (walk_done[side] && walk_found[side]) begin
          history_walked_q[walk_index[side]%HISTORY][side] <= 1'b1;
        end
        if (owed_clear[side]) begin
          owed_model_q[side] <= 1'b0;
        end else if (owed_set[side]) begin
          owed_model_q[side] <= 1'b1;
          owed_index_q[side] <= push_count_q - 1;
        end
        if (owed_restart[side]) begin
          owed_age_q[side] <= 1;
        end else if (owed_age_q[side] < FOLD_OWED_LIMIT + 1) begin
          owed_age_q[side] <= owed_age_q[side] + 1;
        end
      end
      if (commit_obs_valid && obs_commit_ready && report_found) begin
        report_next_q <= report_index + 1;
      end else begin
        report_next_q <= report_found ? report_index : push_count_q;
      end
      if (seq_proc_start) begin
        start_count_q <= start_count_q + 1;
      end
      for (int proc = 0; proc < NUM_PROC; proc++) begin
        if (proc_seq_status[proc].drained) begin
          drained_count_q[proc] <= drained_count_q[proc] + 1;
        end
      end
    end
  end

  // Track the corrected rounds, the phase-A barriers and the ages
  always_comb begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      correction_h0[side] = h0_syndrome(cfg_row[side], post_commit_result[side].correction);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || seq_core_clear.flush) begin
      phase_b_open_q <= '0;
      phase_a_issued_q <= '0;
      since_walk_q <= 0;
      commit_obs_valid_q <= 1'b0;
      correction_owed_q <= '0;
      for (int side = 0; side < NUM_SIDES; side++) begin
        last_walked_q[side] <= 0;
        correction_index_q[side] <= 0;
        owed_post_age_q[side] <= 0;
        release_age_q[side] <= 0;
      end
    end else begin
      for (int side = 0; side < NUM_SIDES; side++) begin
        if (walk_done[side] && walk_found[side]) begin
          last_walked_q[side] <= walk_index[side];
        end
        if (post_commit_result[side].valid) begin
          correction_index_q[side] <= last_walked_q[side];
        end
        correction_owed_q[side] <= correction_owed[side];
        owed_post_age_q[side] <= (correction_owed[side] && correction_owed_q[side]) ?
            owed_post_age_q[side] + 1 : 1;
        release_age_q[side] <= seq_commit_post_release[side] ? release_age_q[side] + 1 : 0;
      end
      for (int proc = 0; proc < NUM_PROC; proc++) begin
        if (seq_proc_start) begin
          phase_b_open_q[proc] <= (seq_proc_phase == PHASE_B);
          if (seq_proc_phase == PHASE_A) begin
            phase_a_issued_q[proc] <= 1'b0;
          end
        end else if (proc_seq_status[proc].issued && !phase_b_open_q[proc]) begin
          phase_a_issued_q[proc] <= 1'b1;
        end
      end
      since_walk_q <= (walk_done != '0) ? 0 : since_walk_q + 1;
      commit_obs_valid_q <= commit_obs_valid;
    end
  end

  // Fold of a walk after a soft clear's flush, before any new capture
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushed_q <= 1'b0;
    end else if (seq_core_clear.flush) begin
      flushed_q <= 1'b1;
    end else if (capture_z || capture_x) begin
      flushed_q <= 1'b0;
    end
  end

  a_drain_order :
  assert property (@(posedge clk) disable iff (!checking)
      (seq_commit_drain_z |-> z_drain_count_q < push_count_q) and
      (seq_commit_drain_x |-> x_drain_count_q < push_count_q))
  else $error("commit: drain pulse without a retiring round");

  // Captures
  a_capture_z_after_drain :
  assert property (@(posedge clk) disable iff (!checking)
      capture_z |->
      z_capture_found && (z_capture_index < z_drain_count_q) &&
      history_copied_q[z_capture_index%HISTORY] &&
      (commit_store_capture_bank.side == 1'(SIDE_Z)) &&
      (commit_store_capture_bank.slot == history_q[z_capture_index%HISTORY].slot))
  else $error("commit: Z capture before its drain pulse or its copy, or of the wrong bank");

  a_capture_x_after_drain :
  assert property (@(posedge clk) disable iff (!checking)
      capture_x |->
      x_capture_found && (x_capture_index < x_drain_count_q) &&
      history_z_done_q[x_capture_index%HISTORY] &&
      (commit_store_capture_bank.side == 1'(SIDE_X)) &&
      (commit_store_capture_bank.slot == history_q[x_capture_index%HISTORY].slot))
  else $error("commit: X capture before its drain pulse or of the wrong bank");

  // Phases alternate from A after every reset and flush, so a processor's drained pulse n
  // (from 1) closes phase B of slot n / 2 - 1 when n is even
  a_phase_order :
  assert property (@(posedge clk) disable iff (!checking)
      seq_proc_start |-> (seq_proc_phase == (start_count_q[0] ? PHASE_B : PHASE_A)))
  else $error("commit: phase starts do not alternate from phase A");

  // Derive the writers of the oldest position from the window shape, not from the package's
  // capture constants, so that a wrong constant fails here
  localparam int unsigned FIRST_WRITER_MEM3 = (WINDOW - 1 - COUPLING) / SPAN;
  localparam int unsigned FIRST_WRITER_MEM2 = (WINDOW - 1 - COUPLING_MEM2) / SPAN;
  localparam logic [NUM_PROC-1:0] WRITERS_MEM3 = '1 << FIRST_WRITER_MEM3;
  localparam logic [NUM_PROC-1:0] WRITERS_MEM2 = '1 << FIRST_WRITER_MEM2;
  localparam logic [NUM_PROC-1:0] OLDEST_WRITER = 1 << (NUM_PROC - 1);

  // Every processor that writes a side of the oldest position has drained its phase first
  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_capture_side
    logic capture;
    int unsigned index;
    logic [NUM_PROC-1:0] writers;
    logic both_after_b;
    int unsigned last_need;
    int unsigned other_need;
    logic writers_drained;

    assign capture = (side == SIDE_Z) ? capture_z : capture_x;
    assign index = (side == SIDE_Z) ? z_capture_index : x_capture_index;
    assign writers = cfg_memory3 ? WRITERS_MEM3 : WRITERS_MEM2;
    assign both_after_b = (writers != OLDEST_WRITER);
    assign last_need = ((side == SIDE_Z) && !both_after_b) ? 2 * index + 1 : 2 * index + 2;
    assign other_need = 2 * index + 2;

    always_comb begin
      writers_drained = (drained_count_q[NUM_PROC-1] >= last_need);
      for (int proc = 0; proc < NUM_PROC - 1; proc++) begin
        if (writers[proc]) begin
          writers_drained &= (drained_count_q[proc] >= other_need);
        end
      end
    end

    a_capture_after_writers :
    assert property (@(posedge clk) disable iff (!checking) capture |-> writers_drained)
    else $error("commit: side %0d captured before every processor that writes it drained", side);
  end

  // Held banks
  a_block_x_until_capture :
  assert property (@(posedge clk) disable iff (!checking)
      retired_uncaptured_x |->
      commit_store_block_valid[SIDE_X] && (commit_store_block_slot[SIDE_X] == retired_slot_x))
  else $error("commit: retired X bank not held until its capture");

  a_block_z_until_capture :
  assert property (@(posedge clk) disable iff (!checking)
      cfg_memory3 && retired_uncaptured_z |->
      commit_store_block_valid[SIDE_Z] && (commit_store_block_slot[SIDE_Z] == retired_slot_z))
  else $error("commit: retired Z bank of a memory-3 bank not held until its capture");

  a_block_only_retired :
  assert property (@(posedge clk) disable iff (!checking)
      (commit_store_block_valid[SIDE_X] |-> retired_uncaptured_x) and
      (commit_store_block_valid[SIDE_Z] |-> retired_uncaptured_z))
  else $error("commit: bank held with no retired round owing its capture");

  a_no_z_block_memory2 :
  assert property (@(posedge clk) disable iff (!checking)
      !cfg_memory3 |-> !commit_store_block_valid[SIDE_Z])
  else $error("commit: Z bank held with a memory-2 bank");

  // Shift readiness
  a_shift_waits_for_z :
  assert property (@(posedge clk) disable iff (!checking)
      !cfg_memory3 && (newest_owes_z || newest_slot_held) |-> !commit_seq_shift_ready)
  else $error("commit: shift allowed before the newest round's Z capture or its slot's folds");

  a_shift_waits_for_copy :
  assert property (@(posedge clk) disable iff (!checking)
      cfg_memory3 && (newest_owes_copy || (owed_model_q != '0)) |-> !commit_seq_shift_ready)
  else $error("commit: shift allowed before the newest round's syndrome copy or with a fold owed");

  // Fold-owed bits and the hold
  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_owed_side
    a_owed_single :
    assert property (@(posedge clk) disable iff (!checking)
        owed_set[side] |-> !owed_model_q[side] || owed_clear[side])
    else $error("commit: side %0d owes folds of two rounds at once", side);

    a_owed_bound :
    assert property (@(posedge clk) disable iff (!checking)
        owed_model_q[side] |-> (owed_age_q[side] < FOLD_OWED_LIMIT))
    else $error("commit: side %0d fold-owed bit set past %0d cycles", side, FOLD_OWED_LIMIT);
  end

  a_fold_hold_rule :
  assert property (@(posedge clk) disable iff (!checking) commit_proc_fold_hold == hold_expected)
  else $error("commit: fold hold differs from the fold-owed bits and the owing round's targets");

  // A round that an abort marker has cleared takes no correction fold, so no hold names it
  logic [WINDOW-1:0] valid_slots;

  always_comb begin
    valid_slots = '0;
    for (int pos = 0; pos < WINDOW; pos++) begin
      if (seq_proc_window[pos].valid) begin
        valid_slots[seq_proc_window[pos].slot] = 1'b1;
      end
    end
  end

  a_post_hold_valid :
  assert property (@(posedge clk) disable iff (!checking)
      ((commit_proc_post_hold[SIDE_X] | commit_proc_post_hold[SIDE_Z]) & ~valid_slots) == '0)
  else $error("commit: correction hold names a slot that holds no valid round");

  // Post-processing
  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_post_side
    a_post_solved_explains :
    assert property (@(posedge clk) disable iff (!checking)
        post_commit_result[side].valid && post_commit_result[side].solved |->
        (correction_h0[side] == commit_post_job[side].residual))
    else $error("commit: side %0d correction does not explain the residual through H0", side);

    a_post_job_enabled :
    assert property (@(posedge clk) disable iff (!checking)
        commit_post_job[side].valid |-> post_enable && (commit_post_job[side].residual != '0))
    else $error("commit: side %0d job with the post-processor off or a zero residual", side);

    // A released side's owed bit clears within POST_D_LIMIT of its shift, or within the
    // correction walk after its release. A side still waiting for its release has no bound
    // here, because the release follows the phase-A barrier.
    a_post_owed_bound :
    assert property (@(posedge clk) disable iff (!checking)
        correction_owed[side] && seq_commit_post_release[side] |->
        (owed_post_age_q[side] + 2 <= POST_D_LIMIT) ||
        (release_age_q[side] <= POST_D_WALK_CYCLES + 1))
    else $error("commit: side %0d correction owed past its bound", side);

    a_capture_after_correction :
    assert property (@(posedge clk) disable iff (!checking)
        ((side == SIDE_Z) ? capture_z : capture_x) |-> !correction_pending[side])
    else
      $error("commit: side %0d captured while the round before still walks its correction", side);
  end

  a_post_added_latency :
  assert property (@(posedge clk) disable iff (!checking)
      commit_obs_valid && !commit_obs_valid_q && commit_obs_data.round_valid |->
      (since_walk_q < POST_ADDED_LIMIT))
  else $error("commit: result leaves more than %0d cycles after its last walk", POST_ADDED_LIMIT);

  a_post_off_flags :
  assert property (@(posedge clk) disable iff (!checking)
      commit_obs_valid && !post_enable |->
      (commit_obs_data.post_processed == '0) && (commit_obs_data.unsolved == '0))
  else $error("commit: post-processor flags set with the post-processor off");

  // Folds
  for (genvar k = 1; k <= COUPLING; k++) begin : g_fold
    cq_syn_fold_t fold;
    int unsigned walker;
    logic unused_mask;
    logic [SLOT_W-1:0] fold_position;
    logic position_found;
    logic phase_a_done;

    assign fold = commit_store_fold[k-1];
    assign walker = fold_correction ? correction_index_q[fold.bank.side] :
        walk_index[fold.bank.side];
    assign unused_mask = ^{fold.mask, fold.row};

    // Find the owner of the target's check round and whether it has passed its phase-A
    // barrier, which every correction fold of a side read in phase A must wait for
    always_comb begin
      fold_position  = '0;
      position_found = 1'b0;
      for (int pos = 0; pos < WINDOW; pos++) begin
        if (seq_proc_window[pos].valid && (seq_proc_window[pos].slot == fold.bank.slot)) begin
          fold_position  = SLOT_W'(pos);
          position_found = 1'b1;
        end
      end
      phase_a_done = !position_found ||
          (proc_side(int'(fold_position) / SPAN, PHASE_A) != fold.bank.side) ||
          phase_a_issued_q[int'(fold_position)/SPAN] || (push_count_q > walker + 2);
    end

    a_correction_after_phase_a :
    assert property (@(posedge clk) disable iff (!checking)
        fold.valid && fold_correction |-> (push_count_q > walker + 1) && phase_a_done)
    else
      $error(
          "commit: H%0d correction fold before its round retired or its row's phase-A finishes", k
      );

    a_fold_from_walk :
    assert property (@(posedge clk) disable iff (!checking)
        fold.valid |->
        (walk_found[fold.bank.side] || fold_correction) && history_z_done_q[walker%HISTORY] &&
        ((fold.bank.side == 1'(SIDE_Z)) || history_x_done_q[walker%HISTORY]) &&
        (fold_correction ? (push_count_q > walker + 1) && history_post_live[walker%HISTORY][k]
                         : history_live[walker%HISTORY][k]) &&
        (fold.bank.slot == slot_after(
        history_q[walker%HISTORY].slot, k
    )))
    else $error("commit: H%0d fold not from a captured round or not into its live target", k);

    // The target slot is refilled at the shift that retires round r + k
    a_fold_in_time :
    assert property (@(posedge clk) disable iff (!checking)
        fold.valid |-> (push_count_q + (seq_commit_retire_push ? 1 : 0) <= walker + k + 1))
    else $error("commit: H%0d fold lands after the shift that reuses its target slot", k);

    a_fold_held_after_shift :
    assert property (@(posedge clk) disable iff (!checking)
        fold.valid && (push_count_q > walker + 1) |->
        (fold_correction ? commit_proc_post_hold[fold.bank.side][fold.bank.slot] :
                           commit_proc_fold_hold[fold.bank.side][fold.bank.slot]))
    else $error("commit: H%0d fold after its round retired into a target that is not held", k);

    for (genvar other = k + 1; other <= COUPLING; other++) begin : g_pair
      a_fold_slots_differ :
      assert property (@(posedge clk) disable iff (!checking)
          fold.valid && commit_store_fold[other-1].valid |->
          (fold.bank.slot != commit_store_fold[other-1].bank.slot) &&
          (fold.bank.side == commit_store_fold[other-1].bank.side) &&
          (fold.row == commit_store_fold[other-1].row))
      else $error("commit: H%0d and H%0d folds of one cycle name one slot", k, other);
    end
  end

  a_walk_done_owed :
  assert property (@(posedge clk) disable iff (!checking)
      (walk_done[SIDE_Z] |-> walk_found[SIDE_Z] && history_z_done_q[walk_index[SIDE_Z]%HISTORY]) and
      (walk_done[SIDE_X] |-> walk_found[SIDE_X] && history_x_done_q[walk_index[SIDE_X]%HISTORY]))
  else $error("commit: walk end without a captured round");

  // A layer finishes on its syndrome only after every fold into it has landed
  for (genvar proc = 0; proc < NUM_PROC; proc++) begin : g_proc
    cq_bank_t read_bank;
    logic fold_now;

    assign read_bank = proc_store_syn_req[proc].bank;

    always_comb begin
      fold_now = 1'b0;
      for (int k = 0; k < COUPLING; k++) begin
        fold_now |= commit_store_fold[k].valid && (commit_store_fold[k].bank == read_bank);
      end
    end

    a_syndrome_after_fold :
    assert property (@(posedge clk) disable iff (!checking)
        proc_store_syn_req[proc].valid |->
        !pending_slots[read_bank.side][read_bank.slot] && !fold_now)
    else $error("commit: processor %0d reads a syndrome row while a fold into it is pending", proc);
  end

  // Soft clear
  a_flush_empties :
  assert property (@(posedge clk) disable iff (!checking)
      seq_core_clear.flush |=>
      (commit_proc_fold_hold == '0) && (commit_proc_post_hold == '0) &&
      (commit_store_block_valid == '0) && !commit_obs_valid)
  else $error("commit: fold hold, held bank or result left after a soft clear's flush");

  a_no_fold_after_flush :
  assert property (@(posedge clk) disable iff (!checking)
      flushed_q |->
      !commit_store_fold[0].valid && !commit_store_fold[1].valid && !commit_store_fold[2].valid)
  else $error("commit: fold leaves the walk after a soft clear's flush");

  // Results
  a_result_order :
  assert property (@(posedge clk) disable iff (!checking)
      commit_obs_valid |->
      report_found &&
      (commit_obs_data.round_valid == history_q[report_index%HISTORY].valid) &&
      (commit_obs_data.abort_marker == history_q[report_index%HISTORY].abort_marker) &&
      (commit_obs_data.experiment == history_q[report_index%HISTORY].experiment) &&
      (commit_obs_data.seq == history_q[report_index%HISTORY].seq) &&
      (commit_obs_data.first_round == history_q[report_index%HISTORY].first_round) &&
      (commit_obs_data.final_round == history_q[report_index%HISTORY].final_round))
  else $error("commit: result out of retire order");

  a_result_after_walks :
  assert property (@(posedge clk) disable iff (!checking)
      commit_obs_valid && commit_obs_data.round_valid |->
      history_z_done_q[report_index%HISTORY] && history_x_done_q[report_index%HISTORY] &&
      (history_walked_q[report_index%HISTORY] == '1))
  else $error("commit: result before both captures and walks");

  a_result_held :
  assert property (@(posedge clk) disable iff (!checking)
      commit_obs_valid && !obs_commit_ready && !seq_core_clear.flush |=>
      commit_obs_valid && $stable(
      commit_obs_data
  ))
  else $error("commit: result dropped or changed before it was taken");

  // The walk's live bits and fold targets move only in the cycle after a walk start
  logic walk_any_start;
  logic [COUPLING-1:0][SLOT_W:0] walk_targets;

  assign walk_any_start = (walk_start != '0) || (walk_correction_start != '0);

  for (genvar k = 0; k < COUPLING; k++) begin : g_walk_target
    assign walk_targets[k] = {walk_live[k], walk_target_slot[k]};
  end

  a_walk_targets_held :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      walk_any_start
  ) && !$isunknown(
      $past(walk_targets)
  ) |-> $stable(
      walk_targets
  ))
  else $error("commit: walk targets changed without a walk start");

  // The live bits of a correction walk move only in the cycle after a correction walk start
  a_walk_correction_live_held :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      walk_correction_start != '0
  ) && !$isunknown(
      $past(walk_correction_live)
  ) |-> $stable(
      walk_correction_live
  ))
  else $error("commit: correction walk live bits changed without a correction walk start");

  a_history_depth :
  assert property (@(posedge clk) disable iff (!checking) push_count_q - report_next_q < HISTORY)
  else $error("commit: checker history overrun");

endmodule
