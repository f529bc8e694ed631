// Post-processor tests

class cq_post_tests extends cq_review_tests;
  localparam bit [31:0] PostOn = 32'h1008_0401;
  localparam bit [31:0] PostOff = 32'h1008_0400;
  localparam bit [31:0] StrongPriors = 32'h1F1F_1F1F;
  localparam int unsigned StatusSwapPending = 0;
  localparam int unsigned StatusCheckBusy = 3;
  localparam int unsigned StatusPostEnable = 7;

  function new(cq_env env);
    super.new(env);
  endfunction

  task run_post();
    $display("[tb] test %s", cfg.test);
    env.axis.idle_max = cfg.beat_gap;
    gen.event_permille = cfg.event_permille;
    setup_soft();
    vary_bus_on = 0;
    env.start();
    if (cfg.port_level) begin
      env.need_internal($sformatf("test %s", cfg.test));
      env.finish();
    end
    fork
      count_shifts();
      watch_commit_timing();
    join_none
    case (cfg.test)
      "post_registers": registers();
      "post_directed": directed();
      "post_late_z": late_z_side();
      "post_boundaries": boundaries();
      default: env.fail($sformatf("unknown test %s", cfg.test));
    endcase
    env.finish();
  endtask

  // Table of the test's code with strong priors and the given POST_CFG
  function cq_code_table post_table(bit [31:0] post_word, string label, string file = "");
    cq_code_table table_image = code(file == "" ? cfg.code_file : file).copy(label);
    table_image.scalar[3] = StrongPriors;
    table_image.scalar[4] = StrongPriors;
    table_image.set_post(post_word);
    return table_image;
  endfunction

  // Swap a table in for the next experiment and check STATUS bit 7 once it is active
  task swap_to(cq_code_table table_image);
    bit accepted;
    env.load_table(table_image);
    env.request_swap(1, accepted);
  endtask

  task check_post_status(bit expected, string label);
    bit [31:0] status;
    env.wait_swap_applied();
    env.read(REG_STATUS, status);
    if (status[StatusPostEnable] !== expected) begin
      env.fail($sformatf("STATUS %h after %s, post-processor enable %0d expected", status, label, expected));
    end
    check_status_word(status, label);
    if (env.probe.post_enable !== expected) env.fail($sformatf("active bank enable is %b after %s", env.probe.post_enable,
                                                               label));
    $display("[tb] %0d: STATUS %h after %s", env.cycle, status, label);
  endtask

  // Compare every STATUS bit that the model knows, reserved bits included
  function void check_status_word(bit [31:0] status, string label);
    bit known;
    bit [31:0] expected;
    if (status[StatusSwapPending] || status[StatusCheckBusy]) return;
    expected = env.model.apb_read_expect(REG_STATUS, known);
    if (((status ^ expected) & env.model.known_bits) != '0) begin
      env.fail($sformatf("STATUS %h after %s, model expects %h in the bits %h", status, label, expected,
                         env.model.known_bits));
    end
  endfunction

  // A round with the given detection events on each side
  function cq_round event_round(bit first_round, bit final_round, bit [CHECKS-1:0] events_x,
                                bit [CHECKS-1:0] events_z);
    bit [CHECKS-1:0] base_x = first_round ? '0 : gen.previous[SIDE_X];
    bit [CHECKS-1:0] base_z = first_round ? '0 : gen.previous[SIDE_Z];
    return gen.add(gen.next_seq++, first_round, final_round, base_x ^ events_x, base_z ^ events_z);
  endfunction

  // An experiment whose rounds carry the events of the lists, side by side
  function void event_experiment(bit [CHECKS-1:0] events_x[$], bit [CHECKS-1:0] events_z[$]);
    foreach (events_x[i]) void'(event_round(i == 0, i == events_x.size() - 1, events_x[i], events_z[i]));
  endfunction

  static function bit [CHECKS-1:0] one_check(int check);
    bit [CHECKS-1:0] value = '0;
    value[check] = 1'b1;
    return value;
  endfunction

  function bit [CHECKS-1:0] dense_events(int unsigned permille);
    bit [CHECKS-1:0] value = '0;
    for (int i = 0; i < CHECKS; i++) value[i] = $urandom_range(999) < permille;
    if (value == '0) value[$urandom_range(CHECKS - 1)] = 1'b1;
    return value;
  endfunction

  // A block row of a side with an H0 measurement entry, or -1
  function int meas_row(cq_code_table table_image, int side);
    for (int b = 0; b < BLOCK_ROWS; b++) begin
      for (int e = 0; e < LAYER_MAX; e++) begin
        if (table_image.entry_valid(side, b, e) && table_image.entry_coupling(side, b, e) == 0 &&
            table_image.entry_block(side, b, e) >= DATA_BLOCKS) begin
          return b;
        end
      end
    end
    return -1;
  endfunction

  // Fail when the stimulus never reached a case of the test plan
  function void require_cases(string names[$]);
    foreach (names[i]) begin
      $display("[tb] case %s: %0d sides", names[i], env.case_count(names[i]));
      if (env.case_count(names[i]) == 0) env.fail($sformatf("no side reached the case %s", names[i]));
    end
  endfunction

  // POST_CFG write, read back and swap, FEATURES and STATUS bit 7
  task registers();
    cq_code_table tables[2];
    bit [31:0] value;
    cfg.defaults(SmallCode, 0, 0);
    gen.jitter = cfg.jitter;
    apply_reset(8);
    check_features();
    env.read(REG_POST_CFG, value);
    if (value !== 32'h0) env.fail($sformatf("POST_CFG reads %h after reset", value));
    env.read(REG_STATUS, value);
    if (value[StatusPostEnable] !== 1'b0) env.fail($sformatf("STATUS %h after reset shows the post-processor on", value));
    check_status_word(value, "reset");

    // Reserved bits read zero
    env.write(REG_POST_CFG, 32'hFFFF_FFFF);
    env.read(REG_POST_CFG, value);
    if (value !== 32'h3F3F_3F01) env.fail($sformatf("POST_CFG reads %h after writing all ones", value));

    // Swap the enable in and out, and read the other bank back each time
    env.setup_ring();
    tables[0] = post_table(PostOn, "strong priors, post-processor on");
    tables[1] = post_table(32'h0203_0400, "strong priors, post-processor off, other thresholds");
    gen.code = tables[0];
    for (int n = 0; n < 4; n++) begin
      cq_code_table next = tables[n % 2];
      cq_code_table previous = tables[(n + 1) % 2];
      swap_to(next);
      if (n == 0) env.set_ctrl(1, 1);
      gen.experiment_rounds(4);
      stream_rounds();
      check_post_status(next.post_enabled(), $sformatf("swap %0d", n + 1));
      env.read(REG_POST_CFG, value);
      if (n > 0 && value !== previous.post_word) begin
        env.fail($sformatf("POST_CFG reads %h after swap %0d, the bank swapped out held %h", value, n + 1,
                           previous.post_word));
      end
      $display("[tb] %0d: POST_CFG of the shadow bank reads %h after swap %0d", env.cycle, value, n + 1);
    end
    env.drain();
    env.finish_checks();
  endtask

  // One case each of the rule, at the thresholds of the tests and with strong priors, so that
  // min-sum leaves the events as they are and the residual is set by the stimulus
  task directed();
    cq_code_table off_table, on_table, row_table, memory3_table;
    int row[NUM_SIDES];
    int side;
    bit [CHECKS-1:0] x_list[$], z_list[$];
    string wanted[$];
    cfg.defaults(LargestCode, 0, 0);
    env.ff.stall_percent = 0;
    gen.jitter = cfg.jitter;
    env.enforce_latency = 0;
    off_table = post_table(PostOff, "strong priors, post-processor off");
    on_table = post_table(PostOn, "strong priors, post-processor on");
    apply_reset(8);
    env.setup_ring();
    gen.code = off_table;
    swap_to(off_table);
    env.set_ctrl(1, 1);

    // Zero residual with the bank off, then on, to compare the commit delays
    $display("[tb] %0d: zero stream with the post-processor off", env.cycle);
    gen.zero = 1;
    gen.experiment_rounds(8);
    stream_rounds();
    swap_to(on_table);
    $display("[tb] %0d: zero stream with the post-processor on", env.cycle);
    gen.experiment_rounds(8);
    stream_rounds();
    gen.zero = 0;
    check_post_status(1, "the swap to the bank with the post-processor on");

    // One event a round, solved by data variables in index order
    $display("[tb] %0d: single events", env.cycle);
    for (int n = 0; n < 4; n++) begin
      x_list.delete();
      z_list.delete();
      for (int r = 0; r < 8; r++) begin
        x_list.push_back((r % 4 == 1) ? one_check($urandom_range(CHECKS - 1)) : '0);
        z_list.push_back((r % 4 == 2) ? one_check($urandom_range(CHECKS - 1)) : '0);
      end
      event_experiment(x_list, z_list);
    end
    stream_rounds();

    // Dense events, which meet the limit and dependent candidates, on both sides at once
    $display("[tb] %0d: dense events", env.cycle);
    for (int n = 0; n < 3; n++) begin
      x_list.delete();
      z_list.delete();
      for (int r = 0; r < 6; r++) begin
        x_list.push_back(dense_events(r % 2 ? 500 : 100));
        z_list.push_back(dense_events(r % 2 ? 100 : 500));
      end
      event_experiment(x_list, z_list);
    end
    stream_rounds();

    // Dense events on a memory-3 bank, whose two captures come one cycle apart, so that a job
    // starts while the other side's job runs
    if (cfg.code2_file == "") env.fail("test post_directed needs +code2=FILE with a memory-3 bank");
    memory3_table = post_table(PostOn, "strong priors, post-processor on, memory 3", cfg.code2_file);
    if (!memory3_table.memory3()) env.fail($sformatf("%s is not a memory-3 bank", cfg.code2_file));
    swap_to(memory3_table);
    $display("[tb] %0d: dense events on %s", env.cycle, cfg.code2_file);
    for (int n = 0; n < 2; n++) begin
      x_list.delete();
      z_list.delete();
      for (int r = 0; r < 6; r++) begin
        x_list.push_back(dense_events(300));
        z_list.push_back(dense_events(300));
      end
      event_experiment(x_list, z_list);
    end
    stream_rounds();

    // Rows without H0 data entries: solved by a measurement variable, unsolved in a final round
    row_table = on_table.copy("strong priors, post-processor on, one row without H0 data entries");
    for (int s = 0; s < NUM_SIDES; s++) begin
      row[s] = meas_row(on_table, s);
      if (row[s] >= 0) row_table.drop_h0_data(s, row[s]);
    end
    side = (row[SIDE_X] >= 0) ? SIDE_X : SIDE_Z;
    if (row[side] < 0) env.fail("no block row has an H0 measurement entry");
    swap_to(row_table);
    $display("[tb] %0d: events in block row %0d of side %0d, which has H0 measurement entries only", env.cycle,
             row[side], side);
    for (int n = 0; n < 3; n++) begin
      x_list.delete();
      z_list.delete();
      for (int r = 0; r < 6; r++) begin
        bit [CHECKS-1:0] events = (r == 2 || r == 5) ? one_check(row[side] * CIRC + $urandom_range(CIRC - 1)) : '0;
        x_list.push_back(side == SIDE_X ? events : '0);
        z_list.push_back(side == SIDE_Z ? events : '0);
      end
      event_experiment(x_list, z_list);
    end
    stream_rounds();
    check_post_status(1, "the swap to the bank with one row changed");

    // The enable off again, with random events
    swap_to(off_table);
    gen.experiment_rounds(6);
    stream_rounds();
    check_post_status(0, "the swap back to the bank with the post-processor off");
    env.drain();

    // A round without a post-processed side takes the same time whatever the enable
    if (env.plain_delay[0].count == 0 || env.plain_delay[1].count == 0) begin
      env.fail("no round without post-processing was measured on one of the banks");
    end else if (env.plain_delay[1].worst > env.plain_delay[0].worst ||
                 env.plain_delay[1].total * env.plain_delay[0].count >
                 env.plain_delay[0].total * env.plain_delay[1].count) begin
      env.fail("a zero residual adds cycles to the commit with the post-processor on");
    end
    wanted = '{"solved", "solved_data", "solved_measurement", "tie", "dependent", "unsolved", "unsolved_final",
               "no_candidate", "both_sides"};
    if (VARS > POST_CANDIDATES) begin
      wanted.push_back("limit");
      wanted.push_back("limit_changes");
    end
    require_cases(wanted);
    env.finish_checks();
  endtask

  // A bank whose Z side has H2 and H3 entries and no H1, run with a backlog
  task late_z_side();
    cq_code_table table_image;
    cfg.defaults(SmallCode, 60, 50);
    env.ff.stall_percent = cfg.ff_stall_percent;
    gen.jitter = cfg.jitter;
    table_image = post_table(PostOn, "");
    table_image.h1_to_late(SIDE_Z);
    table_image.name = {cfg.code_file, " with the Z side's H1 entries moved to H3, strong priors"};
    if (table_image.count_coupling(SIDE_Z, 1) != 0 || table_image.count_coupling(SIDE_Z, 2) == 0 ||
        table_image.count_coupling(SIDE_Z, 3) == 0) begin
      env.fail($sformatf("%s must have H2 and H3 entries and no H1 entry on side Z", table_image.name));
    end
    slot_review(table_image, 3, 12, 1, 1);
    require_cases('{"solved"});
  endtask

  // Back-to-back experiments with d aimed at the next one, aborts and swaps while a job runs,
  // the enable swapped on and off, and soft rounds among them
  task boundaries();
    cq_code_table tables[2];
    string wanted[$];
    cfg.defaults(LargestCode, 0, 20);
    env.ff.stall_percent = cfg.ff_stall_percent;
    gen.jitter = cfg.jitter;
    env.enforce_latency = 0;
    tables[0] = post_table(PostOn, "strong priors, post-processor on");
    tables[1] = post_table(PostOff, "strong priors, post-processor off");
    apply_reset(8);
    env.setup_ring();
    gen.code = tables[0];
    swap_to(tables[0]);
    env.set_ctrl(1, 1);

    // Final rounds with events, back to back at the nominal rate and as a backlog
    for (int pass = 0; pass < 2; pass++) begin
      $display("[tb] %0d: back-to-back experiments whose final rounds leave detectors%s", env.cycle,
               pass == 1 ? ", as a backlog" : "");
      gen.asap = pass == 1;
      if (pass == 1) env.enforce_acceptance = 0;
      for (int n = 0; n < 6; n++) gen.experiment_rounds($urandom_range(5, 2));
      stream_rounds();
    end

    // Aborts right behind rounds that leave detectors, as a backlog
    $display("[tb] %0d: aborts behind rounds that leave detectors", env.cycle);
    for (int unsigned opened = 1; opened < WINDOW; opened += 2) begin
      gen.open_rounds(opened);
      void'(gen.error_round(opened % 3 == 0 ? ROUND_SHORT : ROUND_GAP));
    end
    gen.experiment_rounds(4);
    stream_rounds();
    gen.asap = 0;
    env.enforce_acceptance = 1;

    // Swap requests written while a job runs, the enable alternating. A job needs a round
    // retiring from the last position, so each experiment runs past the window before its final
    // round. The bank with the enable clear runs no job, so its request is written once rounds
    // have retired from it.
    for (int n = 0; n < 4; n++) begin
      cq_code_table next = tables[(n + 1) % 2];
      bit job_wanted = tables[n % 2].post_enabled();
      int unsigned accepted_before = env.rounds_accepted_sent;
      longint waited_from;
      $display("[tb] %0d: swap to %s requested while %s", env.cycle, next.name,
               job_wanted ? "a job runs" : "rounds retire");
      env.load_table(next);
      gen.open_rounds($urandom_range(WINDOW + 6, WINDOW + 2));
      env.send_all();
      env.watchdog_on = 1;
      while (env.rounds_accepted_sent < accepted_before + WINDOW) @(posedge env.probe.clk);
      waited_from = env.cycle;
      while (job_wanted && env.probe.post_busy === '0 && env.cycle - waited_from < 4 * FLUSH_INTERVAL) begin
        @(posedge env.probe.clk);
      end
      if (job_wanted && env.probe.post_busy === '0) env.fail("no post-processor job ran while the swap was due");
      $display("[tb] %0d: swap request written with post-processor busy %b", env.cycle, env.probe.post_busy);
      env.write_swap_request();
      env.pending_table = env.shadow.copy(env.shadow.name);
      env.swap_outstanding = 1;
      env.axis.wait_done();
      void'(gen.next(0, 1));
      gen.experiment_rounds($urandom_range(6, 3));
      stream_rounds();
      check_post_status(next.post_enabled(), $sformatf("swap %0d", n + 1));
    end

    // Soft rounds mixed in, with errors
    $display("[tb] %0d: soft and hard rounds with errors", env.cycle);
    random_experiments(60, 3, 12, 20);
    stream_rounds();
    env.drain();
    // A memory-2 bank of a build that captures Z after phase A takes X only after phase B, which
    // outlasts the Z job, so the two sides' jobs can only overlap on the other builds
    wanted = '{"solved", "unsolved"};
    if (!MEM2_Z_AFTER_A) wanted.push_back("both_sides");
    require_cases(wanted);
    env.finish_checks();
  endtask
endclass
