// Chain and termination sequencer

module cq_chain_seq
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input cq_ctrl_t regs_seq_ctrl,
    input logic     cfg_seq_memory3,

    input  logic            ingest_seq_head_valid,
    input  cq_round_entry_t ingest_seq_head,
    output logic            seq_ingest_pop,

    input  logic cfg_seq_swap_pending,
    output logic seq_cfg_swap,

    output cq_seq_proc_t                   seq_proc_ctrl,
    input  cq_proc_status_t [NUM_PROC-1:0] proc_seq_status,

    output cq_store_shift_t seq_store_shift,

    output logic                       seq_commit_retire_push,
    output cq_retire_t                 seq_commit_retire,
    output logic                       seq_commit_drain_z,
    output logic                       seq_commit_drain_x,
    output logic       [NUM_SIDES-1:0] seq_commit_post_release,
    input  logic                       commit_seq_shift_ready,
    input  logic                       commit_seq_idle,

    input logic obs_seq_ff_taken,
    input logic obs_seq_records_taken,
    input logic obs_seq_idle,
    input logic obs_seq_ff_valid,

    output cq_clear_t seq_core_clear,
    input  logic      dma_seq_busy,

    output logic               seq_regs_window_empty,
    output logic               seq_regs_slot_done,
    output logic [TIMER_W-1:0] seq_regs_slot_cycles
);

  localparam int unsigned FF_CREDIT_W = $clog2(FF_DEPTH + 1);
  localparam int unsigned RECORD_CREDIT_W = $clog2(RECORD_QUEUE_DEPTH + 1);

  typedef enum logic [1:0] {
    CLEAR_IDLE  = 2'd0,
    CLEAR_STOP  = 2'd1,
    CLEAR_FLUSH = 2'd2,
    CLEAR_BUS   = 2'd3
  } cq_clear_state_e;

  cq_seq_pos_t     [         WINDOW-1:0]             window_q;
  cq_seq_pos_t     [         WINDOW-1:0]             window_d;
  cq_seq_pos_t                                       entry_pos;

  logic            [         SLOT_W-1:0]             next_slot_q;
  logic            [        TIMER_W-1:0]             timer_q;
  logic                                              flushing_q;
  logic                                              swap_done_q;
  logic                                              seq_cfg_swap_q;
  logic            [    FF_CREDIT_W-1:0]             ff_credit_q;
  logic            [RECORD_CREDIT_W-1:0]             record_credit_q;
  logic                                              store_shift_valid_q;
  logic            [         SLOT_W-1:0]             store_shift_slot_q;
  logic            [      NUM_SIDES-1:0][CHECKS-1:0] store_shift_events_q;
  logic                                              retire_push_q;
  logic                                              window_empty_q;
  cq_clear_state_e                                   clear_state_q;
  logic                                              clear_hold;
  logic                                              clear_busy;
  logic                                              clear_flush;
  logic                                              phase_idle;
  logic                                              phase_settled;

  logic                                              head_round;
  logic                                              head_marker;
  logic                                              head_held;
  logic                                              entry_waiting;
  logic                                              entry_ready;
  logic            [         WINDOW-1:0]             head_match_d;
  logic            [         WINDOW-1:0]             head_match_q;
  logic                                              head_match_fresh_q;
  logic                                              flush_ready;
  logic                                              marker_clears_next;
  logic                                              credit_needed;
  logic                                              credit_ok;
  logic                                              shift_allowed;
  logic                                              shift_fire;
  logic                                              entry_fire;
  logic                                              window_idle;
  logic                                              swap_fire;
  logic                                              credit_reserve;
  logic                                              phase_start;
  cq_phase_e                                         phase_current;
  logic                                              unused_ctrl;

  assign unused_ctrl = regs_seq_ctrl.fault_record_enable;

  // Soft clear: stop, wait for the started phases to drain, flush, then wait for the bus
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_state_q <= CLEAR_IDLE;
    end else begin
      case (clear_state_q)
        CLEAR_IDLE: begin
          if (regs_seq_ctrl.soft_clear) begin
            clear_state_q <= CLEAR_STOP;
          end
        end
        CLEAR_STOP: begin
          if (phase_idle) begin
            clear_state_q <= CLEAR_FLUSH;
          end
        end
        CLEAR_FLUSH: clear_state_q <= CLEAR_BUS;
        default: begin
          if (!dma_seq_busy) begin
            clear_state_q <= CLEAR_IDLE;
          end
        end
      endcase
    end
  end

  assign clear_busy = (clear_state_q != CLEAR_IDLE);
  assign clear_hold = regs_seq_ctrl.soft_clear || clear_busy;
  assign clear_flush = (clear_state_q == CLEAR_FLUSH);

  assign seq_core_clear.active = clear_hold;
  assign seq_core_clear.flush = clear_flush;

  // Classify the FIFO head
  assign head_round = ingest_seq_head_valid && !ingest_seq_head.abort_marker;
  assign head_marker = ingest_seq_head_valid && ingest_seq_head.abort_marker;

  // A first round waits for a validated swap to take effect
  assign head_held = head_round && ingest_seq_head.first_round && cfg_seq_swap_pending &&
      !swap_done_q;
  assign entry_waiting = ingest_seq_head_valid && !head_held;

  // Flush only while a valid round or a marker is left in the window. The registered empty flag
  // lags a shift by two cycles, far less than the flush interval.
  assign flush_ready = flushing_q && !window_empty_q && !entry_waiting &&
      (timer_q >= TIMER_W'(FLUSH_INTERVAL));

  // Compare experiment numbers a cycle ahead to keep them off the shift path. A marker enters
  // only once the comparison matches the head and window it is used with.
  always_comb begin
    for (int pos = 0; pos < WINDOW; pos++) begin
      head_match_d[pos] = (window_q[pos].experiment == ingest_seq_head.experiment);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_match_q <= '0;
      head_match_fresh_q <= 1'b0;
    end else begin
      head_match_q <= head_match_d;
      head_match_fresh_q <= ingest_seq_head_valid && !shift_fire && !regs_seq_ctrl.soft_clear;
    end
  end

  assign entry_ready = entry_waiting && (!head_marker || head_match_fresh_q);

  // Reserve output room for the round that moves into the oldest position
  assign marker_clears_next = entry_ready && head_marker && head_match_q[WINDOW-2];
  assign credit_needed = (window_q[WINDOW-2].valid && !marker_clears_next) ||
      window_q[WINDOW-2].abort_marker;
  assign credit_ok = !credit_needed ||
      ((ff_credit_q != '0) && (record_credit_q >= RECORD_CREDIT_W'(RECORDS_PER_ROUND)));

  // Decide the shift
  assign shift_fire = regs_seq_ctrl.enable && !clear_hold && shift_allowed &&
      commit_seq_shift_ready && credit_ok && (entry_ready || flush_ready);
  assign entry_fire = shift_fire && entry_ready;
  assign credit_reserve = shift_fire && credit_needed;
  assign seq_ingest_pop = entry_fire;

  // Swap once the old experiment has left the chain. Waiting for the started phases to drain
  // keeps the bank kind, and with it the capture rule, fixed for every drain of a slot.
  always_comb begin
    window_idle = 1'b1;
    for (int pos = 0; pos < WINDOW; pos++) begin
      if (window_q[pos].valid || window_q[pos].abort_marker) begin
        window_idle = 1'b0;
      end
    end
  end

  assign swap_fire = head_held && window_idle && commit_seq_idle && obs_seq_idle &&
      phase_settled && !clear_hold;

  // Build the entering position
  always_comb begin
    entry_pos = '0;
    entry_pos.slot = next_slot_q;
    if (entry_fire) begin
      entry_pos.occupied = 1'b1;
      entry_pos.valid = head_round;
      entry_pos.first_round = head_round && ingest_seq_head.first_round;
      entry_pos.final_round = head_round && ingest_seq_head.final_round;
      entry_pos.soft_round = head_round && ingest_seq_head.soft_round;
      entry_pos.abort_marker = head_marker;
      entry_pos.cause = head_marker ? ingest_seq_head.cause : CAUSE_NONE;
      entry_pos.experiment = ingest_seq_head.experiment;
      entry_pos.seq = ingest_seq_head.seq;
    end
  end

  // Move every position one older, clearing an aborted experiment. A soft clear drops every
  // flag but keeps the slot numbers, so that the slots stay in arrival order.
  always_comb begin
    window_d = window_q;
    if (clear_flush) begin
      for (int pos = 0; pos < WINDOW; pos++) begin
        window_d[pos] = '0;
        window_d[pos].slot = window_q[pos].slot;
      end
    end else if (shift_fire) begin
      window_d[0] = entry_pos;
      for (int pos = 1; pos < WINDOW; pos++) begin
        window_d[pos] = window_q[pos-1];
        if (entry_fire && head_marker && head_match_q[pos-1]) begin
          window_d[pos].valid = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
    end else if (shift_fire || clear_flush) begin
      window_q <= window_d;
    end
  end

  // Slot numbering, timer and flush state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_slot_q <= '0;
      timer_q <= '0;
      flushing_q <= 1'b0;
    end else if (clear_flush) begin
      timer_q <= '0;
      flushing_q <= 1'b0;
    end else begin
      if (shift_fire) begin
        next_slot_q <= (next_slot_q == SLOT_W'(WINDOW - 1)) ? '0 : next_slot_q + 1'b1;
        timer_q <= TIMER_W'(1);
      end else if (timer_q != '1) begin
        timer_q <= timer_q + 1'b1;
      end
      if (entry_fire) begin
        flushing_q <= head_marker || ingest_seq_head.final_round;
      end
    end
  end

  // Swap hold
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_done_q <= 1'b0;
      seq_cfg_swap_q <= 1'b0;
    end else begin
      seq_cfg_swap_q <= swap_fire;
      if (swap_fire) begin
        swap_done_q <= 1'b1;
      end else if (clear_flush || (entry_fire && head_round && ingest_seq_head.first_round)) begin
        swap_done_q <= 1'b0;
      end
    end
  end

  // Drop a swap that meets the soft clear's request, so the swap stays pending
  assign seq_cfg_swap = seq_cfg_swap_q && !regs_seq_ctrl.soft_clear;

  // Output credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ff_credit_q <= FF_CREDIT_W'(FF_DEPTH);
      record_credit_q <= RECORD_CREDIT_W'(RECORD_QUEUE_DEPTH);
    end else if (clear_flush) begin
      // The frame unit keeps the transfer it presents, which still holds its credit
      ff_credit_q <= FF_CREDIT_W'(FF_DEPTH) - FF_CREDIT_W'(obs_seq_ff_valid && !obs_seq_ff_taken);
      record_credit_q <= RECORD_CREDIT_W'(RECORD_QUEUE_DEPTH);
    end else begin
      if (credit_reserve != obs_seq_ff_taken) begin
        ff_credit_q <= credit_reserve ? ff_credit_q - 1'b1 : ff_credit_q + 1'b1;
      end
      if (credit_reserve && !obs_seq_records_taken) begin
        record_credit_q <= record_credit_q - RECORD_CREDIT_W'(RECORDS_PER_ROUND);
      end else if (!credit_reserve && obs_seq_records_taken) begin
        record_credit_q <= record_credit_q + RECORD_CREDIT_W'(RECORDS_PER_ROUND);
      end
    end
  end

  // Shift outputs to the store and the commit unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_shift_valid_q <= 1'b0;
      retire_push_q <= 1'b0;
      window_empty_q <= 1'b1;
    end else begin
      store_shift_valid_q <= shift_fire;
      retire_push_q <= shift_fire;
      window_empty_q <= window_idle;
    end
  end

  always_ff @(posedge clk) begin
    if (shift_fire) begin
      store_shift_slot_q   <= next_slot_q;
      store_shift_events_q <= (entry_fire && head_round) ? ingest_seq_head.events : '0;
    end
  end

  // Take the soft flag from position 0, which the shift has just loaded
  assign seq_store_shift.valid = store_shift_valid_q;
  assign seq_store_shift.soft_round = window_q[0].soft_round;
  assign seq_store_shift.slot = store_shift_slot_q;
  assign seq_store_shift.events = store_shift_events_q;

  // Retiring round as seen after the shift
  always_comb begin
    seq_commit_retire = '0;
    seq_commit_retire.valid = window_q[WINDOW-1].valid;
    seq_commit_retire.abort_marker = window_q[WINDOW-1].abort_marker;
    seq_commit_retire.cause = window_q[WINDOW-1].cause;
    seq_commit_retire.first_round = window_q[WINDOW-1].first_round;
    seq_commit_retire.final_round = window_q[WINDOW-1].final_round;
    seq_commit_retire.experiment = window_q[WINDOW-1].experiment;
    seq_commit_retire.seq = window_q[WINDOW-1].seq;
    seq_commit_retire.slot = window_q[WINDOW-1].slot;
    seq_commit_retire.fold_live_1 = window_q[WINDOW-2].valid && !window_q[WINDOW-2].first_round;
    seq_commit_retire.fold_live_2 = window_q[WINDOW-3].valid && !window_q[WINDOW-3].first_round &&
        !window_q[WINDOW-2].first_round;
    seq_commit_retire.fold_live_3 = window_q[WINDOW-4].valid && !window_q[WINDOW-4].first_round &&
        !window_q[WINDOW-3].first_round && !window_q[WINDOW-2].first_round;
  end

  assign seq_commit_retire_push = retire_push_q;

  // Phases and barriers
  cq_seq_phase u_seq_phase (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .seq_phase_shift          (shift_fire),
      .seq_phase_hold           (clear_hold),
      .seq_phase_clear          (clear_flush),
      .seq_phase_retire_valid   (window_d[WINDOW-1].valid),
      .seq_phase_memory3        (cfg_seq_memory3),
      .seq_phase_timer          (timer_q),
      .proc_seq_status          (proc_seq_status),
      .commit_seq_shift_ready   (commit_seq_shift_ready),
      .phase_seq_shift_allowed  (shift_allowed),
      .phase_seq_idle           (phase_idle),
      .phase_seq_settled        (phase_settled),
      .phase_proc_start_q       (phase_start),
      .phase_proc_phase_q       (phase_current),
      .seq_commit_post_release_q(seq_commit_post_release),
      .seq_commit_drain_z_q     (seq_commit_drain_z),
      .seq_commit_drain_x_q     (seq_commit_drain_x),
      .seq_regs_slot_done_q     (seq_regs_slot_done),
      .seq_regs_slot_cycles_q   (seq_regs_slot_cycles)
  );

  // Window flags seen by the processors
  always_comb begin
    seq_proc_ctrl.start = phase_start;
    seq_proc_ctrl.phase = phase_current;
    for (int pos = 0; pos < WINDOW; pos++) begin
      seq_proc_ctrl.window[pos].valid = window_q[pos].valid;
      seq_proc_ctrl.window[pos].first_round = window_q[pos].first_round;
      seq_proc_ctrl.window[pos].final_round = window_q[pos].final_round;
      seq_proc_ctrl.window[pos].soft_round = window_q[pos].soft_round;
      seq_proc_ctrl.window[pos].abort_marker = window_q[pos].abort_marker;
      seq_proc_ctrl.window[pos].slot = window_q[pos].slot;
    end
  end

  assign seq_regs_window_empty = window_empty_q;

endmodule
