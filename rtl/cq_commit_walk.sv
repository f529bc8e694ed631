// Commit row walk

module cq_commit_walk
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input cq_cfg_active_t cfg_commit_active,

    input logic                           engine_walk_clear,
    input logic [NUM_SIDES-1:0]           engine_walk_start,
    input logic [   SLOT_W-1:0]           engine_walk_slot,
    input logic [ COUPLING-1:0]           engine_walk_live,
    input logic [ COUPLING-1:0]           engine_walk_correction_live,
    input logic [NUM_SIDES-1:0][VARS-1:0] engine_walk_faults,
    input logic [NUM_SIDES-1:0]           engine_walk_correction_start,
    input logic [NUM_SIDES-1:0][VARS-1:0] engine_walk_corrections,

    output logic [NUM_SIDES-1:0] walk_engine_done,
    output logic [NUM_SIDES-1:0] walk_engine_correction_done,

    output logic             walk_engine_residual_valid,
    output logic             walk_engine_residual_side,
    output logic [ROW_W-1:0] walk_engine_residual_row,
    output logic [ CIRC-1:0] walk_engine_residual_mask,

    output cq_syn_folds_t commit_store_fold
);

  localparam logic [ROW_W-1:0] ROW_LAST = ROW_W'(BLOCK_ROWS - 1);

  // Row counter
  logic           [   NUM_SIDES-1:0]                 request_q;
  logic           [   NUM_SIDES-1:0]                 request;
  logic           [   NUM_SIDES-1:0]                 correct_request_q;
  logic           [   NUM_SIDES-1:0]                 correct_request;
  logic                                              launch_correct;
  logic                                              issue_valid_q;
  logic                                              issue_side_q;
  logic                                              issue_correct_q;
  logic           [       ROW_W-1:0]                 issue_row_q;
  logic                                              issue_last;
  logic                                              issue_free;
  logic                                              launch;
  logic                                              launch_side;
  cq_row_table_t                                     issue_table;
  cq_circ_entry_t [   LAYER_MAX-1:0]                 issue_entry;

  // Row entries
  logic                                              select_valid_q;
  logic                                              select_side_q;
  logic                                              select_correct_q;
  logic                                              select_last_q;
  logic           [       ROW_W-1:0]                 select_row_q;
  cq_circ_entry_t [   LAYER_MAX-1:0]                 select_entry_q;
  logic           [   LAYER_MAX-1:0][      CIRC-1:0] select_block;
  logic           [   LAYER_MAX-1:0][      CIRC-1:0] select_rotated;

  // Rotated entries
  logic                                              rotate_valid_q;
  logic                                              rotate_side_q;
  logic                                              rotate_correct_q;
  logic                                              rotate_last_q;
  logic           [       ROW_W-1:0]                 rotate_row_q;
  logic           [   LAYER_MAX-1:0]                 rotate_entry_valid_q;
  logic           [   LAYER_MAX-1:0][COUPLING_W-1:0] rotate_coupling_q;
  logic           [   LAYER_MAX-1:0][      CIRC-1:0] rotate_mask_q;
  logic           [NUM_MATRICES-1:0]                 rotate_present;
  logic           [NUM_MATRICES-1:0][      CIRC-1:0] rotate_sum;

  // Row sums per coupling
  logic                                              out_valid_q;
  logic                                              out_side_q;
  logic                                              out_correct_q;
  logic                                              out_last_q;
  logic           [       ROW_W-1:0]                 out_row_q;
  logic           [NUM_MATRICES-1:0]                 out_present_q;
  logic           [NUM_MATRICES-1:0][      CIRC-1:0] out_mask_q;

  // Walked round
  logic           [    COUPLING-1:0]                 live_q;
  logic           [    COUPLING-1:0]                 correction_live_q;
  logic           [    COUPLING-1:0][    SLOT_W-1:0] target_slot_q;

  logic                                              unused_cfg;

  // Only the circulant lists are walked
  assign unused_cfg = ^{
    cfg_commit_active.prior_value,
    cfg_commit_active.prior_class,
    cfg_commit_active.strength,
    cfg_commit_active.norm,
    cfg_commit_active.code_dim,
    cfg_commit_active.soft_prior,
    cfg_commit_active.memory3,
    cfg_commit_active.post
  };

  // Queue side requests, fault walks ahead of correction walks and Z ahead of X
  assign issue_last = (issue_row_q == ROW_LAST);
  assign issue_free = !issue_valid_q || issue_last;
  assign request = request_q | engine_walk_start;
  assign correct_request = correct_request_q | engine_walk_correction_start;
  assign launch = issue_free && ((request != '0) || (correct_request != '0));
  assign launch_correct = (request == '0);
  assign launch_side = launch_correct ?
      (correct_request[SIDE_Z] ? 1'(SIDE_Z) : 1'(SIDE_X)) :
      (request[SIDE_Z] ? 1'(SIDE_Z) : 1'(SIDE_X));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
      correct_request_q <= '0;
      issue_valid_q <= 1'b0;
      issue_side_q <= 1'b0;
      issue_correct_q <= 1'b0;
      issue_row_q <= '0;
    end else if (engine_walk_clear) begin
      request_q <= '0;
      correct_request_q <= '0;
      issue_valid_q <= 1'b0;
      issue_row_q <= '0;
    end else begin
      for (int side = 0; side < NUM_SIDES; side++) begin
        request_q[side] <= request[side] &&
            !(launch && !launch_correct && (launch_side == 1'(side)));
        correct_request_q[side] <= correct_request[side] &&
            !(launch && launch_correct && (launch_side == 1'(side)));
      end
      if (launch) begin
        issue_valid_q   <= 1'b1;
        issue_side_q    <= launch_side;
        issue_correct_q <= launch_correct;
        issue_row_q     <= '0;
      end else if (issue_valid_q) begin
        issue_valid_q <= !issue_last;
        issue_row_q   <= issue_row_q + 1'b1;
      end
    end
  end

  // Latch the fold targets of the walked round. A correction walk keeps live bits of its own,
  // because it can overlap the other side's fault walk of the same round.
  always_ff @(posedge clk) begin
    if ((engine_walk_start != '0) || (engine_walk_correction_start != '0)) begin
      for (int k = 1; k <= COUPLING; k++) begin
        target_slot_q[k-1] <= slot_add(engine_walk_slot, k);
      end
    end
    if (engine_walk_start != '0) begin
      live_q <= engine_walk_live;
    end
    if (engine_walk_correction_start != '0) begin
      correction_live_q <= engine_walk_correction_live;
    end
  end

  // Look up the row, dropping entries past its count
  always_comb begin
    issue_table = '0;
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int row = 0; row < BLOCK_ROWS; row++) begin
        if ((issue_side_q == 1'(side)) && (issue_row_q == ROW_W'(row))) begin
          issue_table = cfg_commit_active.row[side][row];
        end
      end
    end
    for (int entry = 0; entry < LAYER_MAX; entry++) begin
      issue_entry[entry] = issue_table.entry[entry];
      issue_entry[entry].valid = issue_table.entry[entry].valid &&
          (COUNT_W'(entry) < issue_table.count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid_q <= 1'b0;
    end else begin
      select_valid_q <= issue_valid_q && !engine_walk_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid_q) begin
      select_side_q <= issue_side_q;
      select_correct_q <= issue_correct_q;
      select_last_q <= issue_last;
      select_row_q <= issue_row_q;
      select_entry_q <= issue_entry;
    end
  end

  // Select each entry's column block and rotate it onto the check lanes
  always_comb begin
    select_block = '0;
    for (int entry = 0; entry < LAYER_MAX; entry++) begin
      for (int side = 0; side < NUM_SIDES; side++) begin
        for (int column = 0; column < COL_BLOCKS; column++) begin
          if ((select_side_q == 1'(side)) &&
              (select_entry_q[entry].col_block == CB_W'(column))) begin
            select_block[entry] = select_correct_q ?
                engine_walk_corrections[side][column*CIRC+:CIRC] :
                engine_walk_faults[side][column*CIRC+:CIRC];
          end
        end
      end
      for (int lane = 0; lane < CIRC; lane++) begin
        select_rotated[entry][lane] =
            select_block[entry][SHIFT_W'(lane)+select_entry_q[entry].shift];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotate_valid_q <= 1'b0;
    end else begin
      rotate_valid_q <= select_valid_q && !engine_walk_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (select_valid_q) begin
      rotate_side_q <= select_side_q;
      rotate_correct_q <= select_correct_q;
      rotate_last_q <= select_last_q;
      rotate_row_q <= select_row_q;
      rotate_mask_q <= select_rotated;
      for (int entry = 0; entry < LAYER_MAX; entry++) begin
        rotate_entry_valid_q[entry] <= select_entry_q[entry].valid;
        rotate_coupling_q[entry] <= select_entry_q[entry].coupling;
      end
    end
  end

  // Sum the entries of each coupling
  always_comb begin
    rotate_present = '0;
    rotate_sum = '0;
    for (int k = 0; k < NUM_MATRICES; k++) begin
      for (int entry = 0; entry < LAYER_MAX; entry++) begin
        if (rotate_entry_valid_q[entry] && (rotate_coupling_q[entry] == COUPLING_W'(k))) begin
          rotate_present[k] = 1'b1;
          rotate_sum[k] = rotate_sum[k] ^ rotate_mask_q[entry];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= rotate_valid_q && !engine_walk_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (rotate_valid_q) begin
      out_side_q <= rotate_side_q;
      out_correct_q <= rotate_correct_q;
      out_last_q <= rotate_last_q;
      out_row_q <= rotate_row_q;
      out_present_q <= rotate_present;
      out_mask_q <= rotate_sum;
    end
  end

  // Send H0 to the residual and H1 to H3 to the later rounds. A correction's H0 part is dropped,
  // because the post-processor has already cleared the residual that it explains.
  assign walk_engine_residual_valid = out_valid_q && out_present_q[0] && !out_correct_q;
  assign walk_engine_residual_side  = out_side_q;
  assign walk_engine_residual_row   = out_row_q;
  assign walk_engine_residual_mask  = out_mask_q[0];

  always_comb begin
    for (int k = 1; k <= COUPLING; k++) begin
      commit_store_fold[k-1].valid = out_valid_q && out_present_q[k] &&
          (out_correct_q ? correction_live_q[k-1] : live_q[k-1]);
      commit_store_fold[k-1].bank.side = out_side_q;
      commit_store_fold[k-1].bank.slot = target_slot_q[k-1];
      commit_store_fold[k-1].row = out_row_q;
      commit_store_fold[k-1].mask = out_mask_q[k];
    end
  end

  // A side is done as its last row leaves, so its folds land at the end of this cycle
  always_comb begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      walk_engine_done[side] = out_valid_q && out_last_q && (out_side_q == 1'(side)) &&
          !out_correct_q;
      walk_engine_correction_done[side] = out_valid_q && out_last_q && (out_side_q == 1'(side)) &&
          out_correct_q;
    end
  end

endmodule
