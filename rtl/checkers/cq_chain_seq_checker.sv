// Sequencer checker

module cq_chain_seq_checker
  import cq_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               ingest_seq_head_valid,
    input cq_round_entry_t                                    ingest_seq_head,
    input logic                                               seq_ingest_pop,
    input logic                                               cfg_seq_swap_pending,
    input logic                                               cfg_seq_memory3,
    input logic                                               seq_cfg_swap,
    input cq_seq_proc_t                                       seq_proc_ctrl,
    input cq_proc_status_t [                    NUM_PROC-1:0] proc_seq_status,
    input cq_store_shift_t                                    seq_store_shift,
    input logic                                               seq_commit_retire_push,
    input cq_retire_t                                         seq_commit_retire,
    input logic                                               seq_commit_drain_z,
    input logic                                               seq_commit_drain_x,
    input logic                                               z_due,
    input logic                                               commit_seq_idle,
    input logic                                               obs_seq_idle,
    input logic                                               obs_seq_ff_taken,
    input logic                                               obs_seq_records_taken,
    input logic                                               obs_seq_ff_valid,
    input logic                                               soft_clear,
    input cq_clear_t                                          seq_core_clear,
    input logic                                               clear_busy,
    input logic                                               dma_seq_busy,
    input logic                                               shift_fire,
    input logic            [          $clog2(FF_DEPTH+1)-1:0] ff_credit_q,
    input logic            [$clog2(RECORD_QUEUE_DEPTH+1)-1:0] record_credit_q
);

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

  // Independent copy of the window
  typedef struct packed {
    logic             occupied;
    logic             valid;
    logic             first_round;
    logic             final_round;
    logic             soft_round;
    logic             abort_marker;
    logic [EXP_W-1:0] experiment;
    logic [SEQ_W-1:0] seq;
  } cq_shadow_pos_t;

  cq_shadow_pos_t [WINDOW-1:0] shadow_q;
  cq_shadow_pos_t [WINDOW-1:0] shadow_d;
  cq_shadow_pos_t              shadow_entry;
  logic                        flushing_q;
  int unsigned                 since_shift_q;
  logic           [SLOT_W-1:0] expected_slot_q;
  logic                        entry_marker;
  logic                        moving_needs_credit;
  logic                        shadow_idle;
  logic                        window_mismatch;
  logic                        r1_violation;
  logic                        head_may_not_enter;

  // Phase bookkeeping from the ports
  int unsigned                 start_count_q;
  int unsigned                 issued_count_q      [NUM_PROC];
  int unsigned                 drained_count_q     [NUM_PROC];
  int unsigned                 starts_in_slot_q;
  logic                        shift_barrier_ok;
  logic                        phases_drained;
  logic                        start_barrier_ok;

  // Capture points from the drained pulses. Each start takes a ring entry, which records
  // its phase and the processors that have drained it.
  localparam int unsigned RING = 4;

  typedef logic [NUM_PROC-1:0] cq_proc_mask_t;

  // Derive the processors that reach the oldest round through H3 from the window shape, not
  // from the package's capture constant, so that a wrong constant shows here
  localparam int unsigned FIRST_REACHING_PROC = (WINDOW - 1 - COUPLING) / SPAN;
  localparam cq_proc_mask_t PAIR_PROCS = '1 << FIRST_REACHING_PROC;
  localparam cq_proc_mask_t OLDEST_PROC = 1 << (NUM_PROC - 1);

  cq_phase_e                ring_phase_q    [RING];
  logic      [NUM_PROC-1:0] ring_drained_q  [RING];
  logic      [NUM_PROC-1:0] ring_drained_now[RING];
  logic                     expected_z;
  logic                     expected_x;
  logic                     expected_z_q;
  logic                     expected_x_q;

  // Output reservations
  int                       ff_reserved_q;
  int                       record_groups_q;

  // Soft clear progress
  logic                     clear_request;
  logic                     clear_flushed_q;

  logic                     unused_fields;

  // Payloads are checked by the store and commit checkers
  assign unused_fields = ^{ingest_seq_head.events, ingest_seq_head.cause, seq_store_shift.events,
                           seq_commit_retire.cause, seq_commit_retire.slot,
                           seq_commit_retire.first_round, seq_commit_retire.final_round};

  assign entry_marker = seq_ingest_pop && ingest_seq_head.abort_marker;
  assign clear_request = soft_clear && !clear_busy;

  always_comb begin
    shadow_entry = '0;
    if (seq_ingest_pop) begin
      shadow_entry.occupied = 1'b1;
      shadow_entry.valid = !ingest_seq_head.abort_marker;
      shadow_entry.first_round = !ingest_seq_head.abort_marker && ingest_seq_head.first_round;
      shadow_entry.final_round = !ingest_seq_head.abort_marker && ingest_seq_head.final_round;
      shadow_entry.soft_round = !ingest_seq_head.abort_marker && ingest_seq_head.soft_round;
      shadow_entry.abort_marker = ingest_seq_head.abort_marker;
      shadow_entry.experiment = ingest_seq_head.experiment;
      shadow_entry.seq = ingest_seq_head.seq;
    end
  end

  always_comb begin
    shadow_d = shadow_q;
    shadow_d[0] = shadow_entry;
    for (int pos = 1; pos < WINDOW; pos++) begin
      shadow_d[pos] = shadow_q[pos-1];
      if (entry_marker && (shadow_q[pos-1].experiment == ingest_seq_head.experiment)) begin
        shadow_d[pos].valid = 1'b0;
      end
    end
  end

  assign moving_needs_credit = shadow_d[WINDOW-1].valid || shadow_d[WINDOW-1].abort_marker;

  always_comb begin
    shadow_idle = 1'b1;
    for (int pos = 0; pos < WINDOW; pos++) begin
      shadow_idle &= !shadow_q[pos].valid && !shadow_q[pos].abort_marker;
    end
  end

  assign head_may_not_enter = !ingest_seq_head_valid ||
      (!ingest_seq_head.abort_marker && ingest_seq_head.first_round && cfg_seq_swap_pending);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_q <= '0;
      flushing_q <= 1'b0;
      since_shift_q <= 0;
      expected_slot_q <= '0;
    end else if (seq_core_clear.flush) begin
      shadow_q <= '0;
      flushing_q <= 1'b0;
      since_shift_q <= 0;
    end else begin
      if (shift_fire) begin
        shadow_q <= shadow_d;
        since_shift_q <= 1;
        if (seq_ingest_pop) begin
          flushing_q <= ingest_seq_head.abort_marker || ingest_seq_head.final_round;
        end
      end else begin
        since_shift_q <= since_shift_q + 1;
      end
      if (seq_store_shift.valid) begin
        expected_slot_q <= (expected_slot_q == SLOT_W'(WINDOW - 1)) ? '0 : expected_slot_q + 1'b1;
      end
    end
  end

  // Compare the window flags with the copy
  always_comb begin
    window_mismatch = 1'b0;
    for (int pos = 0; pos < WINDOW; pos++) begin
      window_mismatch |= (seq_proc_ctrl.window[pos].valid != shadow_q[pos].valid) ||
          (seq_proc_ctrl.window[pos].first_round != shadow_q[pos].first_round) ||
          (seq_proc_ctrl.window[pos].final_round != shadow_q[pos].final_round) ||
          (seq_proc_ctrl.window[pos].soft_round != shadow_q[pos].soft_round) ||
          (seq_proc_ctrl.window[pos].abort_marker != shadow_q[pos].abort_marker);
    end
  end

  // No gap inside one experiment
  always_comb begin
    r1_violation = 1'b0;
    for (int newer = 0; newer < WINDOW; newer++) begin
      for (int older = newer + 2; older < WINDOW; older++) begin
        if (shadow_q[newer].valid && shadow_q[older].valid &&
            (shadow_q[newer].experiment == shadow_q[older].experiment)) begin
          for (int middle = newer + 1; middle < older; middle++) begin
            r1_violation |= !shadow_q[middle].valid ||
                (shadow_q[middle].experiment != shadow_q[newer].experiment);
          end
        end
      end
    end
  end

  // Count phase starts and processor pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_count_q <= 0;
      starts_in_slot_q <= 2;
      for (int proc = 0; proc < NUM_PROC; proc++) begin
        issued_count_q[proc]  <= 0;
        drained_count_q[proc] <= 0;
      end
    end else begin
      if (seq_proc_ctrl.start) begin
        start_count_q <= start_count_q + 1;
      end
      if (shift_fire) begin
        starts_in_slot_q <= 0;
      end else if (seq_core_clear.flush) begin
        starts_in_slot_q <= 2;
      end else if (seq_proc_ctrl.start) begin
        starts_in_slot_q <= starts_in_slot_q + 1;
      end
      for (int proc = 0; proc < NUM_PROC; proc++) begin
        if (proc_seq_status[proc].issued) begin
          issued_count_q[proc] <= issued_count_q[proc] + 1;
        end
        if (proc_seq_status[proc].drained) begin
          drained_count_q[proc] <= drained_count_q[proc] + 1;
        end
      end
    end
  end

  // Count the pulses that each decision saw
  always_comb begin
    shift_barrier_ok = (starts_in_slot_q == 2);
    phases_drained   = 1'b1;
    start_barrier_ok = 1'b1;
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      shift_barrier_ok &= (issued_count_q[proc] + (proc_seq_status[proc].issued ? 1 : 0) ==
                           start_count_q) &&
          (drained_count_q[proc] + (proc_seq_status[proc].drained ? 1 : 0) + 1 >= start_count_q);
      phases_drained &= (issued_count_q[proc] == start_count_q) &&
          (drained_count_q[proc] == start_count_q);
    end
  end

  // Attribute each drained pulse to its start, in phase order
  always_comb begin
    for (int entry = 0; entry < RING; entry++) begin
      ring_drained_now[entry] = '0;
    end
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      if (proc_seq_status[proc].drained) begin
        ring_drained_now[drained_count_q[proc]%RING][proc] = 1'b1;
      end
    end
  end

  // Find the drains that complete a capture rule in this cycle
  function automatic logic rule_met(input cq_proc_mask_t seen, input cq_proc_mask_t now,
                                    input cq_proc_mask_t needed);
    return ((seen & needed) != needed) && (((seen | now) & needed) == needed);
  endfunction

  always_comb begin
    expected_z = 1'b0;
    expected_x = 1'b0;
    for (int entry = 0; entry < RING; entry++) begin
      if (cfg_seq_memory3) begin
        if (ring_phase_q[entry] == PHASE_B) begin
          expected_z |= rule_met(ring_drained_q[entry], ring_drained_now[entry], PAIR_PROCS);
          expected_x |= rule_met(ring_drained_q[entry], ring_drained_now[entry], PAIR_PROCS);
        end
      end else if (MEM2_Z_AFTER_A) begin
        if (ring_phase_q[entry] == PHASE_A) begin
          expected_z |= rule_met(ring_drained_q[entry], ring_drained_now[entry], OLDEST_PROC);
        end else begin
          expected_x |= rule_met(ring_drained_q[entry], ring_drained_now[entry], OLDEST_PROC);
        end
      end else if (ring_phase_q[entry] == PHASE_B) begin
        expected_z |= rule_met(ring_drained_q[entry], ring_drained_now[entry], '1);
        expected_x |= rule_met(ring_drained_q[entry], ring_drained_now[entry], '1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_z_q <= 1'b0;
      expected_x_q <= 1'b0;
      for (int entry = 0; entry < RING; entry++) begin
        ring_phase_q[entry]   <= PHASE_A;
        ring_drained_q[entry] <= '1;
      end
    end else begin
      expected_z_q <= expected_z;
      expected_x_q <= expected_x;
      for (int entry = 0; entry < RING; entry++) begin
        ring_drained_q[entry] <= ring_drained_q[entry] | ring_drained_now[entry];
      end
      if (seq_proc_ctrl.start) begin
        ring_phase_q[start_count_q%RING]   <= seq_proc_ctrl.phase;
        ring_drained_q[start_count_q%RING] <= '0;
      end
    end
  end

  // Track reserved outputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ff_reserved_q   <= 0;
      record_groups_q <= 0;
    end else if (seq_core_clear.flush) begin
      ff_reserved_q   <= (obs_seq_ff_valid && !obs_seq_ff_taken) ? 1 : 0;
      record_groups_q <= 0;
    end else begin
      ff_reserved_q <= ff_reserved_q + ((shift_fire && moving_needs_credit) ? 1 : 0) -
          (obs_seq_ff_taken ? 1 : 0);
      record_groups_q <= record_groups_q + ((shift_fire && moving_needs_credit) ? 1 : 0) -
          (obs_seq_records_taken ? 1 : 0);
    end
  end

  // Note the flush of each soft clear
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_flushed_q <= 1'b0;
    end else if (clear_request) begin
      clear_flushed_q <= 1'b0;
    end else if (seq_core_clear.flush) begin
      clear_flushed_q <= 1'b1;
    end
  end

  a_window_flags :
  assert property (@(posedge clk) disable iff (!checking) !window_mismatch)
  else $error("chain_seq: window flags differ from the entered rounds");

  a_no_gap_in_experiment :
  assert property (@(posedge clk) disable iff (!checking) !r1_violation)
  else $error("chain_seq: empty round or marker between two rounds of one experiment");

  a_pop_with_shift :
  assert property (@(posedge clk) disable iff (!checking)
      seq_ingest_pop |-> shift_fire && ingest_seq_head_valid)
  else $error("chain_seq: FIFO pop without a shift");

  a_retire_matches :
  assert property (@(posedge clk) disable iff (!checking)
      seq_commit_retire_push |->
      (seq_commit_retire.valid == shadow_q[WINDOW-1].valid) &&
      (seq_commit_retire.abort_marker == shadow_q[WINDOW-1].abort_marker) &&
      (!shadow_q[WINDOW-1].occupied ||
       ((seq_commit_retire.experiment == shadow_q[WINDOW-1].experiment) &&
        (seq_commit_retire.seq == shadow_q[WINDOW-1].seq))))
  else $error("chain_seq: retiring round out of entry order");

  a_fold_live :
  assert property (@(posedge clk) disable iff (!checking)
      seq_commit_retire_push |->
      (seq_commit_retire.fold_live_1 ==
       (shadow_q[WINDOW-2].valid && !shadow_q[WINDOW-2].first_round)) &&
      (seq_commit_retire.fold_live_2 ==
       (shadow_q[WINDOW-3].valid && !shadow_q[WINDOW-3].first_round &&
        !shadow_q[WINDOW-2].first_round)) &&
      (seq_commit_retire.fold_live_3 ==
       (shadow_q[WINDOW-4].valid && !shadow_q[WINDOW-4].first_round &&
        !shadow_q[WINDOW-3].first_round && !shadow_q[WINDOW-2].first_round)))
  else $error("chain_seq: fold_live flags do not follow the live-edge rule");

  // Capture points of the active bank kind
  a_drain_z_point :
  assert property (@(posedge clk) disable iff (!checking) seq_commit_drain_z == expected_z_q)
  else
    $error(
        "chain_seq: Z drain pulse %0d where the %s rule gives %0d",
        seq_commit_drain_z,
        cfg_seq_memory3 ? "memory-3" : "memory-2",
        expected_z_q
    );

  a_drain_x_point :
  assert property (@(posedge clk) disable iff (!checking) seq_commit_drain_x == expected_x_q)
  else
    $error(
        "chain_seq: X drain pulse %0d where the %s rule gives %0d",
        seq_commit_drain_x,
        cfg_seq_memory3 ? "memory-3" : "memory-2",
        expected_x_q
    );

  a_memory3_no_z_hold :
  assert property (@(posedge clk) disable iff (!checking) $rose(z_due) |-> !$past(cfg_seq_memory3))
  else $error("chain_seq: a memory-3 bank set the Z capture hold");

  a_bank_kind_settled :
  assert property (@(posedge clk) disable iff (!checking) $changed(
      cfg_seq_memory3
  ) |-> $past(
      phases_drained
  ))
  else $error("chain_seq: bank kind changed while a started phase had not drained");

  a_shift_push :
  assert property (@(posedge clk) disable iff (!checking)
      shift_fire |=> seq_store_shift.valid && seq_commit_retire_push)
  else $error("chain_seq: shift without store and retire pulses");

  a_shift_slot :
  assert property (@(posedge clk) disable iff (!checking)
      seq_store_shift.valid |->
      (seq_store_shift.slot == expected_slot_q) &&
      (seq_proc_ctrl.window[0].slot == expected_slot_q))
  else $error("chain_seq: new round not in slot arrival index mod WINDOW");

  a_shift_soft :
  assert property (@(posedge clk) disable iff (!checking)
      seq_store_shift.valid |-> (seq_store_shift.soft_round == shadow_q[0].soft_round))
  else $error("chain_seq: soft flag of the store shift differs from the entered round");

  a_shift_barrier :
  assert property (@(posedge clk) disable iff (!checking) shift_fire |-> shift_barrier_ok)
  else $error("chain_seq: shift before the phase B barrier");

  a_start_barrier :
  assert property (@(posedge clk) disable iff (!checking)
      seq_proc_ctrl.start |->
      start_barrier_ok && (starts_in_slot_q < 2) &&
      (seq_proc_ctrl.phase == ((starts_in_slot_q == 0) ? PHASE_A : PHASE_B)))
  else $error("chain_seq: phase start without the barrier or out of order");

  a_flush_rule :
  assert property (@(posedge clk) disable iff (!checking)
      shift_fire && !seq_ingest_pop |->
      flushing_q && !shadow_idle && (since_shift_q >= FLUSH_INTERVAL) && head_may_not_enter)
  else $error("chain_seq: empty round outside a flush");

  a_swap_rule :
  assert property (@(posedge clk) disable iff (!checking) seq_cfg_swap |-> $past(
      shadow_idle && commit_seq_idle && obs_seq_idle && cfg_seq_swap_pending &&
            ingest_seq_head_valid && !ingest_seq_head.abort_marker &&
            ingest_seq_head.first_round && phases_drained
  ))
  else $error("chain_seq: table swap with live rounds or busy units");

  a_credit_range :
  assert property (@(posedge clk) disable iff (!checking)
      (int'(ff_credit_q) <= FF_DEPTH) && (int'(record_credit_q) <= RECORD_QUEUE_DEPTH) &&
      (ff_reserved_q >= 0) && (ff_reserved_q <= FF_DEPTH) && (record_groups_q >= 0) &&
      (record_groups_q * RECORDS_PER_ROUND <= RECORD_QUEUE_DEPTH))
  else $error("chain_seq: output credits out of range");

  a_credit_model :
  assert property (@(posedge clk) disable iff (!checking)
      (int'(ff_credit_q) == FF_DEPTH - ff_reserved_q) &&
      (int'(record_credit_q) == RECORD_QUEUE_DEPTH - RECORDS_PER_ROUND * record_groups_q))
  else $error("chain_seq: credits differ from the reservations");

  a_clear_active :
  assert property (@(posedge clk) disable iff (!checking)
      (soft_clear || clear_busy) == seq_core_clear.active)
  else $error("chain_seq: clear active differs from the request and the clear state");

  a_clear_holds_chain :
  assert property (@(posedge clk) disable iff (!checking)
      seq_core_clear.active |-> !shift_fire && !seq_ingest_pop)
  else $error("chain_seq: shift or pop during a soft clear");

  a_clear_no_start :
  assert property (@(posedge clk) disable iff (!checking) seq_core_clear.active && $past(
      seq_core_clear.active
  ) |-> !seq_proc_ctrl.start)
  else $error("chain_seq: phase start during a soft clear");

  a_clear_flush_once :
  assert property (@(posedge clk) disable iff (!checking)
      seq_core_clear.flush |-> clear_busy && !clear_flushed_q)
  else $error("chain_seq: flush outside a soft clear or twice in one clear");

  a_clear_flush_stopped :
  assert property (@(posedge clk) disable iff (!checking)
      seq_core_clear.flush |-> !seq_proc_ctrl.start && phases_drained)
  else $error("chain_seq: flush before every started phase has drained");

  a_clear_ends :
  assert property (@(posedge clk) disable iff (!checking) $fell(
      clear_busy
  ) |-> clear_flushed_q && $past(
      !dma_seq_busy
  ))
  else $error("chain_seq: soft clear ended without a flush or with the DMA busy");

endmodule
