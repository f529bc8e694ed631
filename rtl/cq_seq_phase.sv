// Chain phase and barrier control

module cq_seq_phase
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                           seq_phase_shift,
    input logic                           seq_phase_hold,
    input logic                           seq_phase_clear,
    input logic                           seq_phase_retire_valid,
    input logic                           seq_phase_memory3,
    input logic            [ TIMER_W-1:0] seq_phase_timer,
    input cq_proc_status_t [NUM_PROC-1:0] proc_seq_status,
    input logic                           commit_seq_shift_ready,

    output logic      phase_seq_shift_allowed,
    output logic      phase_seq_idle,
    output logic      phase_seq_settled,
    output logic      phase_proc_start_q,
    output cq_phase_e phase_proc_phase_q,

    output logic [NUM_SIDES-1:0] seq_commit_post_release_q,
    output logic                 seq_commit_drain_z_q,
    output logic                 seq_commit_drain_x_q,
    output logic                 seq_regs_slot_done_q,
    output logic [  TIMER_W-1:0] seq_regs_slot_cycles_q
);

  localparam logic [NUM_PROC-1:0] CAPTURE_PROCS = '1 << CAPTURE_PROC_FIRST;

  // Processors whose phase-A layers of a side read the check rows that a retired round's
  // correction folds into (positions WINDOW - COUPLING to WINDOW - 1 after the shift)
  function automatic logic [NUM_SIDES-1:0][NUM_PROC-1:0] release_procs();
    logic [NUM_SIDES-1:0][NUM_PROC-1:0] procs;
    procs = '0;
    for (int unsigned proc = 0; proc < NUM_PROC; proc++) begin
      for (int unsigned offset = 0; offset < SPAN; offset++) begin
        if (SPAN * proc + offset >= WINDOW - COUPLING) begin
          procs[proc_side(proc, PHASE_A)][proc] = 1'b1;
        end
      end
    end
    return procs;
  endfunction

  localparam logic [NUM_SIDES-1:0][NUM_PROC-1:0] RELEASE_PROCS = release_procs();

  typedef enum logic {
    STAGE_A = 1'b0,
    STAGE_B = 1'b1
  } cq_stage_e;

  cq_stage_e                              stage_q;
  logic      [NUM_PROC-1:0]               issue_wait_q;
  logic      [         1:0][NUM_PROC-1:0] drain_wait_q;
  logic                                   retire_valid_q;
  logic                                   z_due_q;
  logic                                   slot_reported_q;

  logic      [NUM_PROC-1:0]               issued_now;
  logic                                   issue_clear;
  logic      [         1:0]               drain_clear;
  logic                                   z_block;
  logic                                   start_b;
  logic                                   start_any;
  cq_phase_e                              start_phase;
  logic                                   older_phase;
  logic      [         1:0][NUM_PROC-1:0] drain_hit;
  logic      [         1:0][NUM_PROC-1:0] drain_wait_d;
  logic                                   drain_z;
  logic                                   drain_x;
  logic                                   mem2_drain_z;
  logic                                   mem2_drain_x;
  logic                                   pair_b_drained;
  cq_phase_e                              z_phase;
  logic                                   slot_done;

  // Barrier terms, including this cycle's pulses
  always_comb begin
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      issued_now[proc] = proc_seq_status[proc].issued;
    end
  end

  assign issue_clear = ((issue_wait_q & ~issued_now) == '0);
  assign drain_clear[PHASE_A] = ((drain_wait_q[PHASE_A] & ~drain_hit[PHASE_A]) == '0);
  assign drain_clear[PHASE_B] = ((drain_wait_q[PHASE_B] & ~drain_hit[PHASE_B]) == '0);

  // Hold the shift while a due Z capture of a memory-2 bank has not been taken. Phase B need
  // not wait, because no layer of phase B touches side Z of the oldest round. A memory-3 bank
  // holds the retired Z bank in the store instead, so its shift never waits for a capture.
  assign z_block = !seq_phase_memory3 &&
      ((z_due_q && !commit_seq_shift_ready) || (drain_z && retire_valid_q));

  // Phase A starts with the shift itself
  assign phase_seq_shift_allowed = (stage_q == STAGE_B) && issue_clear &&
      drain_clear[PHASE_A] && !z_block;
  assign start_b = (stage_q == STAGE_A) && issue_clear && drain_clear[PHASE_B] && !seq_phase_hold;
  assign start_any = seq_phase_shift || start_b;
  assign start_phase = start_b ? PHASE_B : PHASE_A;

  // Attribute drained pulses to the older open phase first
  assign older_phase = !phase_proc_phase_q;

  always_comb begin
    for (int phase = 0; phase < 2; phase++) begin
      for (int proc = 0; proc < NUM_PROC; proc++) begin
        drain_hit[phase][proc] = proc_seq_status[proc].drained &&
            ((logic'(phase) == older_phase) == drain_wait_q[older_phase][proc]);
      end
    end
  end

  always_comb begin
    drain_wait_d = drain_wait_q & ~drain_hit;
    if (start_any) begin
      drain_wait_d[start_phase] = '1;
    end
  end

  // A phase B has drained on a set of processors once one of them was owed a drain and none
  // still is
  function automatic logic phase_b_drained(input logic [NUM_PROC-1:0] wait_b,
                                           input logic [NUM_PROC-1:0] hit_b,
                                           input logic [NUM_PROC-1:0] procs);
    return ((wait_b & procs) != '0) && ((wait_b & ~hit_b & procs) == '0);
  endfunction

  // Derive the capture points of a memory-2 bank
  if (MEM2_Z_AFTER_A) begin : g_z_after_a
    assign mem2_drain_z = drain_hit[PHASE_A][NUM_PROC-1];
    assign mem2_drain_x = drain_hit[PHASE_B][NUM_PROC-1];
    assign z_phase = PHASE_A;
  end else begin : g_z_after_b
    logic all_b_drained;

    assign all_b_drained = phase_b_drained(drain_wait_q[PHASE_B], drain_hit[PHASE_B], '1);
    assign mem2_drain_z = all_b_drained;
    assign mem2_drain_x = all_b_drained;
    assign z_phase = PHASE_B;
  end

  // Capture both sides of a memory-3 bank once the two oldest processors have drained phase B
  assign pair_b_drained = phase_b_drained(drain_wait_q[PHASE_B], drain_hit[PHASE_B], CAPTURE_PROCS);

  // The active bank changes only while every started phase has drained, so one rule covers
  // every drain of a slot
  assign drain_z = seq_phase_memory3 ? pair_b_drained : mem2_drain_z;
  assign drain_x = seq_phase_memory3 ? pair_b_drained : mem2_drain_x;

  assign slot_done = phase_seq_shift_allowed && !slot_reported_q;

  // Every started phase has issued and drained
  assign phase_seq_idle = (issue_wait_q == '0) && (drain_wait_q == '0);
  assign phase_seq_settled = phase_seq_idle && (stage_q == STAGE_B);

  // Slot stage and phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= STAGE_B;
      phase_proc_phase_q <= PHASE_B;
      phase_proc_start_q <= 1'b0;
    end else if (seq_phase_clear) begin
      stage_q <= STAGE_B;
      phase_proc_phase_q <= PHASE_B;
      phase_proc_start_q <= 1'b0;
    end else begin
      phase_proc_start_q <= start_any;
      if (seq_phase_shift) begin
        stage_q <= STAGE_A;
      end else if (start_b) begin
        stage_q <= STAGE_B;
      end
      if (start_any) begin
        phase_proc_phase_q <= start_phase;
      end
    end
  end

  // Issue and drain tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_wait_q   <= '0;
      drain_wait_q   <= '0;
      retire_valid_q <= 1'b0;
    end else if (seq_phase_clear) begin
      issue_wait_q   <= '0;
      drain_wait_q   <= '0;
      retire_valid_q <= 1'b0;
    end else begin
      for (int proc = 0; proc < NUM_PROC; proc++) begin
        if (start_any) begin
          issue_wait_q[proc] <= 1'b1;
        end else if (issued_now[proc]) begin
          issue_wait_q[proc] <= 1'b0;
        end
      end
      drain_wait_q <= drain_wait_d;
      if (start_any && (start_phase == z_phase)) begin
        retire_valid_q <= seq_phase_retire_valid;
      end
    end
  end

  // Z capture owed to the commit unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      z_due_q <= 1'b0;
    end else if (seq_phase_clear) begin
      z_due_q <= 1'b0;
    end else if (drain_z && retire_valid_q && !seq_phase_memory3) begin
      z_due_q <= 1'b1;
    end else if (commit_seq_shift_ready) begin
      z_due_q <= 1'b0;
    end
  end

  // Release a side's correction folds once every processor that reads their rows in phase A has
  // passed the phase-A issue barrier. A processor's finishes hold its barrier, so by then every
  // such layer has read its syndrome. Sides that no phase-A layer reads stay released.
  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_release
    if (RELEASE_PROCS[side] == '0) begin : g_free
      assign seq_commit_post_release_q[side] = 1'b1;
    end else begin : g_held
      logic release_now;

      assign release_now = (stage_q == STAGE_A) &&
          ((issue_wait_q & ~issued_now & RELEASE_PROCS[side]) == '0);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seq_commit_post_release_q[side] <= 1'b0;
        end else if (seq_phase_clear || seq_phase_shift) begin
          seq_commit_post_release_q[side] <= 1'b0;
        end else if (release_now) begin
          seq_commit_post_release_q[side] <= 1'b1;
        end
      end
    end
  end

  // Drain pulses and slot time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_commit_drain_z_q <= 1'b0;
      seq_commit_drain_x_q <= 1'b0;
      seq_regs_slot_done_q <= 1'b0;
      seq_regs_slot_cycles_q <= '0;
      slot_reported_q <= 1'b1;
    end else if (seq_phase_clear) begin
      seq_commit_drain_z_q <= 1'b0;
      seq_commit_drain_x_q <= 1'b0;
      seq_regs_slot_done_q <= 1'b0;
      slot_reported_q <= 1'b1;
    end else begin
      seq_commit_drain_z_q <= drain_z;
      seq_commit_drain_x_q <= drain_x;
      seq_regs_slot_done_q <= slot_done;
      if (slot_done) begin
        seq_regs_slot_cycles_q <= seq_phase_timer;
      end
      if (seq_phase_shift) begin
        slot_reported_q <= 1'b0;
      end else if (slot_done) begin
        slot_reported_q <= 1'b1;
      end
    end
  end

endmodule
