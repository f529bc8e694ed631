// Bin buffer checker

module cq_bin_buffer_checker
  import cq_pkg::*;
(
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The reset that clears the design also disables these assertions
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // verilator lint_off UNUSEDSIGNAL
    // Only the fields that the checks need are read
    input cq_cfg_active_t   cfg_bin_active,
    input cq_store_shift_t  seq_bin_shift,
    input cq_clear_t        seq_bin_clear,
    input cq_round_bins_t   ingest_bin_bins,
    input cq_var_read_req_t proc_bin_var_req,
    // verilator lint_on UNUSEDSIGNAL
    input cq_chan_word_t    bin_proc_prior,
    input logic             bin_proc_hit,

    // Entries as soft flag over slot, and the entry that the request matches
    input logic [BIN_POSITIONS-1:0][SLOT_W:0] entries,
    input logic [BIN_POSITIONS-1:0]           entry_match
);

  // Check only once a first reset has cleared the design. The flag starts at zero before
  // any reset, so it carries an initial value on purpose.
  /* verilator lint_off PROCASSINIT */
  logic                                           reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic                                           checking;
  logic                                           slots_distinct;
  logic                                           any_soft;
  logic                                           measurement;
  logic                                           bins_known;
  logic           [BIN_POSITIONS-1:0][  SLOT_W:0] entries_q;
  logic           [BIN_POSITIONS-1:0][  SLOT_W:0] moved_q;

  // Independent copy of the rounds at positions 0 to BIN_POSITIONS - 1
  logic           [BIN_POSITIONS-1:0]             copy_soft_q;
  logic           [BIN_POSITIONS-1:0][SLOT_W-1:0] copy_slot_q;
  cq_round_bins_t [BIN_POSITIONS-1:0]             copy_bins_q;
  logic                                           copy_hit;
  int unsigned                                    copy_position;
  cq_chan_word_t                                  copy_prior;
  logic           [BIN_POSITIONS-1:0]             hit_position;
  int                                             meas_variable       [CIRC];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen_q;

  // Compare the slots of every pair of soft entries
  always_comb begin
    slots_distinct = 1'b1;
    for (int pos = 0; pos < BIN_POSITIONS; pos++) begin
      for (int other = 0; other < pos; other++) begin
        if (entries[pos][SLOT_W] && entries[other][SLOT_W]) begin
          slots_distinct &= (entries[pos][SLOT_W-1:0] != entries[other][SLOT_W-1:0]);
        end
      end
    end
  end

  always_comb begin
    any_soft = 1'b0;
    for (int pos = 0; pos < BIN_POSITIONS; pos++) begin
      any_soft |= entries[pos][SLOT_W];
    end
  end

  // Keep the entries and what a shift must make of them
  always_ff @(posedge clk) begin
    entries_q <= entries;
    moved_q   <= {entries[BIN_POSITIONS-2:0], seq_bin_shift.soft_round, seq_bin_shift.slot};
  end

  assign bins_known = !$isunknown(ingest_bin_bins);

  // Shift the copy with the chain and empty it at a soft clear
  always_ff @(posedge clk) begin
    if (!rst_n || seq_bin_clear.flush) begin
      copy_soft_q <= '0;
    end else if (seq_bin_shift.valid) begin
      copy_soft_q <= {copy_soft_q[BIN_POSITIONS-2:0], seq_bin_shift.soft_round};
      copy_slot_q <= {copy_slot_q[BIN_POSITIONS-2:0], seq_bin_shift.slot};
      copy_bins_q <= {copy_bins_q[BIN_POSITIONS-2:0], ingest_bin_bins};
    end
  end

  // Look the request up in the copy
  always_comb begin
    copy_hit = 1'b0;
    copy_position = 0;
    copy_prior = '0;
    hit_position = '0;
    for (int pos = 0; pos < BIN_POSITIONS; pos++) begin
      if (copy_soft_q[pos] && (copy_slot_q[pos] == proc_bin_var_req.bank.slot)) begin
        copy_hit = measurement;
        copy_position = pos;
        hit_position[pos] = measurement;
      end
    end
    for (int lane = 0; lane < CIRC; lane++) begin
      meas_variable[lane] = (int'(proc_bin_var_req.col_block) - DATA_BLOCKS) * CIRC + lane;
      if (copy_hit) begin
        copy_prior[lane] = cfg_bin_active.soft_prior[proc_bin_var_req.bank.side][
            copy_bins_q[copy_position][proc_bin_var_req.bank.side][meas_variable[lane]]];
      end
    end
  end

  assign measurement = (int'(proc_bin_var_req.col_block) >= DATA_BLOCKS) &&
      (int'(proc_bin_var_req.col_block) < COL_BLOCKS);

  a_slots_distinct :
  assert property (@(posedge clk) disable iff (!checking) slots_distinct)
  else $error("bin buffer: two soft entries hold one slot");

  a_match_onehot :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(entry_match))
  else $error("bin buffer: request matches more than one entry");

  a_shift_moves :
  assert property (@(posedge clk) disable iff (!checking)
      (seq_bin_shift.valid && !seq_bin_clear.flush) |=> (entries == moved_q))
  else $error("bin buffer: entries did not move one older at a shift");

  a_held_between_shifts :
  assert property (@(posedge clk) disable iff (!checking)
      (!seq_bin_shift.valid && !seq_bin_clear.flush) |=> (entries == entries_q))
  else $error("bin buffer: entries changed without a shift");

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!checking) seq_bin_clear.flush |=> !any_soft)
  else $error("bin buffer: soft entry left after a soft clear");

  a_hit_measurement :
  assert property (@(posedge clk) disable iff (!checking)
      bin_proc_hit == (measurement && (entry_match != '0)))
  else $error("bin buffer: hit without a soft entry and a measurement block");

  a_miss_zero :
  assert property (@(posedge clk) disable iff (!checking) !bin_proc_hit |-> (bin_proc_prior == '0))
  else $error("bin buffer: prior driven on a miss");

  // Compare the lookup with the copy, at every position up to the coupling memory
  a_hit_copy :
  assert property (@(posedge clk) disable iff (!checking) bin_proc_hit == copy_hit)
  else $error("bin buffer: hit %0d where the shifted rounds give %0d", bin_proc_hit, copy_hit);

  a_prior_copy :
  assert property (@(posedge clk) disable iff (!checking)
      copy_hit |-> (bin_proc_prior == copy_prior))
  else
    $error("bin buffer: prior differs from the bins of the round at position %0d", copy_position);

  for (genvar pos = 0; pos < BIN_POSITIONS; pos++) begin : g_cover
    c_hit_position :
    cover property (@(posedge clk) disable iff (!checking) hit_position[pos]);
  end

  a_bins_known :
  assert property (@(posedge clk) disable iff (!checking)
      (seq_bin_shift.valid && seq_bin_shift.soft_round) |-> bins_known)
  else $error("bin buffer: unknown bins loaded for a soft round");

endmodule
