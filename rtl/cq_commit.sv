// Commit and residual unit

module cq_commit
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input cq_cfg_active_t cfg_commit_active,
    input cq_clear_t      seq_commit_clear,

    input  logic       seq_commit_retire_push,
    input  cq_retire_t seq_commit_retire,
    input  logic       seq_commit_drain_z,
    input  logic       seq_commit_drain_x,
    output logic       commit_seq_shift_ready,
    output logic       commit_seq_idle,

    input  logic [NUM_SIDES-1:0]             seq_commit_post_release,
    output logic [NUM_SIDES-1:0][WINDOW-1:0] commit_proc_fold_hold,
    output logic [NUM_SIDES-1:0][WINDOW-1:0] commit_proc_post_hold,

    output cq_bank_t                                    commit_store_capture_bank,
    input  logic            [     VARS-1:0]             store_commit_capture_faults,
    input  cq_side_levels_t                             store_commit_capture_levels,
    output logic            [   SLOT_W-1:0]             commit_store_syn_slot,
    input  logic            [NUM_SIDES-1:0][CHECKS-1:0] store_commit_syn,
    output cq_syn_folds_t                               commit_store_fold,
    output logic            [NUM_SIDES-1:0]             commit_store_block_valid,
    output logic            [NUM_SIDES-1:0][SLOT_W-1:0] commit_store_block_slot,

    output logic       commit_obs_valid,
    input  logic       obs_commit_ready,
    output cq_commit_t commit_obs_data
);

  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned DESC_W = $clog2(DESC_DEPTH);
  localparam int unsigned DESC_COUNT_W = $clog2(DESC_DEPTH + 1);

  typedef enum logic [2:0] {
    ENG_IDLE = 3'd0,
    ENG_SYN = 3'd1,
    ENG_WALK = 3'd2,
    ENG_EMIT = 3'd3,
    ENG_RELEASE = 3'd4
  } cq_engine_e;

  // Retire descriptor queue
  cq_retire_t [DESC_DEPTH-1:0] desc_q;
  logic [DESC_DEPTH-1:0] desc_z_drained_q;
  logic [DESC_DEPTH-1:0] desc_x_drained_q;
  logic [DESC_DEPTH-1:0] desc_copied_q;
  logic [NUM_SIDES-1:0][DESC_DEPTH-1:0] desc_captured_q;
  logic [NUM_SIDES-1:0][DESC_DEPTH-1:0] desc_walked_q;
  logic [DESC_W-1:0] head_q;
  logic [DESC_W-1:0] tail_q;
  logic [DESC_W-1:0] newest;
  logic [DESC_W-1:0] z_ptr_q;
  logic [DESC_W-1:0] x_ptr_q;
  logic [DESC_COUNT_W-1:0] count_q;
  logic [DESC_COUNT_W-1:0] job_count_q;
  cq_retire_t head_desc;
  logic newest_valid;
  logic [SLOT_W-1:0] newest_slot;
  logic queue_empty;
  logic head_job;
  logic push_job;
  logic desc_pop;
  logic clear_flush;
  logic unused_clear;

  // Engine
  cq_engine_e state_q;
  logic [SLOT_W-1:0] syn_slot_q;
  cq_bank_t capture_bank_q;
  logic [NUM_SIDES-1:0][VARS-1:0] faults_q;
  logic [NUM_SIDES-1:0][CHECKS-1:0] residual_q;
  logic commit_obs_valid_q;
  logic syn_copy;
  logic capture_z;
  logic capture_x;
  logic [NUM_SIDES-1:0] head_captured;
  logic [NUM_SIDES-1:0] head_walked;
  logic [NUM_SIDES-1:0] walk_start;
  logic [NUM_SIDES-1:0] walk_done;
  logic walk_residual_valid;
  logic walk_residual_side;
  logic [ROW_W-1:0] walk_residual_row;
  logic [CIRC-1:0] walk_residual_mask;
  logic [COUPLING-1:0] head_live;
  logic [NUM_SIDES-1:0][CHECKS-1:0] residual_d;

  // Correction live bits
  logic [DESC_DEPTH-1:0][COUPLING-1:0] desc_correction_live_q;
  logic [COUPLING-1:0] retire_correction_live;
  logic [COUPLING-1:0] head_correction_live;

  // Post-processing of the head round
  cq_side_levels_t [NUM_SIDES-1:0] levels_q;
  logic [NUM_SIDES-1:0][VARS-1:0] correction_q;
  logic [NUM_SIDES-1:0] post_due_q;
  logic [NUM_SIDES-1:0] post_busy_q;
  logic [NUM_SIDES-1:0] post_processed_q;
  logic [NUM_SIDES-1:0] unsolved_q;
  logic [NUM_SIDES-1:0] correction_due_q;
  logic [NUM_SIDES-1:0] correction_walking_q;
  logic post_enable;
  logic [NUM_SIDES-1:0] post_start;
  logic [NUM_SIDES-1:0] post_result;
  logic [NUM_SIDES-1:0] post_pending;
  logic [NUM_SIDES-1:0] correction_start;
  logic [NUM_SIDES-1:0] correction_done;
  logic [NUM_SIDES-1:0] correction_dropped;
  logic [NUM_SIDES-1:0] correction_owed;
  logic head_retired;
  logic head_late;
  logic [WINDOW-1:0] head_targets;
  cq_post_job_t [NUM_SIDES-1:0] commit_post_job;
  logic [NUM_SIDES-1:0] post_commit_busy;
  cq_post_result_t [NUM_SIDES-1:0] post_commit_result;

  // Fold-owed bits
  logic [NUM_SIDES-1:0] owed_q;
  logic [NUM_SIDES-1:0][DESC_W-1:0] owed_desc_q;
  logic [NUM_SIDES-1:0][WINDOW-1:0] owed_slots_q;
  logic [NUM_SIDES-1:0] owed_set;
  logic [NUM_SIDES-1:0] owed_clear;
  logic [COUPLING-1:0] newest_live;
  logic [WINDOW-1:0] newest_targets;

  // Shift decision
  logic memory3;
  logic newest_owes_copy;
  logic newest_owes_z;
  logic newest_slot_held;
  logic shift_ready_memory2;
  logic shift_ready_memory3;

  assign head_desc = desc_q[head_q];
  assign newest = tail_q - 1'b1;
  assign newest_valid = desc_q[newest].valid;
  assign newest_slot = desc_q[newest].slot;
  assign queue_empty = (count_q == '0);
  assign memory3 = cfg_commit_active.memory3;
  assign post_enable = cfg_commit_active.post.enable;

  // A soft clear empties the queue, the engine, the walk and the owed bits in its flush cycle
  assign clear_flush = seq_commit_clear.flush;
  assign unused_clear = seq_commit_clear.active;

  // Queue descriptors at every shift
  always_ff @(posedge clk) begin
    if (seq_commit_retire_push) begin
      desc_q[tail_q] <= seq_commit_retire;
    end
  end

  assign head_job = head_desc.valid || head_desc.abort_marker;
  assign push_job = seq_commit_retire_push &&
      (seq_commit_retire.valid || seq_commit_retire.abort_marker);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_z_drained_q <= '0;
      desc_x_drained_q <= '0;
      desc_copied_q <= '0;
      desc_captured_q <= '0;
      desc_walked_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      z_ptr_q <= '0;
      x_ptr_q <= '0;
      count_q <= '0;
      job_count_q <= '0;
    end else if (clear_flush) begin
      desc_z_drained_q <= '0;
      desc_x_drained_q <= '0;
      desc_copied_q <= '0;
      desc_captured_q <= '0;
      desc_walked_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      z_ptr_q <= '0;
      x_ptr_q <= '0;
      count_q <= '0;
      job_count_q <= '0;
    end else begin
      if (seq_commit_retire_push) begin
        desc_z_drained_q[tail_q] <= 1'b0;
        desc_x_drained_q[tail_q] <= 1'b0;
        desc_copied_q[tail_q] <= 1'b0;
        for (int side = 0; side < NUM_SIDES; side++) begin
          desc_captured_q[side][tail_q] <= 1'b0;
          desc_walked_q[side][tail_q]   <= 1'b0;
        end
        tail_q <= tail_q + 1'b1;
      end

      if (seq_commit_drain_z) begin
        desc_z_drained_q[z_ptr_q] <= 1'b1;
        z_ptr_q <= z_ptr_q + 1'b1;
      end
      if (seq_commit_drain_x) begin
        desc_x_drained_q[x_ptr_q] <= 1'b1;
        x_ptr_q <= x_ptr_q + 1'b1;
      end

      if (syn_copy) begin
        desc_copied_q[head_q] <= 1'b1;
      end
      if (capture_z) begin
        desc_captured_q[SIDE_Z][head_q] <= 1'b1;
      end
      if (capture_x) begin
        desc_captured_q[SIDE_X][head_q] <= 1'b1;
      end
      for (int side = 0; side < NUM_SIDES; side++) begin
        if (walk_done[side]) begin
          desc_walked_q[side][head_q] <= 1'b1;
        end
      end

      if (desc_pop) begin
        head_q <= head_q + 1'b1;
      end
      if (seq_commit_retire_push != desc_pop) begin
        count_q <= seq_commit_retire_push ? count_q + 1'b1 : count_q - 1'b1;
      end
      if (push_job != (desc_pop && head_job)) begin
        job_count_q <= push_job ? job_count_q + 1'b1 : job_count_q - 1'b1;
      end
    end
  end

  // Engine steps
  assign head_captured[SIDE_Z] = desc_captured_q[SIDE_Z][head_q];
  assign head_captured[SIDE_X] = desc_captured_q[SIDE_X][head_q];
  assign head_walked[SIDE_Z] = desc_walked_q[SIDE_Z][head_q] || walk_done[SIDE_Z];
  assign head_walked[SIDE_X] = desc_walked_q[SIDE_X][head_q] || walk_done[SIDE_X];

  // X waits for the cycle after the Z capture, because the capture port reads one bank a cycle
  assign syn_copy = (state_q == ENG_SYN);
  assign capture_z = (state_q == ENG_WALK) && !head_captured[SIDE_Z] && desc_z_drained_q[head_q];
  assign capture_x = (state_q == ENG_WALK) && head_captured[SIDE_Z] &&
      !head_captured[SIDE_X] && desc_x_drained_q[head_q];
  assign walk_start[SIDE_Z] = capture_z;
  assign walk_start[SIDE_X] = capture_x;
  assign desc_pop = (state_q == ENG_RELEASE) && desc_z_drained_q[head_q] &&
      desc_x_drained_q[head_q] && (correction_due_q == '0) && (correction_walking_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ENG_IDLE;
      commit_obs_valid_q <= 1'b0;
    end else if (clear_flush) begin
      state_q <= ENG_IDLE;
      commit_obs_valid_q <= 1'b0;
    end else begin
      case (state_q)
        ENG_IDLE: begin
          if (!queue_empty) begin
            if (head_desc.valid) begin
              state_q <= ENG_SYN;
            end else if (head_desc.abort_marker) begin
              state_q <= ENG_EMIT;
              commit_obs_valid_q <= 1'b1;
            end else begin
              state_q <= ENG_RELEASE;
            end
          end
        end
        ENG_SYN: state_q <= ENG_WALK;
        ENG_WALK: begin
          if ((head_walked == '1) && (post_pending == '0)) begin
            state_q <= ENG_EMIT;
            commit_obs_valid_q <= 1'b1;
          end
        end
        ENG_EMIT: begin
          if (obs_commit_ready) begin
            state_q <= ENG_RELEASE;
            commit_obs_valid_q <= 1'b0;
          end
        end
        default: begin
          if (desc_pop) begin
            state_q <= ENG_IDLE;
          end
        end
      endcase
    end
  end

  // Syndrome copy and capture addresses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_slot_q <= '0;
      capture_bank_q <= '0;
    end else begin
      if ((state_q == ENG_IDLE) && !queue_empty) begin
        syn_slot_q <= head_desc.slot;
        capture_bank_q.side <= 1'(SIDE_Z);
        capture_bank_q.slot <= head_desc.slot;
      end else if (capture_z) begin
        capture_bank_q.side <= 1'(SIDE_X);
      end
    end
  end

  assign commit_store_syn_slot = syn_slot_q;
  assign commit_store_capture_bank = capture_bank_q;

  // Accumulate the residual, which a solved side clears
  always_comb begin
    residual_d = residual_q;
    if (syn_copy) begin
      residual_d = store_commit_syn;
    end else if (walk_residual_valid) begin
      for (int row = 0; row < BLOCK_ROWS; row++) begin
        if (walk_residual_row == ROW_W'(row)) begin
          residual_d[walk_residual_side][row*CIRC+:CIRC] =
              residual_q[walk_residual_side][row*CIRC+:CIRC] ^ walk_residual_mask;
        end
      end
    end
    for (int side = 0; side < NUM_SIDES; side++) begin
      if (post_result[side] && post_commit_result[side].solved) begin
        residual_d[side] = '0;
      end
    end
  end

  // Capture sign bits and levels, and add a solved side's correction to its faults
  always_ff @(posedge clk) begin
    if (capture_z) begin
      faults_q[SIDE_Z] <= store_commit_capture_faults;
      levels_q[SIDE_Z] <= store_commit_capture_levels;
    end
    if (capture_x) begin
      faults_q[SIDE_X] <= store_commit_capture_faults;
      levels_q[SIDE_X] <= store_commit_capture_levels;
    end
    for (int side = 0; side < NUM_SIDES; side++) begin
      if (post_result[side] && post_commit_result[side].solved) begin
        faults_q[side] <= faults_q[side] ^ post_commit_result[side].correction;
        correction_q[side] <= post_commit_result[side].correction;
      end
    end
    residual_q <= residual_d;
  end

  // Row walk for the residual and the folds, with H3 folds only from a memory-3 bank
  assign head_live = {
    head_desc.fold_live_3 && memory3, head_desc.fold_live_2, head_desc.fold_live_1
  };

  // Take each round's correction targets from the round pushed behind it, because a marker
  // entering at the retiring shift clears them (Microarchitecture document, Post-processor)
  assign retire_correction_live = {
    seq_commit_retire.fold_live_2 && !seq_commit_retire.first_round,
    seq_commit_retire.fold_live_1 && !seq_commit_retire.first_round,
    seq_commit_retire.valid && !seq_commit_retire.first_round
  };

  always_ff @(posedge clk) begin
    if (seq_commit_retire_push) begin
      desc_correction_live_q[newest] <= retire_correction_live;
    end
  end

  assign head_correction_live = {
    desc_correction_live_q[head_q][2] && memory3, desc_correction_live_q[head_q][1:0]
  };

  cq_commit_walk u_commit_walk (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .cfg_commit_active           (cfg_commit_active),
      .engine_walk_clear           (clear_flush),
      .engine_walk_start           (walk_start),
      .engine_walk_slot            (head_desc.slot),
      .engine_walk_live            (head_live),
      .engine_walk_correction_live (head_correction_live),
      .engine_walk_faults          (faults_q),
      .engine_walk_correction_start(correction_start),
      .engine_walk_corrections     (correction_q),
      .walk_engine_done            (walk_done),
      .walk_engine_correction_done (correction_done),
      .walk_engine_residual_valid  (walk_residual_valid),
      .walk_engine_residual_side   (walk_residual_side),
      .walk_engine_residual_row    (walk_residual_row),
      .walk_engine_residual_mask   (walk_residual_mask),
      .commit_store_fold           (commit_store_fold)
  );

  // Start a job once a side's walk leaves a residual, and take its result. A side whose residual
  // is zero adds no cycle, which keeps a bank with the post-processor off on its old timing.
  always_comb begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      post_start[side] = post_due_q[side] && !post_commit_busy[side];
      post_result[side] = post_busy_q[side] && post_commit_result[side].valid;
      post_pending[side] = post_due_q[side] || (post_busy_q[side] && !post_result[side]) ||
          (walk_done[side] && post_enable && (residual_d[side] != '0));
      commit_post_job[side].valid = post_start[side];
      commit_post_job[side].final_round = head_desc.final_round;
      commit_post_job[side].residual = residual_q[side];
      commit_post_job[side].level = levels_q[side];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_due_q <= '0;
      post_busy_q <= '0;
      post_processed_q <= '0;
      unsolved_q <= '0;
      correction_due_q <= '0;
      correction_walking_q <= '0;
    end else if (clear_flush || syn_copy) begin
      post_due_q <= '0;
      post_busy_q <= '0;
      post_processed_q <= '0;
      unsolved_q <= '0;
      correction_due_q <= '0;
      correction_walking_q <= '0;
    end else begin
      for (int side = 0; side < NUM_SIDES; side++) begin
        if (walk_done[side] && post_enable && (residual_d[side] != '0)) begin
          post_due_q[side] <= 1'b1;
          post_processed_q[side] <= 1'b1;
        end else if (post_start[side]) begin
          post_due_q[side] <= 1'b0;
        end
        if (post_start[side]) begin
          post_busy_q[side] <= 1'b1;
        end else if (post_result[side]) begin
          post_busy_q[side] <= 1'b0;
        end
        if (post_result[side] && !post_commit_result[side].solved) begin
          unsolved_q[side] <= 1'b1;
        end
        if (post_result[side] && post_commit_result[side].solved && (head_live != '0)) begin
          correction_due_q[side] <= 1'b1;
        end else if (correction_start[side] || correction_dropped[side]) begin
          correction_due_q[side] <= 1'b0;
        end
        if (correction_start[side]) begin
          correction_walking_q[side] <= 1'b1;
        end else if (correction_done[side]) begin
          correction_walking_q[side] <= 1'b0;
        end
      end
    end
  end

  cq_post u_post (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_post_row      (cfg_commit_active.row),
      .commit_post_flush (clear_flush),
      .commit_post_job   (commit_post_job),
      .post_commit_busy  (post_commit_busy),
      .post_commit_result(post_commit_result)
  );

  // Walk the correction's folds once the head round has retired, and on a side whose phase-A
  // layers read the targets only once the sequencer releases it. A round still owing them at a
  // later shift walks at once, because the phase-A layers of that slot must see them.
  assign head_retired = head_desc.valid && (count_q > DESC_COUNT_W'(1));
  assign head_late = head_desc.valid && (count_q > DESC_COUNT_W'(2));

  always_comb begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      correction_start[side] = correction_due_q[side] && head_retired &&
          (head_correction_live != '0) && (seq_commit_post_release[side] || head_late);
      correction_dropped[side] = correction_due_q[side] && head_retired &&
          (head_correction_live == '0);
    end
  end

  // Owe the correction's folds from the shift that retires the head round until its side has
  // found no correction or walked it. The hold spares the phase-A layers of the slot that this
  // shift starts, which finish before the release.
  always_comb begin
    head_targets = '0;
    for (int k = 1; k <= COUPLING; k++) begin
      for (int slot = 0; slot < WINDOW; slot++) begin
        if (head_correction_live[k-1] && (slot_add(head_desc.slot, k) == SLOT_W'(slot))) begin
          head_targets[slot] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      correction_owed[side] = post_enable && head_retired && (head_correction_live != '0) &&
          (!desc_walked_q[side][head_q] || post_due_q[side] || post_busy_q[side] ||
           correction_due_q[side] || correction_walking_q[side]);
      commit_proc_post_hold[side] =
          (correction_owed[side] && (seq_commit_post_release[side] || head_late)) ?
          head_targets : '0;
    end
  end

  // Owe a fold at the shift that retires a round whose walk of that side is still to finish.
  // The walk's own end in the push cycle wins over the set.
  assign newest_live = {
    desc_q[newest].fold_live_3 && memory3, desc_q[newest].fold_live_2, desc_q[newest].fold_live_1
  };

  always_comb begin
    newest_targets = '0;
    for (int k = 1; k <= COUPLING; k++) begin
      for (int slot = 0; slot < WINDOW; slot++) begin
        if (newest_live[k-1] && (slot_add(newest_slot, k) == SLOT_W'(slot))) begin
          newest_targets[slot] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      owed_set[side] = seq_commit_retire_push && !queue_empty && newest_valid &&
          (newest_live != '0) && !desc_walked_q[side][newest];
      owed_clear[side] = walk_done[side] &&
          (head_q == (owed_set[side] ? newest : owed_desc_q[side]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
      owed_desc_q <= '0;
      owed_slots_q <= '0;
    end else if (clear_flush) begin
      owed_q <= '0;
      owed_desc_q <= '0;
      owed_slots_q <= '0;
    end else begin
      for (int side = 0; side < NUM_SIDES; side++) begin
        if (owed_clear[side]) begin
          owed_q[side] <= 1'b0;
        end else if (owed_set[side]) begin
          owed_q[side] <= 1'b1;
          owed_desc_q[side] <= newest;
          owed_slots_q[side] <= newest_targets;
        end
      end
    end
  end

  always_comb begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      commit_proc_fold_hold[side] = owed_q[side] ? owed_slots_q[side] : '0;
    end
  end

  // Decide whether the next shift may reuse the newest descriptor's slot
  assign newest_owes_copy = !queue_empty && newest_valid && !desc_copied_q[newest];
  assign newest_owes_z = !queue_empty && newest_valid && !desc_captured_q[SIDE_Z][newest];

  always_comb begin
    newest_slot_held = 1'b0;
    for (int slot = 0; slot < WINDOW; slot++) begin
      if (!queue_empty && (newest_slot == SLOT_W'(slot))) begin
        newest_slot_held = commit_proc_fold_hold[SIDE_X][slot] ||
            commit_proc_fold_hold[SIDE_Z][slot];
      end
    end
  end

  assign shift_ready_memory2 = !newest_owes_z && !newest_slot_held;
  assign shift_ready_memory3 = !newest_owes_copy && (owed_q == '0);
  assign commit_seq_shift_ready = (count_q < DESC_COUNT_W'(DESC_DEPTH)) &&
      !seq_commit_retire_push && (memory3 ? shift_ready_memory3 : shift_ready_memory2);
  assign commit_seq_idle = (job_count_q == '0) && !commit_obs_valid_q && (post_commit_busy == '0);

  // Hold the retired round's banks until their captures
  always_comb begin
    commit_store_block_valid = '0;
    commit_store_block_valid[SIDE_X] = head_desc.valid && !head_captured[SIDE_X] &&
        (count_q > DESC_COUNT_W'(1));
    commit_store_block_valid[SIDE_Z] = memory3 && head_desc.valid && !head_captured[SIDE_Z] &&
        (count_q > DESC_COUNT_W'(1));
    commit_store_block_slot[SIDE_X] = head_desc.slot;
    commit_store_block_slot[SIDE_Z] = head_desc.slot;
  end

  // Result to the frame unit
  always_comb begin
    commit_obs_data.round_valid = head_desc.valid;
    commit_obs_data.abort_marker = head_desc.abort_marker;
    commit_obs_data.cause = head_desc.cause;
    commit_obs_data.first_round = head_desc.first_round;
    commit_obs_data.final_round = head_desc.final_round;
    commit_obs_data.experiment = head_desc.experiment;
    commit_obs_data.seq = head_desc.seq;
    commit_obs_data.faults = head_desc.valid ? faults_q : '0;
    commit_obs_data.residual = head_desc.valid ? residual_q : '0;
    commit_obs_data.post_processed = head_desc.valid ? post_processed_q : '0;
    commit_obs_data.unsolved = head_desc.valid ? unsolved_q : '0;
  end

  assign commit_obs_valid = commit_obs_valid_q;

endmodule
