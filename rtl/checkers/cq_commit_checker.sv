// Commit unit checker

module cq_commit_checker
  import cq_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input cq_clear_t                                seq_core_clear,
    input logic                                     seq_commit_retire_push,
    input cq_retire_t                               seq_commit_retire,
    input logic                                     seq_commit_drain_z,
    input logic                                     seq_commit_drain_x,
    input logic                                     commit_seq_shift_ready,
    input logic         [NUM_SIDES-1:0][WINDOW-1:0] commit_proc_fold_busy,
    input cq_bank_t                                 commit_store_capture_bank,
    input cq_syn_fold_t                             commit_store_fold,
    input logic         [NUM_SIDES-1:0]             commit_store_block_valid,
    input logic         [NUM_SIDES-1:0][SLOT_W-1:0] commit_store_block_slot,
    input logic                                     commit_obs_valid,
    input logic                                     obs_commit_ready,
    input cq_commit_t                               commit_obs_data,
    input cq_row_req_t  [ NUM_PROC-1:0]             proc_store_syn_req,
    input logic                                     capture_z,
    input logic                                     capture_x
);

  localparam int unsigned HISTORY = 16;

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


  // Descriptors by push order
  cq_retire_t                                    history_q          [HISTORY];
  logic                                          history_z_done_q   [HISTORY];
  logic                                          history_x_done_q   [HISTORY];
  int unsigned                                   push_count_q;
  int unsigned                                   z_drain_count_q;
  int unsigned                                   x_drain_count_q;
  int unsigned                                   report_next_q;
  int unsigned                                   z_capture_index;
  int unsigned                                   x_capture_index;
  int unsigned                                   report_index;
  logic        [$clog2(HISTORY)-1:0]             z_drain_index;
  logic        [$clog2(HISTORY)-1:0]             x_drain_index;
  logic                                          unused_fold;
  int unsigned                                   fold_distance;
  logic                                          fold_late;
  logic                                          z_capture_found;
  logic                                          x_capture_found;
  logic                                          report_found;
  logic                                          retired_uncaptured;
  logic        [         SLOT_W-1:0]             retired_slot;
  logic                                          tail_owes_z;
  logic        [      NUM_SIDES-1:0][WINDOW-1:0] busy_expected;
  logic        [      NUM_SIDES-1:0][WINDOW-1:0] busy_expected_q;

  assign unused_fold = ^{commit_store_fold.row, commit_store_fold.mask};

  function automatic logic [SLOT_W-1:0] slot_after(input logic [SLOT_W-1:0] slot,
                                                   input int unsigned steps);
    return SLOT_W'((int'(slot) + steps) % WINDOW);
  endfunction

  // Oldest descriptors still owing a capture or a result
  always_comb begin
    z_capture_found = 1'b0;
    x_capture_found = 1'b0;
    report_found = 1'b0;
    z_capture_index = 0;
    x_capture_index = 0;
    report_index = 0;
    retired_uncaptured = 1'b0;
    retired_slot = '0;
    for (int unsigned index = report_next_q; index < push_count_q; index++) begin
      if (!z_capture_found && history_q[index%HISTORY].valid &&
          !history_z_done_q[index%HISTORY]) begin
        z_capture_found = 1'b1;
        z_capture_index = index;
      end
      if (!x_capture_found && history_q[index%HISTORY].valid &&
          !history_x_done_q[index%HISTORY]) begin
        x_capture_found = 1'b1;
        x_capture_index = index;
        retired_uncaptured = (index + 1 < push_count_q);
        retired_slot = history_q[index%HISTORY].slot;
      end
    end
    for (int unsigned index = report_next_q; index < push_count_q; index++) begin
      if (!report_found &&
          (history_q[index%HISTORY].valid || history_q[index%HISTORY].abort_marker)) begin
        report_found = 1'b1;
        report_index = index;
      end
    end
    tail_owes_z = (push_count_q != 0) && history_q[(push_count_q-1)%HISTORY].valid &&
        !history_z_done_q[(push_count_q-1)%HISTORY];
    z_drain_index = z_drain_count_q[$clog2(HISTORY)-1:0];
    x_drain_index = x_drain_count_q[$clog2(HISTORY)-1:0];
  end

  // Fold targets that a drain pulse makes busy
  always_comb begin
    busy_expected = '0;
    if (seq_commit_drain_z && history_q[z_drain_index].valid) begin
      busy_expected[SIDE_Z][slot_after(history_q[z_drain_index].slot, 1)] =
          history_q[z_drain_index].fold_live_1;
      busy_expected[SIDE_Z][slot_after(
          history_q[z_drain_index].slot, 2
      )] |= history_q[z_drain_index].fold_live_2;
    end
    if (seq_commit_drain_x && history_q[x_drain_index].valid) begin
      busy_expected[SIDE_X][slot_after(history_q[x_drain_index].slot, 1)] =
          history_q[x_drain_index].fold_live_1;
      busy_expected[SIDE_X][slot_after(
          history_q[x_drain_index].slot, 2
      )] |= history_q[x_drain_index].fold_live_2;
    end
  end

  // A soft clear empties the unit, so the history restarts with it
  always_ff @(posedge clk) begin
    if (!rst_n || seq_core_clear.flush) begin
      push_count_q <= 0;
      z_drain_count_q <= 0;
      x_drain_count_q <= 0;
      report_next_q <= 0;
      busy_expected_q <= '0;
      for (int index = 0; index < HISTORY; index++) begin
        history_q[index] <= '0;
        history_z_done_q[index] <= 1'b0;
        history_x_done_q[index] <= 1'b0;
      end
    end else begin
      busy_expected_q <= busy_expected;
      if (seq_commit_retire_push) begin
        history_q[push_count_q%HISTORY] <= seq_commit_retire;
        history_z_done_q[push_count_q%HISTORY] <= 1'b0;
        history_x_done_q[push_count_q%HISTORY] <= 1'b0;
        push_count_q <= push_count_q + 1;
      end
      if (seq_commit_drain_z) begin
        z_drain_count_q <= z_drain_count_q + 1;
      end
      if (seq_commit_drain_x) begin
        x_drain_count_q <= x_drain_count_q + 1;
      end
      if (capture_z && z_capture_found) begin
        history_z_done_q[z_capture_index%HISTORY] <= 1'b1;
      end
      if (capture_x && x_capture_found) begin
        history_x_done_q[x_capture_index%HISTORY] <= 1'b1;
      end
      if (commit_obs_valid && obs_commit_ready && report_found) begin
        report_next_q <= report_index + 1;
      end else begin
        report_next_q <= report_found ? report_index : push_count_q;
      end
    end
  end

  a_drain_order :
  assert property (@(posedge clk) disable iff (!checking)
      (seq_commit_drain_z |-> z_drain_count_q < push_count_q) and
      (seq_commit_drain_x |-> x_drain_count_q < push_count_q))
  else $error("commit: drain pulse without a retiring round");

  a_capture_z_after_drain :
  assert property (@(posedge clk) disable iff (!checking)
      capture_z |->
      z_capture_found && (z_capture_index < z_drain_count_q) &&
      (commit_store_capture_bank.side == 1'(SIDE_Z)) &&
      (commit_store_capture_bank.slot == history_q[z_capture_index%HISTORY].slot))
  else $error("commit: Z capture before its drain pulse or of the wrong bank");

  a_capture_x_after_drain :
  assert property (@(posedge clk) disable iff (!checking)
      capture_x |->
      x_capture_found && (x_capture_index < x_drain_count_q) &&
      history_z_done_q[x_capture_index%HISTORY] &&
      (commit_store_capture_bank.side == 1'(SIDE_X)) &&
      (commit_store_capture_bank.slot == history_q[x_capture_index%HISTORY].slot))
  else $error("commit: X capture before its drain pulse or of the wrong bank");

  a_block_until_capture :
  assert property (@(posedge clk) disable iff (!checking)
      retired_uncaptured |->
      commit_store_block_valid[SIDE_X] && (commit_store_block_slot[SIDE_X] == retired_slot))
  else $error("commit: retired X bank not held until its capture");

  a_no_z_block :
  assert property (@(posedge clk) disable iff (!checking) !commit_store_block_valid[SIDE_Z])
  else $error("commit: Z bank blocked");

  a_shift_waits_for_z :
  assert property (@(posedge clk) disable iff (!checking) tail_owes_z |-> !commit_seq_shift_ready)
  else $error("commit: shift allowed before the Z capture of the oldest round");

  a_fold_busy_set :
  assert property (@(posedge clk) disable iff (!checking)
      (busy_expected_q & ~commit_proc_fold_busy) == '0)
  else $error("commit: fold target not busy the cycle after its drain pulse");

  a_fold_while_busy :
  assert property (@(posedge clk) disable iff (!checking)
      commit_store_fold.valid |->
      commit_proc_fold_busy[commit_store_fold.bank.side][commit_store_fold.bank.slot])
  else $error("commit: fold into a round that is not marked busy");

  // A fold must land before the shift that reuses its target slot
  always_comb begin
    fold_distance = 0;
    fold_late = 1'b0;
    if (commit_store_fold.valid) begin
      fold_distance = (int'(commit_store_fold.bank.slot) + WINDOW -
                       int'(history_q[report_index%HISTORY].slot)) % WINDOW;
      fold_late = !report_found || !history_q[report_index%HISTORY].valid ||
          ((fold_distance != 1) && (fold_distance != 2)) ||
          (push_count_q + (seq_commit_retire_push ? 1 : 0) > report_index + fold_distance + 1);
    end
  end

  a_fold_in_time :
  assert property (@(posedge clk) disable iff (!checking) !fold_late)
  else $error("commit: fold lands after its target slot was reused or from the wrong round");

  // A layer reads its syndrome only after every fold into it has landed
  for (genvar proc = 0; proc < NUM_PROC; proc++) begin : g_proc
    cq_bank_t read_bank;

    assign read_bank = proc_store_syn_req[proc].bank;

    a_syndrome_after_fold :
    assert property (@(posedge clk) disable iff (!checking)
        proc_store_syn_req[proc].valid |->
        !commit_proc_fold_busy[read_bank.side][read_bank.slot] &&
        !(commit_store_fold.valid && (commit_store_fold.bank == read_bank)))
    else $error("commit: processor %0d reads a syndrome row while a fold into it is pending", proc);
  end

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

  a_result_after_capture :
  assert property (@(posedge clk) disable iff (!checking)
      commit_obs_valid && commit_obs_data.round_valid |->
      history_z_done_q[report_index%HISTORY] && history_x_done_q[report_index%HISTORY])
  else $error("commit: result before both captures");

  a_result_held :
  assert property (@(posedge clk) disable iff (!checking || seq_core_clear.flush)
      commit_obs_valid && !obs_commit_ready |=> commit_obs_valid && $stable(
      commit_obs_data
  ))
  else $error("commit: result dropped or changed before it was taken");

  a_history_depth :
  assert property (@(posedge clk) disable iff (!checking) push_count_q - report_next_q < HISTORY)
  else $error("commit: checker history overrun");

endmodule
