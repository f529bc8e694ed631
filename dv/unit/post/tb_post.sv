// Post-processor unit testbench

module tb_post;

  import cq_pkg::*;
  import tb_post_pkg::*;

  localparam int unsigned RANDOM_PHASES = 40;
  localparam int unsigned RANDOM_JOBS = 25;
  localparam int unsigned CYCLE_LIMIT = 2_000_000;
  localparam int unsigned RESET_CYCLES = 2;

  typedef enum int {
    CANCEL_NONE,
    CANCEL_MIDDLE,
    CANCEL_BEFORE_RESULT,
    CANCEL_AT_RESULT
  } cancel_e;

  // One job as the testbench queues it
  typedef struct {
    check_bits_t residual;
    level_list_t level;
    bit final_round;
    int unsigned delay;
    cancel_e flush;
    cancel_e reset;
    bit intended;
    bit intended_solved;
    var_bits_t intended_correction;
    int unsigned intended_examined;
    string label;
  } request_t;

  logic clk;
  logic rst_n;
  cq_row_table_t [NUM_SIDES-1:0][BLOCK_ROWS-1:0] rows;
  logic commit_post_flush;
  cq_post_job_t [NUM_SIDES-1:0] commit_post_job;
  logic [NUM_SIDES-1:0] post_commit_busy;
  cq_post_result_t [NUM_SIDES-1:0] post_commit_result;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Device under test
  cq_post u_post (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_post_row      (rows),
      .commit_post_flush (commit_post_flush),
      .commit_post_job   (commit_post_job),
      .post_commit_busy  (post_commit_busy),
      .post_commit_result(post_commit_result)
  );

  // Queues, jobs in flight and counts
  request_t queue[NUM_SIDES][$];
  bit active[NUM_SIDES];
  request_t active_request[NUM_SIDES];
  outcome_t active_outcome[NUM_SIDES];
  longint unsigned active_start[NUM_SIDES];
  longint unsigned last_result[NUM_SIDES];
  int unsigned waited[NUM_SIDES];
  longint unsigned cycle = 0;
  longint unsigned flush_cycle;
  longint unsigned reset_cycle;
  longint unsigned release_cycle;
  int unsigned reset_left;

  int unsigned errors;
  int unsigned jobs;
  int unsigned solved_count;
  int unsigned unsolved_count;
  int unsigned limit_unsolved;
  int unsigned exhausted_unsolved;
  int unsigned dependent_seen;
  int unsigned flushes;
  int unsigned resets;
  int unsigned cancelled;
  int unsigned back_to_back;
  int unsigned both_sides;
  int unsigned after_clear;
  int unsigned max_latency;
  int unsigned max_examined;

  function automatic void fail(string message);
    errors++;
    $display("  error at cycle %0d: %s", cycle, message);
  endfunction

  function automatic request_t new_request(string label);
    request_t request;
    request.residual = '0;
    foreach (request.level[v]) request.level[v] = 0;
    request.final_round = 1'b0;
    request.delay = 0;
    request.flush = CANCEL_NONE;
    request.reset = CANCEL_NONE;
    request.intended = 1'b0;
    request.intended_solved = 1'b0;
    request.intended_correction = '0;
    request.intended_examined = 0;
    request.label = label;
    return request;
  endfunction

  function automatic longint unsigned cancel_cycle(cancel_e mode, longint unsigned start,
                                                   longint unsigned latency);
    unique case (mode)
      CANCEL_MIDDLE: return start + ((latency > 2) ? latency / 2 : 1);
      CANCEL_BEFORE_RESULT: return start + latency - 1;
      CANCEL_AT_RESULT: return start + latency;
      default: return 0;
    endcase
  endfunction

  // Drop every job in flight after a flush or a reset
  function automatic void cancel_all();
    for (int side = 0; side < NUM_SIDES; side++) begin
      if (active[side]) cancelled++;
      active[side] = 1'b0;
    end
  endfunction

  // Compare a result with the model
  function automatic void check_result(int side);
    request_t request;
    outcome_t expected;
    int unsigned latency;
    request = active_request[side];
    expected = active_outcome[side];
    latency = int'(cycle - active_start[side]);
    if (post_commit_result[side].solved != expected.solved) begin
      fail($sformatf("side %0d %s: solved %0b, model %0b", side, request.label,
                     post_commit_result[side].solved, expected.solved));
    end else if (expected.solved && (post_commit_result[side].correction != expected.correction)) begin
      fail($sformatf("side %0d %s: correction %h, model %h", side, request.label,
                     post_commit_result[side].correction, expected.correction));
    end else if (!expected.solved && (post_commit_result[side].correction != '0)) begin
      fail($sformatf("side %0d %s: unsolved with a correction", side, request.label));
    end
    if (latency != expected_latency(expected)) begin
      fail($sformatf("side %0d %s: result after %0d cycles, expected %0d (examined %0d)", side,
                     request.label, latency, expected_latency(expected), expected.examined));
    end
    if (latency > POST_RESULT_LIMIT) begin
      fail($sformatf("side %0d %s: %0d cycles is over the limit of %0d", side, request.label,
                     latency, POST_RESULT_LIMIT));
    end
    if (latency > max_latency) max_latency = latency;
    if (expected.examined > max_examined) max_examined = expected.examined;
    if (expected.solved) begin
      solved_count++;
    end else begin
      unsolved_count++;
      if (expected.examined == EXAMINE_LIMIT) limit_unsolved++;
      if (expected.examined == expected.candidates) exhausted_unsolved++;
    end
  endfunction

  // Start a job and work out its expected result
  function automatic void issue(int side, request_t request);
    outcome_t expected;
    check_bits_t check;
    expected = post_reference(rows[side], request.residual, request.level, request.final_round,
                     EXAMINE_LIMIT);
    if (expected.solved) begin
      check = h0_syndrome(rows[side], expected.correction);
      if (check != request.residual) fail($sformatf("model correction of %s misses", request.label));
    end
    if (request.intended) begin
      if ((expected.solved != request.intended_solved) ||
          (expected.correction != request.intended_correction) ||
          (expected.examined != request.intended_examined)) begin
        fail($sformatf("side %0d %s: the case does not give the outcome it was built for", side,
                       request.label));
      end
    end
    commit_post_job[side].valid = 1'b1;
    commit_post_job[side].residual = request.residual;
    commit_post_job[side].final_round = request.final_round;
    for (int v = 0; v < VARS; v++) commit_post_job[side].level[v] = LEVEL_W'(request.level[v]);
    if ((last_result[side] == cycle) && (cycle != 0)) back_to_back++;
    if ((cycle == flush_cycle + 1) || (cycle == release_cycle)) after_clear++;
    active[side] = 1'b1;
    active_request[side] = request;
    active_outcome[side] = expected;
    active_start[side] = cycle;
    jobs++;
    if (request.flush != CANCEL_NONE) begin
      flush_cycle = cancel_cycle(request.flush, cycle, 64'(expected_latency(expected)));
    end
    if (request.reset != CANCEL_NONE) begin
      reset_left = RESET_CYCLES;
      reset_cycle = cancel_cycle(request.reset, cycle, 64'(expected_latency(expected)));
    end
  endfunction

  // Run the queues one cycle at a time, driving at the falling edge, until all are done
  task automatic run_queues();
    bit pending;
    bit flush_now;
    int unsigned issued_now;
    forever begin
      pending = 1'b0;
      for (int side = 0; side < NUM_SIDES; side++) begin
        if (active[side] || (queue[side].size() != 0)) pending = 1'b1;
      end
      if (!pending) break;
      @(negedge clk);

      // Flush and reset
      flush_now = (cycle == flush_cycle) && rst_n;
      commit_post_flush = flush_now;
      if (flush_now) begin
        flushes++;
      end
      if ((reset_left != 0) && (cycle >= reset_cycle)) begin
        if (rst_n) resets++;
        rst_n = 1'b0;
        reset_left--;
        cancel_all();
      end else if (!rst_n) begin
        rst_n = 1'b1;
        release_cycle = cycle;
      end
      for (int side = 0; side < NUM_SIDES; side++) commit_post_job[side].valid = 1'b0;
      #1;

      // Results
      for (int side = 0; side < NUM_SIDES; side++) begin
        if (post_commit_result[side].valid && flush_now) begin
          fail($sformatf("side %0d: result in a flush cycle", side));
        end else if (post_commit_result[side].valid) begin
          if (!active[side]) begin
            fail($sformatf("side %0d: result without a job", side));
          end else begin
            check_result(side);
            active[side] = 1'b0;
            last_result[side] = cycle;
          end
        end
        if (!rst_n && post_commit_busy[side]) fail($sformatf("side %0d busy in reset", side));
      end
      if (flush_now) cancel_all();

      // New jobs, none in a flush or reset cycle
      issued_now = 0;
      for (int side = 0; side < NUM_SIDES; side++) begin
        if (!active[side] && (queue[side].size() != 0) && rst_n && !flush_now) begin
          if (waited[side] < queue[side][0].delay) begin
            waited[side]++;
          end else begin
            if (post_commit_busy[side]) fail($sformatf("side %0d busy with no job", side));
            waited[side] = 0;
            issue(side, queue[side].pop_front());
            issued_now++;
          end
        end
      end
      if (issued_now == NUM_SIDES) both_sides++;

      // Quiet sides stay idle
      for (int side = 0; side < NUM_SIDES; side++) begin
        if (!active[side] && post_commit_busy[side] && rst_n && !flush_now) begin
          fail($sformatf("side %0d busy after its result", side));
        end
      end
    end

    // Let the last drive settle before the tables change
    @(negedge clk);
    for (int side = 0; side < NUM_SIDES; side++) commit_post_job[side].valid = 1'b0;
    commit_post_flush = 1'b0;
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Directed tables and jobs
  function automatic void set_both(side_rows_t side_rows);
    for (int side = 0; side < NUM_SIDES; side++) rows[side] = side_rows;
  endfunction

  function automatic void queue_both(request_t request);
    for (int side = 0; side < NUM_SIDES; side++) queue[side].push_back(request);
  endfunction

  function automatic int unsigned var_index(int block, int lane);
    return block * CIRC + (lane % CIRC);
  endfunction

  task automatic directed_single();
    side_rows_t side_rows;
    request_t request;
    int unsigned data_var;
    int unsigned meas_var;

    $display("directed: one unsatisfied detector, explained by a data and by a measurement variable");
    clear_rows(side_rows);
    add_entry(side_rows, 0, 1, 0, 1);
    add_entry(side_rows, 0, 0, DATA_BLOCKS - 1, 3);
    add_entry(side_rows, BLOCK_ROWS - 1, 0, DATA_BLOCKS, 1);
    add_entry(side_rows, BLOCK_ROWS - 1, 2, DATA_BLOCKS - 1, 2);
    set_both(side_rows);
    data_var = var_index(DATA_BLOCKS - 1, 1 + 3);
    meas_var = var_index(DATA_BLOCKS, 0 + 1);

    request = new_request("single data variable");
    request.residual[1] = 1'b1;
    request.intended = 1'b1;
    request.intended_solved = 1'b1;
    request.intended_correction[data_var] = 1'b1;
    request.intended_examined = 1;
    queue_both(request);

    request = new_request("single measurement variable");
    request.residual[(BLOCK_ROWS-1)*CIRC] = 1'b1;
    request.intended = 1'b1;
    request.intended_solved = 1'b1;
    request.intended_correction[meas_var] = 1'b1;
    request.intended_examined = 1;
    queue_both(request);

    request = new_request("final round with a measurement-only detector");
    request.residual[(BLOCK_ROWS-1)*CIRC] = 1'b1;
    request.final_round = 1'b1;
    request.intended = 1'b1;
    request.intended_examined = 0;
    queue_both(request);
    run_queues();
  endtask

  task automatic directed_order();
    side_rows_t side_rows;
    request_t request;
    int unsigned low_var;
    int unsigned high_var;
    int unsigned meas_var;

    $display("directed: equal levels by index, lower level first, dependent candidate skipped");
    clear_rows(side_rows);
    add_entry(side_rows, 0, 0, 1, 0);
    add_entry(side_rows, 0, 0, 0, 0);
    add_entry(side_rows, BLOCK_ROWS - 1, 0, DATA_BLOCKS, 0);
    set_both(side_rows);
    low_var = var_index(0, 2);
    high_var = var_index(1, 2);

    // Two candidates with one column
    request = new_request("equal levels");
    request.residual[2] = 1'b1;
    request.level[low_var] = 1;
    request.level[high_var] = 1;
    request.intended = 1'b1;
    request.intended_solved = 1'b1;
    request.intended_correction[low_var] = 1'b1;
    request.intended_examined = 1;
    queue_both(request);

    request = new_request("lower level at the higher index");
    request.residual[2] = 1'b1;
    request.level[low_var] = 2;
    request.level[high_var] = 1;
    request.intended = 1'b1;
    request.intended_solved = 1'b1;
    request.intended_correction[high_var] = 1'b1;
    request.intended_examined = 1;
    queue_both(request);

    // The second of two equal columns adds nothing and the third finishes the residual
    low_var = var_index(0, 1);
    high_var = var_index(1, 1);
    meas_var = var_index(DATA_BLOCKS, 3);
    request = new_request("dependent candidate");
    request.residual[1] = 1'b1;
    request.residual[(BLOCK_ROWS-1)*CIRC+3] = 1'b1;
    request.level[meas_var] = 1;
    request.intended = 1'b1;
    request.intended_solved = 1'b1;
    request.intended_correction[low_var] = 1'b1;
    request.intended_correction[meas_var] = 1'b1;
    request.intended_examined = 3;
    queue_both(request);
    run_queues();
    dependent_seen++;
  endtask

  // Find a table and a residual that only a candidate past the limit explains
  task automatic directed_limit();
    side_rows_t side_rows;
    request_t request;
    outcome_t limited;
    outcome_t unlimited;
    int unsigned target;
    bit done;

    if (VARS <= POST_CANDIDATES) begin
      $display("directed: candidate limit not run, because this build has %0d variables, no more than the limit of %0d",
               VARS, POST_CANDIDATES);
      return;
    end
    $display("directed: more than %0d candidates, where the limit leaves the side unsolved",
             POST_CANDIDATES);
    done = 1'b0;
    for (int attempt = 0; (attempt < 500) && !done; attempt++) begin
      side_rows = random_rows(100);
      request = new_request("limit");
      for (int v = 0; v < VARS; v++) request.level[v] = 0;
      repeat ($urandom_range(4, 2)) begin
        target = $urandom_range(DATA_VARS - 1, 0);
        request.residual ^= h0_column(side_rows, target);
        request.level[target] = 3;
      end
      if (request.residual == '0) continue;
      limited = post_reference(side_rows, request.residual, request.level, 1'b0, EXAMINE_LIMIT);
      unlimited = post_reference(side_rows, request.residual, request.level, 1'b0, VARS);
      if (!limited.solved && unlimited.solved && (limited.candidates > POST_CANDIDATES)) begin
        done = 1'b1;
        $display("  attempt %0d: %0d candidates, the limit leaves it unsolved, %0d examined solve it",
                 attempt, limited.candidates, unlimited.examined);
      end
    end
    if (!done) begin
      fail("no table found where the candidate limit changes the result");
      return;
    end
    set_both(side_rows);
    request.intended = 1'b1;
    request.intended_solved = 1'b0;
    request.intended_examined = POST_CANDIDATES;
    queue_both(request);
    run_queues();
  endtask

  task automatic directed_zero();
    $display("directed: zero residual, so no job and no result");
    for (int count = 0; count < 50; count++) begin
      @(negedge clk);
      for (int side = 0; side < NUM_SIDES; side++) begin
        if (post_commit_busy[side] || post_commit_result[side].valid) begin
          fail($sformatf("side %0d active with no job", side));
        end
      end
    end
  endtask

  // A job cancelled by a flush or a reset, and the next one started in the first cycle after
  task automatic directed_clears();
    side_rows_t side_rows;
    request_t request;
    cancel_e modes[3] = '{CANCEL_MIDDLE, CANCEL_BEFORE_RESULT, CANCEL_AT_RESULT};

    $display("directed: flush and reset during jobs, each followed by a job at once");
    side_rows = random_rows(70);
    set_both(side_rows);
    foreach (modes[m]) begin
      for (int clear_kind = 0; clear_kind < 2; clear_kind++) begin
        request = new_request(clear_kind == 0 ? "flushed job" : "reset job");
        request.residual = random_residual(side_rows, 1'b0, 2);
        if (clear_kind == 0) request.flush = modes[m];
        else request.reset = modes[m];
        queue_both(request);
        request = new_request("job after a clear");
        request.residual = random_residual(side_rows, 1'b0, 0);
        queue_both(request);
      end
    end
    run_queues();
  endtask

  // Random residuals: a few faults through H0, a few bits, or many bits
  function automatic check_bits_t random_residual(side_rows_t side_rows, bit final_round,
                                                  int kind);
    check_bits_t residual;
    int unsigned limit;
    residual = '0;
    limit = final_round ? DATA_VARS : VARS;
    unique case (kind)
      0: begin
        repeat ($urandom_range(4, 1)) begin
          residual ^= h0_column(side_rows, $urandom_range(limit - 1, 0));
        end
      end
      1: begin
        repeat ($urandom_range(3, 1)) residual[$urandom_range(CHECKS - 1, 0)] = 1'b1;
      end
      default: begin
        for (int b = 0; b < CHECKS; b++) residual[b] = ($urandom_range(99, 0) < 30);
      end
    endcase
    if (residual == '0) residual[$urandom_range(CHECKS - 1, 0)] = 1'b1;
    return residual;
  endfunction

  task automatic random_phases();
    side_rows_t side_rows;
    request_t request;
    int level_mode;

    for (int phase = 0; phase < RANDOM_PHASES; phase++) begin
      for (int side = 0; side < NUM_SIDES; side++) begin
        side_rows = random_rows($urandom_range(90, 30));
        rows[side] = side_rows;
        for (int count = 0; count < RANDOM_JOBS; count++) begin
          request = new_request($sformatf("random phase %0d job %0d", phase, count));
          request.final_round = ($urandom_range(99, 0) < 20);
          request.residual = random_residual(side_rows, request.final_round,
                                             $urandom_range(2, 0));
          level_mode = $urandom_range(2, 0);
          foreach (request.level[v]) begin
            unique case (level_mode)
              0: request.level[v] = $urandom_range(3, 0);
              1: request.level[v] = 1;
              default: request.level[v] = ($urandom_range(9, 0) == 0) ? 0 : 3;
            endcase
          end
          request.delay = ($urandom_range(2, 0) == 0) ? 0 : $urandom_range(3, 1);
          if ($urandom_range(99, 0) < 3) begin
            request.flush = cancel_e'($urandom_range(3, 1));
          end else if ($urandom_range(99, 0) < 1) begin
            request.reset = cancel_e'($urandom_range(3, 1));
          end
          queue[side].push_back(request);
        end
      end
      run_queues();
      if ((phase % 10) == 9) begin
        $display("random: %0d phases, %0d jobs, %0d errors", phase + 1, jobs, errors);
      end
    end
  endtask

  // Test
  initial begin
    errors = 0;
    jobs = 0;
    flush_cycle = 0;
    reset_cycle = 0;
    release_cycle = 0;
    reset_left = 0;
    rows = '0;
    commit_post_flush = 1'b0;
    commit_post_job = '0;
    for (int side = 0; side < NUM_SIDES; side++) begin
      active[side] = 1'b0;
      waited[side] = 0;
      last_result[side] = 0;
      active_start[side] = 0;
    end

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    directed_zero();
    directed_single();
    directed_order();
    directed_limit();
    directed_clears();
    $display("directed: done, %0d jobs, %0d errors", jobs, errors);
    random_phases();

    $display("jobs %0d: solved %0d, unsolved %0d (%0d at the candidate limit, %0d out of candidates)",
             jobs, solved_count, unsolved_count, limit_unsolved, exhausted_unsolved);
    $display("cancelled %0d by %0d flushes and %0d resets, %0d jobs started in the first cycle after one",
             cancelled, flushes, resets, after_clear);
    $display("back-to-back jobs %0d, cycles with jobs on both sides %0d", back_to_back, both_sides);
    $display("longest job %0d cycles (limit %0d), most candidates examined %0d", max_latency,
             POST_RESULT_LIMIT, max_examined);
    if (limit_unsolved == 0 && VARS > POST_CANDIDATES) fail("no job stopped at the candidate limit");
    if (back_to_back == 0) fail("no back-to-back job");
    if (after_clear == 0) fail("no job in the first cycle after a clear");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

  // Stop a run that hangs
  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $display("tb_post: no end after %0d cycles", CYCLE_LIMIT);
    $display("TEST FAILED");
    $finish;
  end

endmodule
