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

    output logic [NUM_SIDES-1:0][WINDOW-1:0] commit_proc_fold_busy,

    output cq_bank_t                                 commit_store_capture_bank,
    input  logic         [     VARS-1:0]             store_commit_capture_faults,
    output logic         [   SLOT_W-1:0]             commit_store_syn_slot,
    input  logic         [NUM_SIDES-1:0][CHECKS-1:0] store_commit_syn,
    output cq_syn_fold_t                             commit_store_fold,
    output logic         [NUM_SIDES-1:0]             commit_store_block_valid,
    output logic         [NUM_SIDES-1:0][SLOT_W-1:0] commit_store_block_slot,

    output logic       commit_obs_valid,
    input  logic       obs_commit_ready,
    output cq_commit_t commit_obs_data
);

  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned DESC_W = $clog2(DESC_DEPTH);
  localparam int unsigned DESC_COUNT_W = $clog2(DESC_DEPTH + 1);
  localparam int unsigned BUSY_W = 2;

  typedef enum logic [2:0] {
    ENG_IDLE = 3'd0,
    ENG_SYN = 3'd1,
    ENG_WAIT_Z = 3'd2,
    ENG_WALK_Z = 3'd3,
    ENG_WAIT_X = 3'd4,
    ENG_WALK_X = 3'd5,
    ENG_EMIT = 3'd6,
    ENG_RELEASE = 3'd7
  } cq_engine_e;

  // Retire descriptor queue
  cq_retire_t [DESC_DEPTH-1:0] desc_q;
  logic [DESC_DEPTH-1:0] desc_z_drained_q;
  logic [DESC_DEPTH-1:0] desc_x_drained_q;
  logic [DESC_W-1:0] head_q;
  logic [DESC_W-1:0] tail_q;
  logic [DESC_W-1:0] z_ptr_q;
  logic [DESC_W-1:0] x_ptr_q;
  logic [DESC_COUNT_W-1:0] count_q;
  logic [DESC_COUNT_W-1:0] job_count_q;
  logic tail_z_owed_q;
  logic [SLOT_W-1:0] tail_slot;
  logic tail_fold_pending;
  cq_retire_t head_desc;
  logic desc_pop;
  logic clear_flush;
  logic unused_clear;

  // Engine
  cq_engine_e state_q;
  logic head_x_done_q;
  logic [SLOT_W-1:0] syn_slot_q;
  cq_bank_t capture_bank_q;
  logic [NUM_SIDES-1:0][VARS-1:0] faults_q;
  logic [NUM_SIDES-1:0][CHECKS-1:0] residual_q;
  logic commit_obs_valid_q;
  logic capture_z;
  logic capture_x;
  logic walk_start;
  logic walk_side_q;
  logic walk_done;
  logic walk_residual_valid;
  logic [ROW_W-1:0] walk_residual_row;
  logic [CIRC-1:0] walk_residual_mask;

  // Fold-busy counters
  logic [NUM_SIDES-1:0][WINDOW-1:0][BUSY_W-1:0] busy_count_q;
  logic [NUM_SIDES-1:0][WINDOW-1:0] busy_inc;
  logic [NUM_SIDES-1:0][WINDOW-1:0] busy_dec;

  assign head_desc = desc_q[head_q];

  // A soft clear empties the queue, the engine and the busy counters in its flush cycle
  assign clear_flush = seq_commit_clear.flush;
  assign unused_clear = seq_commit_clear.active;

  // Window slot arithmetic
  function automatic logic [SLOT_W-1:0] slot_next(input logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(WINDOW - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Queue descriptors at every shift
  always_ff @(posedge clk) begin
    if (seq_commit_retire_push) begin
      desc_q[tail_q] <= seq_commit_retire;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_z_drained_q <= '0;
      desc_x_drained_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      z_ptr_q <= '0;
      x_ptr_q <= '0;
      count_q <= '0;
      job_count_q <= '0;
      tail_z_owed_q <= 1'b0;
    end else if (clear_flush) begin
      desc_z_drained_q <= '0;
      desc_x_drained_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      z_ptr_q <= '0;
      x_ptr_q <= '0;
      count_q <= '0;
      job_count_q <= '0;
      tail_z_owed_q <= 1'b0;
    end else begin
      if (seq_commit_retire_push) begin
        desc_z_drained_q[tail_q] <= 1'b0;
        desc_x_drained_q[tail_q] <= 1'b0;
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
      if (desc_pop) begin
        head_q <= head_q + 1'b1;
      end
      if (seq_commit_retire_push != desc_pop) begin
        count_q <= seq_commit_retire_push ? count_q + 1'b1 : count_q - 1'b1;
      end
      if ((seq_commit_retire_push && (seq_commit_retire.valid ||
                                      seq_commit_retire.abort_marker)) !=
          (desc_pop && (head_desc.valid || head_desc.abort_marker))) begin
        job_count_q <= (desc_pop && (head_desc.valid || head_desc.abort_marker)) ?
            job_count_q - 1'b1 : job_count_q + 1'b1;
      end
      if (seq_commit_retire_push) begin
        tail_z_owed_q <= seq_commit_retire.valid;
      end else if (capture_z) begin
        tail_z_owed_q <= 1'b0;
      end
    end
  end

  // An aborted round retires without a commit, but a fold of an older round may still be on
  // its way into that slot. Hold the shift until it lands, or it would hit the new round.
  assign tail_slot = desc_q[tail_q-1'b1].slot;
  always_comb begin
    tail_fold_pending = 1'b0;
    for (int slot = 0; slot < WINDOW; slot++) begin
      if ((count_q != '0) && (tail_slot == SLOT_W'(slot))) begin
        tail_fold_pending = (busy_count_q[SIDE_X][slot] != '0) ||
            (busy_count_q[SIDE_Z][slot] != '0);
      end
    end
  end

  assign commit_seq_shift_ready = (count_q < DESC_COUNT_W'(DESC_DEPTH)) && !tail_z_owed_q &&
      !tail_fold_pending;
  assign commit_seq_idle = (job_count_q == '0) && !commit_obs_valid_q;

  // Engine steps
  assign capture_z = (state_q == ENG_WAIT_Z) && desc_z_drained_q[head_q];
  assign capture_x = (state_q == ENG_WAIT_X) && desc_x_drained_q[head_q];
  assign walk_start = capture_z || capture_x;
  assign desc_pop = (state_q == ENG_RELEASE) && desc_z_drained_q[head_q] &&
      desc_x_drained_q[head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ENG_IDLE;
      head_x_done_q <= 1'b0;
      commit_obs_valid_q <= 1'b0;
    end else if (clear_flush) begin
      state_q <= ENG_IDLE;
      head_x_done_q <= 1'b0;
      commit_obs_valid_q <= 1'b0;
    end else begin
      case (state_q)
        ENG_IDLE: begin
          if (count_q != '0) begin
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
        ENG_SYN: state_q <= ENG_WAIT_Z;
        ENG_WAIT_Z: begin
          if (capture_z) begin
            state_q <= ENG_WALK_Z;
          end
        end
        ENG_WALK_Z: begin
          if (walk_done) begin
            state_q <= ENG_WAIT_X;
          end
        end
        ENG_WAIT_X: begin
          if (capture_x) begin
            state_q <= ENG_WALK_X;
            head_x_done_q <= 1'b1;
          end
        end
        ENG_WALK_X: begin
          if (walk_done) begin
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
            head_x_done_q <= 1'b0;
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
      walk_side_q <= 1'b0;
    end else begin
      if ((state_q == ENG_IDLE) && (count_q != '0)) begin
        syn_slot_q <= head_desc.slot;
        capture_bank_q.side <= 1'(SIDE_Z);
        capture_bank_q.slot <= head_desc.slot;
      end else if (capture_z) begin
        capture_bank_q.side <= 1'(SIDE_X);
      end
      if (walk_start) begin
        walk_side_q <= capture_z;
      end
    end
  end

  assign commit_store_syn_slot = syn_slot_q;
  assign commit_store_capture_bank = capture_bank_q;

  // Capture sign bits and accumulate the residual
  always_ff @(posedge clk) begin
    if (capture_z) begin
      faults_q[SIDE_Z] <= store_commit_capture_faults;
    end
    if (capture_x) begin
      faults_q[SIDE_X] <= store_commit_capture_faults;
    end
    if (state_q == ENG_SYN) begin
      residual_q <= store_commit_syn;
    end else if (walk_residual_valid) begin
      for (int row = 0; row < BLOCK_ROWS; row++) begin
        if (walk_residual_row == ROW_W'(row)) begin
          residual_q[walk_side_q][row*CIRC+:CIRC] <=
              residual_q[walk_side_q][row*CIRC+:CIRC] ^ walk_residual_mask;
        end
      end
    end
  end

  // Circulant walk for the residual and the folds
  cq_commit_walk u_commit_walk (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cfg_commit_active         (cfg_commit_active),
      .engine_walk_clear         (clear_flush),
      .engine_walk_start         (walk_start),
      .engine_walk_side          (capture_z),
      .engine_walk_slot          (head_desc.slot),
      .engine_walk_live_1        (head_desc.fold_live_1),
      .engine_walk_live_2        (head_desc.fold_live_2),
      .engine_walk_faults        (faults_q[walk_side_q]),
      .walk_engine_done          (walk_done),
      .walk_engine_residual_valid(walk_residual_valid),
      .walk_engine_residual_row  (walk_residual_row),
      .walk_engine_residual_mask (walk_residual_mask),
      .commit_store_fold         (commit_store_fold)
  );

  // Mark fold targets busy from the drain pulse until the walk ends
  always_comb begin
    busy_inc = '0;
    busy_dec = '0;
    if (seq_commit_drain_z && desc_q[z_ptr_q].valid) begin
      busy_inc[SIDE_Z][slot_next(desc_q[z_ptr_q].slot)] = desc_q[z_ptr_q].fold_live_1;
      busy_inc[SIDE_Z][slot_next(slot_next(desc_q[z_ptr_q].slot))] = desc_q[z_ptr_q].fold_live_2;
    end
    if (seq_commit_drain_x && desc_q[x_ptr_q].valid) begin
      busy_inc[SIDE_X][slot_next(desc_q[x_ptr_q].slot)] = desc_q[x_ptr_q].fold_live_1;
      busy_inc[SIDE_X][slot_next(slot_next(desc_q[x_ptr_q].slot))] = desc_q[x_ptr_q].fold_live_2;
    end
    if (walk_done) begin
      busy_dec[walk_side_q][slot_next(head_desc.slot)] = head_desc.fold_live_1;
      busy_dec[walk_side_q][slot_next(slot_next(head_desc.slot))] = head_desc.fold_live_2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_count_q <= '0;
    end else if (clear_flush) begin
      busy_count_q <= '0;
    end else begin
      for (int side = 0; side < NUM_SIDES; side++) begin
        for (int slot = 0; slot < WINDOW; slot++) begin
          if (busy_inc[side][slot] && !busy_dec[side][slot]) begin
            busy_count_q[side][slot] <= busy_count_q[side][slot] + 1'b1;
          end else if (!busy_inc[side][slot] && busy_dec[side][slot]) begin
            busy_count_q[side][slot] <= busy_count_q[side][slot] - 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int slot = 0; slot < WINDOW; slot++) begin
        commit_proc_fold_busy[side][slot] = (busy_count_q[side][slot] != '0);
      end
    end
  end

  // Hold the retired X bank until its capture
  always_comb begin
    commit_store_block_valid = '0;
    commit_store_block_slot = '0;
    commit_store_block_valid[SIDE_X] = head_desc.valid && !head_x_done_q &&
        (count_q > DESC_COUNT_W'(1));
    commit_store_block_slot[SIDE_X] = head_desc.slot;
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
  end

  assign commit_obs_valid = commit_obs_valid_q;

endmodule
