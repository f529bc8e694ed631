// Post-processor checker

module cq_post_checker
  import cq_pkg::*;
#(
    parameter  int unsigned LIST         = (POST_CANDIDATES < VARS) ? POST_CANDIDATES : VARS,
    localparam int unsigned LIST_COUNT_W = $clog2(LIST + 1)
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input cq_row_table_t   [NUM_SIDES-1:0][  BLOCK_ROWS-1:0] cfg_post_row,
    input logic                                              commit_post_flush,
    input cq_post_job_t    [NUM_SIDES-1:0]                   commit_post_job,
    input logic            [NUM_SIDES-1:0]                   post_commit_busy,
    input cq_post_result_t [NUM_SIDES-1:0]                   post_commit_result,
    input logic            [NUM_SIDES-1:0][LIST_COUNT_W-1:0] examined
);

  localparam int unsigned AGE_W = $clog2(POST_RESULT_LIMIT + 2);

`ifndef FORMAL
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
`endif

  // Check lane c of an H0 entry meets variable lane (c + shift) mod CIRC of its block
  function automatic logic [CHECKS-1:0] h0_product(input cq_row_table_t [BLOCK_ROWS-1:0] row,
                                                   input logic [VARS-1:0] faults);
    logic [ CHECKS-1:0] syndrome;
    logic [SHIFT_W-1:0] lane;
    syndrome = '0;
    for (int unsigned r = 0; r < BLOCK_ROWS; r++) begin
      for (int unsigned e = 0; e < LAYER_MAX; e++) begin
        if (row[r].entry[e].valid && (e < int'(row[r].count)) &&
            (row[r].entry[e].coupling == '0)) begin
          for (int unsigned c = 0; c < CIRC; c++) begin
            lane = SHIFT_W'(c) + row[r].entry[e].shift;
            syndrome[r*CIRC+c] ^= faults[int'(row[r].entry[e].col_block)*CIRC+int'(lane)];
          end
        end
      end
    end
    return syndrome;
  endfunction

  // Variables met by a set check through an H0 entry
  function automatic logic [VARS-1:0] candidates(input cq_row_table_t [BLOCK_ROWS-1:0] row,
                                                 input logic [CHECKS-1:0] residual,
                                                 input logic final_round);
    logic [VARS-1:0] found;
    logic [SHIFT_W-1:0] lane;
    int unsigned index;
    found = '0;
    for (int unsigned r = 0; r < BLOCK_ROWS; r++) begin
      for (int unsigned c = 0; c < CIRC; c++) begin
        for (int unsigned e = 0; e < LAYER_MAX; e++) begin
          if (residual[r*CIRC+c] && row[r].entry[e].valid && (e < int'(row[r].count)) &&
              (row[r].entry[e].coupling == '0)) begin
            lane  = SHIFT_W'(c) + row[r].entry[e].shift;
            index = int'(row[r].entry[e].col_block) * CIRC + int'(lane);
            if (!final_round || (index < DATA_VARS)) begin
              found[index] = 1'b1;
            end
          end
        end
      end
    end
    return found;
  endfunction

  function automatic int unsigned count_ones(input logic [VARS-1:0] value);
    int unsigned total;
    total = 0;
    for (int unsigned index = 0; index < VARS; index++) begin
      total += int'(value[index]);
    end
    return total;
  endfunction

  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_side
    cq_post_job_t job;
    cq_post_result_t result;
    logic busy;
    logic job_taken;
    logic outstanding_q;
    logic [AGE_W-1:0] age_q;
    logic [CHECKS-1:0] residual_q;
    logic final_round_q;
    cq_side_levels_t level_q;
    logic held;
    logic [VARS-1:0] candidate_mask;
    int unsigned candidate_count;
    logic explained;
    logic on_candidates;
    logic unsolved_rule;

    assign job = commit_post_job[side];
    assign result = post_commit_result[side];
    assign busy = post_commit_busy[side];
    assign job_taken = job.valid && !commit_post_flush;

    // Track the job from its valid to its result
    always_ff @(posedge clk) begin
      if (!rst_n || commit_post_flush) begin
        outstanding_q <= 1'b0;
        age_q <= '0;
      end else if (job_taken) begin
        outstanding_q <= 1'b1;
        age_q <= AGE_W'(1);
      end else if (result.valid) begin
        outstanding_q <= 1'b0;
        age_q <= '0;
      end else if (outstanding_q && (age_q <= AGE_W'(POST_RESULT_LIMIT))) begin
        age_q <= age_q + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (job_taken) begin
        residual_q <= job.residual;
        final_round_q <= job.final_round;
        level_q <= job.level;
      end
    end

    assign held = (job.residual == residual_q) && (job.final_round == final_round_q) &&
        (job.level == level_q);
    assign candidate_mask = candidates(cfg_post_row[side], residual_q, final_round_q);
    assign candidate_count = count_ones(candidate_mask);
    assign explained = (h0_product(cfg_post_row[side], result.correction) == residual_q);
    assign on_candidates = ((result.correction & ~candidate_mask) == '0);
    assign unsolved_rule = (examined[side] == LIST_COUNT_W'(LIST)) ||
        (int'(examined[side]) == candidate_count);

`ifdef FORMAL
    logic job_taken_q;
    logic flush_q;

    always_ff @(posedge clk) begin
      job_taken_q <= rst_n && job_taken;
      flush_q <= rst_n && commit_post_flush;
    end

    // The proofs take each property as an immediate assertion
    always_ff @(posedge clk) begin
      if (rst_n) begin
        assert_job_when_idle : assert (!job.valid || !busy);
        assert_job_residual : assert (!job.valid || (job.residual != '0));
        assert_busy_after_job : assert (!job_taken_q || busy);
        assert_busy_with_job : assert (!busy || outstanding_q);
        assert_job_held : assert (!busy || commit_post_flush || held);
        assert_result_with_job : assert (!result.valid || outstanding_q);
        assert_result_in_time :
        assert (!outstanding_q || (age_q < AGE_W'(POST_RESULT_LIMIT)) || result.valid ||
                commit_post_flush);
        assert_solved_explains : assert (!result.valid || !result.solved || explained);
        assert_on_candidates : assert (!result.valid || on_candidates);
        assert_unsolved_empty :
        assert (!result.valid || result.solved || (result.correction == '0));
        assert_unsolved_rule : assert (!result.valid || result.solved || unsolved_rule);
        assert_flush_no_result : assert (!commit_post_flush || !result.valid);
        assert_flush_idles : assert (!flush_q || !busy);
      end
    end
`else
    // Jobs
    a_job_when_idle :
    assert property (@(posedge clk) disable iff (!checking) job.valid |-> !busy)
    else $error("post: side %0d job while busy", side);

    a_job_residual :
    assert property (@(posedge clk) disable iff (!checking) job.valid |-> (job.residual != '0))
    else $error("post: side %0d job with a zero residual", side);

    // The next-cycle properties name the ports, because Verilator took a generate copy's
    // local alias from the other side under |=>
    a_busy_after_job :
    assert property (@(posedge clk) disable iff (!checking)
        commit_post_job[side].valid && !commit_post_flush |=> post_commit_busy[side])
    else $error("post: side %0d not busy after a job", side);

    a_busy_with_job :
    assert property (@(posedge clk) disable iff (!checking) busy |-> outstanding_q)
    else $error("post: side %0d busy without a job", side);

    a_job_held :
    assert property (@(posedge clk) disable iff (!checking) busy && !commit_post_flush |-> held)
    else $error("post: side %0d job fields changed before the result", side);

    // Results
    a_result_with_job :
    assert property (@(posedge clk) disable iff (!checking) result.valid |-> outstanding_q)
    else $error("post: side %0d result without a job, or a second result", side);

    a_result_in_time :
    assert property (@(posedge clk) disable iff (!checking)
        outstanding_q && (age_q >= AGE_W'(POST_RESULT_LIMIT)) && !commit_post_flush |->
        result.valid)
    else $error("post: side %0d no result within %0d cycles of its job", side, POST_RESULT_LIMIT);

    a_solved_explains :
    assert property (@(posedge clk) disable iff (!checking)
        result.valid && result.solved |-> explained)
    else $error("post: side %0d correction does not give the residual through H0", side);

    a_on_candidates :
    assert property (@(posedge clk) disable iff (!checking) result.valid |-> on_candidates)
    else $error("post: side %0d correction outside the candidates", side);

    a_unsolved_empty :
    assert property (@(posedge clk) disable iff (!checking)
        result.valid && !result.solved |-> (result.correction == '0))
    else $error("post: side %0d unsolved with a correction", side);

    a_unsolved_rule :
    assert property (@(posedge clk) disable iff (!checking)
        result.valid && !result.solved |-> unsolved_rule)
    else
      $error(
          "post: side %0d unsolved after %0d of %0d candidates",
          side,
          examined[side],
          candidate_count
      );

    // Flush
    a_flush_no_result :
    assert property (@(posedge clk) disable iff (!checking) commit_post_flush |-> !result.valid)
    else $error("post: side %0d result in a flush cycle", side);

    a_flush_idles :
    assert property (@(posedge clk) disable iff (!checking)
        commit_post_flush |=> !post_commit_busy[side])
    else $error("post: side %0d still busy after a flush", side);
`endif
  end

endmodule
