// Post-processor tests

// End of an experiment in the random fold test
typedef enum int {
  FOLD_FINAL,
  FOLD_GAP,
  FOLD_SHORT,
  FOLD_LONG,
  FOLD_EARLY_FIRST,
  FOLD_MALFORMED_FIRST,
  FOLD_CLEAR,
  FOLD_RESET
} cq_fold_end_e;

// Arrival of the experiment after it
typedef enum int {
  NEXT_AT_ONCE,
  NEXT_IN_FLUSH,
  NEXT_AFTER_FLUSH
} cq_fold_next_e;

// One experiment of the random fold test, as drawn and as it ran
class cq_fold_plan;
  cq_fold_end_e ending;
  cq_fold_next_e next;
  int unsigned length;
  bit quiet_lead;
  bit [NUM_SIDES-1:0] sides;
  int unsigned empties = 0;
  int unsigned delay = 0;
  int experiment;
  bit [SEQ_W-1:0] first_seq;
endclass

// A committed round whose correction has an H1, H2 or H3 part
class cq_fold_owed;
  cq_fold_plan plan;
  int unsigned index;
  bit [COUPLING:1] parts;
  bit [NUM_SIDES-1:0] sides;
  bit memory3;
endclass

// A commit seen at the commit port, for the cuts of the random fold test
typedef struct {
  longint tick;
  longint shifts;
  int experiment;
  int unsigned index;
  bit owing;
  bit owed_now;
} cq_fold_commit_t;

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
      "post_abort_fold": abort_fold();
      "post_fold_random": fold_random();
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

  // Entry of the circulant window
  static function bit [31:0] entry_word(int unsigned coupling, int unsigned block, int unsigned shift);
    bit [31:0] word = '0;
    word[31] = 1'b1;
    word[9:8] = 2'(coupling);
    word[7:4] = 4'(block);
    word[3:0] = 4'(shift);
    return word;
  endfunction

  // A bank of the test code's dimensions with no entry yet, NORM 0 and no memory term, so that
  // min-sum flips nothing and a round's residual is its own events
  function cq_code_table quiet_bank(string label);
    cq_code_table bank = new(label);
    bank.scalar[0] = code(cfg.code_file).scalar[0];
    bank.scalar[1] = 0;
    bank.scalar[3] = StrongPriors;
    bank.scalar[4] = StrongPriors;
    bank.set_post(PostOn);
    return bank;
  endfunction

  // Banks of the abort tests, each with the events of a round whose correction reaches the
  // younger rounds through the couplings listed in parts
  function cq_code_table fold_bank(string kind, output bit [CHECKS-1:0] events[NUM_SIDES],
                                   output int unsigned parts[$]);
    case (kind)
      "h1": parts = '{1};
      "h23": parts = '{2, 3};
      "h1_heavy": parts = '{1};
      "h23_heavy": parts = '{2, 3};
      default: begin
        env.fail($sformatf("unknown bank %s", kind));
        env.finish();
      end
    endcase
    if (kind == "h1_heavy" || kind == "h23_heavy") return heavy_bank(parts, events);
    return single_bank(parts, events);
  endfunction

  // Variable 0 of block 0 on check 0 of row 0 through H0 and the couplings of parts
  function cq_code_table single_bank(int unsigned parts[$], output bit [CHECKS-1:0] events[NUM_SIDES]);
    cq_code_table bank = quiet_bank($sformatf("block 0 in H0 and H%0d of row 0", parts[parts.size()-1]));
    for (int s = 0; s < NUM_SIDES; s++) begin
      bit [31:0] entries[$];
      entries.push_back(entry_word(0, 0, 0));
      foreach (parts[i]) entries.push_back(entry_word(parts[i], 0, i));
      bank.set_row(s, 0, entries);
      bank.obs_word[s][0][0] = 32'h1;
      events[s] = one_check(0);
    end
    return bank;
  endfunction

  // Every row with H0 entries on blocks 0 to 3 and entries of the couplings of parts on the last
  // blocks that the row and side limits leave room for, all at random shifts, and the events of
  // the three last variables of block 3. Blocks 2 and 3 take a prior below the first threshold,
  // so that their variables are the first candidates and the job examines most of them before it
  // is solved, which puts the correction walk late in the slot. The shifts are drawn again until
  // the elimination gives each side a correction with every part.
  function cq_code_table heavy_bank(int unsigned parts[$], output bit [CHECKS-1:0] events[NUM_SIDES]);
    cq_code_table bank;
    int unsigned blocks = (DATA_BLOCKS < 4) ? DATA_BLOCKS : 4;
    int unsigned room = (LAYER_MAX < SIDE_CIRC_MAX / BLOCK_ROWS) ? LAYER_MAX : SIDE_CIRC_MAX / BLOCK_ROWS;
    int unsigned later_blocks = (room - blocks) / parts.size();
    int unsigned observables;
    cq_side_levels_t level = '1;
    observables = code(cfg.code_file).scalar[0][28:24];
    if (later_blocks > blocks) later_blocks = blocks;
    level[(blocks-2)*CIRC+:2*CIRC] = '0;
    for (int attempt = 0; attempt < 100; attempt++) begin
      bit usable = 1;
      bank = quiet_bank($sformatf("blocks 0 to %0d in H0 and %0d to %0d in H%0d of every row, random shifts",
                                  blocks - 1, blocks - later_blocks, blocks - 1, parts[parts.size()-1]));
      bank.scalar[2] = (32'd1 << (2 * (blocks - 1))) | (32'd1 << (2 * (blocks - 2)));
      bank.scalar[3] = 32'h1F1F_021F;
      bank.scalar[4] = 32'h1F1F_021F;
      for (int s = 0; s < NUM_SIDES; s++) begin
        bit [VARS-1:0] faults = '0;
        cq_post_outcome_t outcome;
        for (int b = 0; b < BLOCK_ROWS; b++) begin
          bit [31:0] entries[$];
          for (int c = 0; c < blocks; c++) entries.push_back(entry_word(0, c, $urandom_range(CIRC - 1)));
          foreach (parts[i]) begin
            for (int c = blocks - later_blocks; c < blocks; c++) begin
              entries.push_back(entry_word(parts[i], c, $urandom_range(CIRC - 1)));
            end
          end
          bank.set_row(s, b, entries);
        end
        for (int o = 0; o < observables; o++) begin
          bank.obs_word[s][o][0] = $urandom;
          bank.obs_word[s][o][1] = $urandom;
        end
        faults[blocks*CIRC-1-:3] = 3'b111;
        events[s] = bank.apply(s, 0, faults);
        outcome = eliminate(h0_columns(bank, s), events[s], level, 0);
        if (!outcome.solved) usable = 0;
        foreach (parts[i]) if (bank.apply(s, parts[i], outcome.correction) == '0) usable = 0;
      end
      if (usable) return bank;
    end
    env.fail("no draw of shifts gives a heavy correction with every part");
    return bank;
  endfunction

  // H0 column of every variable of a side
  static function cq_columns_t h0_columns(cq_code_table bank, int side);
    cq_columns_t column;
    for (int v = 0; v < VARS; v++) column[v] = bank.h0_column(side, v);
    return column;
  endfunction

  // Experiment A of one window of rounds, of which only the first has events, broken off by
  // the cause, and a quiet experiment B of three rounds. B is queued at once for a delay of 0,
  // and otherwise sent that many cycles after the shift that lets the marker in. An early first
  // round is its own abort, so there the delay counts from the shift that takes A's first round
  // to the oldest position. Short first rounds between A and B each add a marker of their own,
  // so that B's first round takes the slot of A's third or fourth round.
  task abort_fold_case(cq_code_table bank, cq_cause_e cause, int unsigned delay,
                       bit [CHECKS-1:0] events[NUM_SIDES], int unsigned parts[$], int unsigned short_firsts = 0);
    longint base;
    longint shift_tick;
    int experiment_a;
    string sides_text = "sides X and Z";
    string abort_text = cause_text(cause);
    string next_text = "queued at once";
    if (events[SIDE_X] == '0) sides_text = "side Z";
    else if (events[SIDE_Z] == '0) sides_text = "side X";
    if (short_firsts != 0) abort_text = $sformatf("%0d short first rounds", short_firsts);
    if (delay != 0) next_text = $sformatf("sent %0d cycles after the marker's shift", delay);
    wait_no_shift(2);
    base = shifts_seen;
    $display("[tb] %0d: %s, events on %s, abort by %s, next experiment %s", env.cycle, bank.name, sides_text,
             abort_text, next_text);

    // Queue A and its abort
    gen.asap = 1;
    for (int unsigned i = 0; i < WINDOW; i++) begin
      void'(event_round(i == 0, 0, i == 0 ? events[SIDE_X] : '0, i == 0 ? events[SIDE_Z] : '0));
    end
    experiment_a = gen.experiment;
    case (cause)
      CAUSE_GAP: void'(gen.error_round(ROUND_GAP));
      CAUSE_SHORT: void'(gen.error_round(ROUND_SHORT));
      CAUSE_LONG: void'(gen.error_round(ROUND_LONG));
      default: ;
    endcase
    repeat (short_firsts) void'(gen.malformed_first(ROUND_SHORT));

    // Hold B back for the delay
    if (delay != 0) begin
      env.send_and_wait();
      wait_shift(base + WINDOW + (cause == CAUSE_EARLY_FIRST ? 0 : 1), shift_tick);
      while (tick < shift_tick + delay) @(negedge env.probe.clk);
    end
    void'(event_round(1, 0, '0, '0));
    void'(event_round(0, 0, '0, '0));
    void'(event_round(0, 1, '0, '0));
    gen.asap = 0;
    stream_rounds();
    env.drain();
    check_owed_correction(bank, experiment_a, events, parts);
  endtask

  static function string cause_text(cq_cause_e cause);
    case (cause)
      CAUSE_GAP: return "a sequence gap";
      CAUSE_SHORT: return "a short round";
      CAUSE_LONG: return "a long round";
      default: return "an early first round";
    endcase
  endfunction

  // A's last committed round must be solved on every side with events, with a correction that
  // reaches the younger rounds through each coupling of parts. NORM 0 leaves min-sum no fault,
  // so the committed faults are the correction.
  function void check_owed_correction(cq_code_table bank, int experiment, bit [CHECKS-1:0] events[NUM_SIDES],
                                      int unsigned parts[$]);
    cq_commit_t last;
    if (!env.model_last_round.exists(experiment)) begin
      env.fail($sformatf("no round of exp %0d committed before its abort", experiment));
      return;
    end
    last = env.model_last_round[experiment];
    for (int s = 0; s < NUM_SIDES; s++) begin
      if (events[s] == '0) continue;
      if (!last.post_processed[s] || last.unsolved[s]) begin
        env.fail($sformatf("exp %0d seq %0d side %0d was not solved, so it owed no correction", experiment, last.seq,
                           s));
      end
      foreach (parts[i]) begin
        if (bank.apply(s, parts[i], last.faults[s]) == '0) begin
          env.fail($sformatf("the correction of exp %0d seq %0d side %0d has no H%0d part", experiment, last.seq, s,
                             parts[i]));
        end
      end
    end
    $display("[tb] %0d: exp %0d seq %0d committed last, corrections X %h Z %h", env.cycle, experiment, last.seq,
             last.faults[SIDE_X], last.faults[SIDE_Z]);
  endfunction

  // Aborts of every cause right behind a round that owes a correction, on the banks and with the
  // delays of the plusargs. The events move between side X, side Z and both from case to case.
  task abort_fold();
    string bank_names[$];
    string delay_texts[$];
    string banks_text = "h1";
    string delays_text = "0,200,2000";
    cq_cause_e causes[4] = '{CAUSE_EARLY_FIRST, CAUSE_GAP, CAUSE_SHORT, CAUSE_LONG};
    int unsigned cases = 0;
    void'($value$plusargs("fold_banks=%s", banks_text));
    void'($value$plusargs("fold_delays=%s", delays_text));
    split_list(banks_text, bank_names);
    split_list(delays_text, delay_texts);
    cfg.defaults(LargestCode, 0, 0);
    env.ff.stall_percent = cfg.ff_stall_percent;
    gen.jitter = 0;
    env.enforce_acceptance = 0;
    env.enforce_latency = 0;
    apply_reset(8);
    env.setup_ring();

    foreach (bank_names[n]) begin
      bit [CHECKS-1:0] events[NUM_SIDES];
      int unsigned parts[$];
      cq_code_table bank;
      bank = fold_bank(bank_names[n], events, parts);
      gen.code = bank;
      swap_to(bank);
      if (n == 0) env.set_ctrl(1, 1);
      foreach (causes[c]) begin
        foreach (delay_texts[d]) begin
          bit [CHECKS-1:0] case_events[NUM_SIDES];
          int unsigned sides = (c + d) % 3;
          if (delay_texts[d].atoi() == 0 && sides == 1) sides = 2;
          case_events[SIDE_X] = (sides == 1) ? '0 : events[SIDE_X];
          case_events[SIDE_Z] = (sides == 0) ? '0 : events[SIDE_Z];
          abort_fold_case(bank, causes[c], delay_texts[d].atoi(), case_events, parts);
          cases++;
        end
      end

      // Let B's first round take the slot of the H2 and then the H3 target
      for (int unsigned short_firsts = 1; short_firsts <= 2; short_firsts++) begin
        bit [CHECKS-1:0] case_events[NUM_SIDES];
        case_events[SIDE_X] = (short_firsts == 2) ? '0 : events[SIDE_X];
        case_events[SIDE_Z] = events[SIDE_Z];
        abort_fold_case(bank, CAUSE_EARLY_FIRST, 0, case_events, parts, short_firsts);
        cases++;
      end
    end
    env.drain();
    $display("[tb] %0d: %0d aborts behind a round that owes a correction", env.cycle, cases);
    env.finish_checks();
  endtask

  // State of the random fold test, and the situations that it met by name
  cq_fold_plan fold_plans[int];
  cq_fold_plan fold_history[$];
  cq_fold_owed fold_owed[$];
  cq_fold_commit_t fold_commits[$];
  int unsigned fold_counts[string];
  longint last_owed_tick = -1;
  bit owed_at_flush = 0;
  longint shifts_at_flush = 0;

  function void count_fold(string name);
    if (!fold_counts.exists(name)) fold_counts[name] = 0;
    fold_counts[name]++;
  endfunction

  // A bank of a code with NORM 0 and class priors drawn from 1 to 31. Min-sum then commits no
  // fault, so every residual goes to the post-processor and every committed fault is part of a
  // correction, and the drawn priors give the candidates mixed levels.
  function cq_code_table fold_bank_random(string path);
    cq_code_table bank = code(path).copy("");
    bit [31:0] classes = '0;
    bank.scalar[1] = 0;
    for (int c = 0; c < COL_BLOCKS; c++) classes[2*c+:2] = 2'($urandom_range(3));
    bank.scalar[2] = classes;
    for (int s = 0; s < NUM_SIDES; s++) begin
      bit [31:0] values = '0;
      for (int n = 0; n < 4; n++) values[8*n+:6] = 6'($urandom_range(31, 1));
      bank.scalar[3+s] = values;
    end
    bank.set_post(PostOn);
    bank.name = $sformatf("%s with NORM 0, prior classes %h, class priors X %h Z %h", path, classes, bank.scalar[3],
                          bank.scalar[4]);
    return bank;
  endfunction

  // Draw how an experiment ends and when the next one follows. An abort leaves a round of its
  // experiment committed only after WINDOW good rounds, so most experiments are that long or a
  // little longer.
  function cq_fold_plan draw_fold_plan();
    cq_fold_plan plan = new();
    int unsigned pick = $urandom_range(99);
    if (pick < 28) plan.ending = FOLD_FINAL;
    else if (pick < 40) plan.ending = FOLD_GAP;
    else if (pick < 52) plan.ending = FOLD_SHORT;
    else if (pick < 64) plan.ending = FOLD_LONG;
    else if (pick < 76) plan.ending = FOLD_EARLY_FIRST;
    else if (pick < 80) plan.ending = FOLD_MALFORMED_FIRST;
    else if (pick < 90) plan.ending = FOLD_CLEAR;
    else plan.ending = FOLD_RESET;
    pick = $urandom_range(99);
    plan.sides = (pick < 25) ? 2'b01 : (pick < 50) ? 2'b10 : 2'b11;
    if (plan.ending inside {FOLD_CLEAR, FOLD_RESET}) plan.length = $urandom_range(WINDOW + 4, WINDOW + 1);
    else if ($urandom_range(9) == 0) plan.length = $urandom_range(WINDOW - 1, 1);
    else plan.length = $urandom_range(WINDOW + 3, WINDOW);

    // A final round has no measurement candidates, so half of the experiments that end on one
    // keep the rounds before it free of events, which leaves the final round a residual that
    // its data variables can explain
    plan.quiet_lead = plan.ending == FOLD_FINAL && $urandom_range(1) == 1;
    pick = $urandom_range(99);
    plan.next = (pick < 35) ? NEXT_AT_ONCE : (pick < 75) ? NEXT_IN_FLUSH : NEXT_AFTER_FLUSH;

    // An early first round is the next experiment's own, so that one follows at once, here at
    // times after a pause in which the chain waits with the correction due
    if (plan.ending == FOLD_EARLY_FIRST) plan.next = NEXT_AT_ONCE;
    if (plan.next == NEXT_IN_FLUSH) plan.empties = $urandom_range(WINDOW - 1);
    if (plan.next != NEXT_AT_ONCE) plan.delay = $urandom_range(200);
    if (plan.ending == FOLD_EARLY_FIRST && $urandom_range(1) == 1) plan.delay = $urandom_range(2000, 1);
    return plan;
  endfunction

  // Faults of one round and side: none, one or two variables. A final round takes one or two
  // data variables that reach checks through H0 and later rounds through H1 to H3, so that its
  // residual can be solved with a correction that has a part for the rounds behind it.
  static function bit [VARS-1:0] fold_faults(cq_code_table bank, int side, bit final_round);
    bit [VARS-1:0] faults = '0;
    if (!final_round) begin
      repeat ($urandom_range(2)) faults[$urandom_range(VARS - 1)] = 1'b1;
      return faults;
    end
    repeat ($urandom_range(2, 1)) begin
      for (int attempt = 0; attempt < 50; attempt++) begin
        bit [VARS-1:0] one = '0;
        bit later = 0;
        one[$urandom_range(DATA_VARS - 1)] = 1'b1;
        for (int k = 1; k <= COUPLING; k++) later |= bank.apply(side, k, one) != '0;
        if (bank.apply(side, 0, one) == '0 || !later) continue;
        faults |= one;
        break;
      end
    end
    return faults;
  endfunction

  // Queue the rounds of an experiment and its end, and return the window entries that they add.
  // The events of the plan's sides come from faults through H0 to H3 of the bank, so that most
  // residuals can be solved, with random events at the test's rate on top.
  function int unsigned add_fold_experiment(cq_fold_plan plan, bit after_early_first, cq_code_table bank);
    int unsigned entries = plan.length + (after_early_first ? 1 : 0);
    bit [VARS-1:0] history[NUM_SIDES][COUPLING+1];
    plan.first_seq = gen.next_seq;
    foreach (history[s, k]) history[s][k] = '0;
    for (int unsigned i = 0; i < plan.length; i++) begin
      bit final_round = plan.ending == FOLD_FINAL && i == plan.length - 1;
      bit [CHECKS-1:0] events[NUM_SIDES];
      bit quiet = plan.quiet_lead && !final_round;
      for (int s = 0; s < NUM_SIDES; s++) begin
        events[s] = '0;
        if (!plan.sides[s]) continue;
        for (int k = COUPLING; k > 0; k--) history[s][k] = history[s][k-1];
        history[s][0] = quiet ? '0 : fold_faults(bank, s, final_round);
        if (!quiet) events[s] = gen.random_events();
        for (int k = 0; k <= COUPLING; k++) events[s] ^= bank.apply(s, k, history[s][k]);
      end
      void'(event_round(i == 0, final_round, events[SIDE_X], events[SIDE_Z]));
    end
    plan.experiment = gen.experiment;
    fold_plans[plan.experiment] = plan;
    fold_history.push_back(plan);
    case (plan.ending)
      FOLD_GAP: void'(gen.error_round(ROUND_GAP));
      FOLD_SHORT: void'(gen.error_round(ROUND_SHORT));
      FOLD_LONG: void'(gen.error_round(ROUND_LONG));
      FOLD_MALFORMED_FIRST: void'(gen.malformed_first($urandom_range(1) ? ROUND_SHORT : ROUND_LONG));
      default: ;
    endcase
    if (plan.ending inside {FOLD_GAP, FOLD_SHORT, FOLD_LONG}) entries++;
    if (plan.ending == FOLD_MALFORMED_FIRST) entries += 2;
    return entries;
  endfunction

  // Note every round commit, and each correction with an H1 to H3 part with its experiment's
  // plan, and the owed bits at each soft clear's flush
  task watch_fold_commits();
    forever begin
      @(posedge env.probe.clk);
      if (env.probe.rst_n !== 1'b1) continue;
      if ((|env.probe.correction_owed) === 1'b1) last_owed_tick = tick;
      if (env.probe.clear_flush === 1'b1) begin
        owed_at_flush = (|env.probe.correction_owed) === 1'b1;
        shifts_at_flush = shifts_seen;
      end
      if (env.probe.commit_valid === 1'b1 && env.probe.commit_ready === 1'b1) note_fold_commit(env.probe.commit_data);
    end
  endtask

  function void note_fold_commit(cq_commit_t c);
    bit [31:0] key = {c.experiment, c.seq};
    cq_fold_commit_t seen;
    cq_fold_owed owed;
    cq_code_table bank;
    if (!c.round_valid || !fold_plans.exists(int'(c.experiment)) || !env.round_by_key.exists(key)) return;
    bank = env.round_by_key[key].code;
    owed = new();
    owed.plan = fold_plans[int'(c.experiment)];
    owed.index = int'(SEQ_W'(c.seq - owed.plan.first_seq));
    owed.memory3 = bank.memory3();
    owed.parts = '0;
    owed.sides = '0;
    for (int s = 0; s < NUM_SIDES; s++) begin
      bit solved = c.post_processed[s] && !c.unsolved[s];
      if (!solved && c.faults[s] != '0) begin
        env.fail($sformatf("exp %0d seq %0d side %0d commits faults without a correction on a bank with NORM 0",
                           c.experiment, c.seq, s));
      end
      if (!solved) continue;
      for (int k = 1; k <= COUPLING; k++) begin
        if (bank.apply(s, k, c.faults[s]) != '0) begin
          owed.parts[k] = 1'b1;
          owed.sides[s] = 1'b1;
        end
      end
    end
    seen.tick = tick;
    seen.shifts = shifts_seen;
    seen.experiment = int'(c.experiment);
    seen.index = owed.index;
    seen.owing = owed.parts != '0;
    seen.owed_now = (|env.probe.correction_owed) === 1'b1;
    fold_commits.push_back(seen);
    if (fold_commits.size() > 64) void'(fold_commits.pop_front());
    if (seen.owing) fold_owed.push_back(owed);
  endfunction

  // Hold the next experiment until the flush has shifted the planned empty rounds in behind the
  // closing entry, then for the planned delay. A round that arrives late in a flush slot could
  // meet one more flush shift first, so it waits for that shift. The plan keeps the empty rounds
  // that came before the round.
  task hold_in_flush(longint closing, cq_fold_plan plan);
    longint shift_tick;
    wait_shift(closing + plan.empties, shift_tick);
    while (tick < shift_tick + plan.delay) @(negedge env.probe.clk);
    while (shifts_seen < closing + WINDOW && tick - shift_ticks[shifts_seen-1] > FLUSH_INTERVAL - 64) begin
      @(negedge env.probe.clk);
    end
    if (shifts_seen > closing + WINDOW) begin
      env.fail($sformatf("%0d shifts after window entry %0d, where the flush gives at most %0d", shifts_seen - closing,
                         closing, WINDOW));
    end
    plan.empties = int'(shifts_seen - closing);
    if (plan.empties >= WINDOW) plan.next = NEXT_AFTER_FLUSH;
    $display("[tb] %0d: next experiment sent %0d cycles after flush shift %0d", env.cycle,
             tick - shift_ticks[shifts_seen-1], plan.empties);
  endtask

  // Let the flush run out behind the closing entry, which takes exactly WINDOW empty rounds
  task finish_flush(longint closing);
    longint shift_tick;
    env.axis.wait_done();
    wait_shift(closing + WINDOW, shift_tick);
    wait_cycles(FLUSH_INTERVAL + 64);
    if (shifts_seen != closing + WINDOW) begin
      env.fail($sformatf("%0d shifts after window entry %0d, where the flush gives %0d", shifts_seen - closing,
                         closing, WINDOW));
    end
  endtask

  // Cut an open experiment by a soft clear or rst_n a random time after the commit of one of its
  // rounds, one whose correction has an H1 to H3 part where there is one, or a few cycles after
  // the owed bit rises. The correction is owed from the commit until it folds after the shift
  // that retires its round. A soft clear drops it only if it is still owed at the clear's flush.
  task cut_fold(cq_fold_plan plan, cq_code_table bank);
    cq_fold_commit_t chosen;
    int unsigned skip = $urandom_range(plan.length - WINDOW);
    int unsigned delay = $urandom_range(2 * POST_D_LIMIT);
    bit found = 0;
    bit owed;
    bit before_shift;
    longint shifts_then;
    string kind = (plan.ending == FOLD_CLEAR) ? "soft clear" : "reset";
    string state;
    free_register_port();
    env.send_and_wait();

    // Take the experiment's commits in order, up to its last
    forever begin
      while (fold_commits.size() == 0) @(negedge env.probe.clk);
      chosen = fold_commits.pop_front();
      if (chosen.experiment != plan.experiment) continue;
      if (chosen.owing && skip == 0) begin
        found = 1;
        break;
      end
      if (chosen.owing) skip--;
      if (chosen.index + WINDOW >= plan.length) break;
    end

    // Cut a drawn time after the commit, or just after the owed bit rises at the retiring shift
    if (found && $urandom_range(1) == 1) begin
      while (!chosen.owed_now && (|env.probe.correction_owed) !== 1'b1 &&
             tick < chosen.tick + 2 * FLUSH_INTERVAL) begin
        @(negedge env.probe.clk);
      end
      delay = int'(tick - chosen.tick) + $urandom_range(8);
    end
    while (tick < chosen.tick + delay) @(negedge env.probe.clk);

    if (plan.ending == FOLD_CLEAR) begin
      env.request_clear(1);
      if (env.clear_requested) @(env.clear_done);
      owed = owed_at_flush;
      shifts_then = shifts_at_flush;
    end else begin
      owed = (|env.probe.correction_owed) === 1'b1;
      shifts_then = shifts_seen;
      env.watchdog_on = 0;
      apply_reset(5);
    end
    before_shift = last_owed_tick < chosen.tick && shifts_then == chosen.shifts;
    if (!found) state = "with no correction of its experiment";
    else if (owed) state = "while a correction is owed, after its retiring shift";
    else if (before_shift) state = "while a correction is owed, before its retiring shift";
    else state = "after the correction folded";
    count_fold($sformatf("%s %s", kind, state));
    if (found && state != "after the correction folded") begin
      count_fold($sformatf("%s while a correction is owed", kind));
      count_fold($sformatf("%s while a correction is owed, memory-%0d bank", kind, bank.memory3() ? 3 : 2));
    end
    $display("[tb] %0d: %s %0d cycles after the commit of exp %0d round %0d, %s", env.cycle, kind, delay,
             chosen.experiment, chosen.index, state);

    // Bring the block back, with the same bank after a reset
    if (plan.ending == FOLD_RESET) begin
      fold_plans.delete();
      fold_commits.delete();
      env.setup_ring();
      env.host_enabled = 1;
      swap_to(bank);
      env.set_ctrl(1, 1);
    end else begin
      env.host_enabled = 1;
      check_commit_counter();
    end
    wait_no_shift(1);
  endtask

  static function string fold_end_text(cq_fold_end_e ending);
    case (ending)
      FOLD_FINAL: return "a final round";
      FOLD_GAP: return "a sequence gap";
      FOLD_SHORT: return "a short round";
      FOLD_LONG: return "a long round";
      FOLD_EARLY_FIRST: return "an early first round";
      FOLD_MALFORMED_FIRST: return "a malformed first round";
      FOLD_CLEAR: return "a soft clear";
      default: return "a reset";
    endcase
  endfunction

  static function string fold_next_text(cq_fold_next_e next);
    case (next)
      NEXT_AT_ONCE: return "at once";
      NEXT_IN_FLUSH: return "in the flush";
      default: return "after the flush";
    endcase
  endfunction

  static function string fold_sides_text(bit [NUM_SIDES-1:0] sides);
    return (sides == 2'b01) ? "side X" : (sides == 2'b10) ? "side Z" : "sides X and Z";
  endfunction

  // Count where each owed correction went, from the plans as they ran
  function void classify_fold();
    foreach (fold_history[i]) begin
      if (fold_history[i].ending == FOLD_FINAL && fold_history[i].next == NEXT_AT_ONCE) count_fold("back-to-back pair");
    end
    foreach (fold_owed[i]) begin
      cq_fold_owed owed = fold_owed[i];
      cq_fold_plan plan = owed.plan;
      string where;
      if (plan.ending == FOLD_FINAL && owed.index + 1 == plan.length) begin
        where = "final round";
      end else if (plan.ending inside {FOLD_GAP, FOLD_SHORT, FOLD_LONG, FOLD_EARLY_FIRST, FOLD_MALFORMED_FIRST} &&
                   owed.index + WINDOW == plan.length) begin
        where = "abort";
        count_fold($sformatf("abort by %s", fold_end_text(plan.ending)));
      end else begin
        for (int k = 1; k <= COUPLING; k++) begin
          if (!owed.parts[k]) continue;
          count_fold($sformatf("H%0d fold %s", k, (owed.index + k < plan.length) ? "into its experiment" :
                               "past the final round"));
        end
        continue;
      end
      for (int k = 1; k <= COUPLING; k++) if (owed.parts[k]) count_fold($sformatf("%s, H%0d part", where, k));
      count_fold($sformatf("%s, %s", where, fold_sides_text(owed.sides)));
      count_fold($sformatf("%s, memory-%0d bank", where, owed.memory3 ? 3 : 2));
      count_fold($sformatf("%s, next experiment %s", where, fold_next_text(plan.next)));
    end
  endfunction

  // Random experiments that end while a round owes a correction, by a final round, each abort
  // cause, a soft clear or rst_n. The next experiment is queued at once, sent into the flush
  // after a drawn number of flush shifts, or sent after the flush, and between experiments that
  // flush out the bank is swapped between the test's memory-2 and memory-3 codes.
  task fold_random();
    cq_code_table banks[2];
    string paths[2];
    string wanted[$];
    int unsigned experiments = 60;
    int unsigned bank_now = 0;
    longint base;
    longint entries = 0;
    cq_fold_plan previous = null;
    void'($value$plusargs("experiments=%d", experiments));
    cfg.defaults(LargestCode, 0, 20);
    paths[0] = cfg.code_file;
    paths[1] = (cfg.code2_file == "") ? LargestMemory3 : cfg.code2_file;
    env.ff.stall_percent = cfg.ff_stall_percent;
    gen.jitter = 0;
    env.enforce_acceptance = 0;
    env.enforce_latency = 0;
    for (int b = 0; b < 2; b++) banks[b] = fold_bank_random(paths[b]);
    if (banks[0].memory3() || !banks[1].memory3()) begin
      env.fail($sformatf("%s must be a memory-2 code and %s a memory-3 code", paths[0], paths[1]));
    end
    apply_reset(8);
    env.setup_ring();
    gen.code = banks[0];
    swap_to(banks[0]);
    env.set_ctrl(1, 1);
    fork
      watch_fold_commits();
    join_none
    gen.asap = 1;
    base = shifts_seen;

    for (int n = 0; n <= experiments; n++) begin
      cq_fold_plan plan = draw_fold_plan();
      bit after_early_first = previous != null && previous.ending == FOLD_EARLY_FIRST;
      int unsigned added;

      // End on an experiment that flushes out
      if (n == experiments) begin
        plan.ending = FOLD_FINAL;
        plan.next = NEXT_AFTER_FLUSH;
      end
      added = add_fold_experiment(plan, after_early_first, banks[bank_now]);

      // Send it at once, or when the previous experiment's flush or pause allows
      if (previous != null && previous.next == NEXT_IN_FLUSH) begin
        hold_in_flush(base + entries, previous);
        entries += previous.empties;
      end else if (after_early_first && previous.delay != 0) begin
        env.axis.wait_done();
        wait_cycles(previous.delay);
      end
      $display("[tb] %0d: exp %0d, %0d rounds with events on %s, memory-%0d bank, ends by %s, next %s", env.cycle,
               plan.experiment, plan.length, fold_sides_text(plan.sides), bank_now == 1 ? 3 : 2,
               fold_end_text(plan.ending), plan.ending inside {FOLD_CLEAR, FOLD_RESET} ? "after the cut" :
               fold_next_text(plan.next));
      env.send_all();
      env.watchdog_on = 1;
      entries += added;
      previous = plan;

      // Cut it, let it flush out, or go on to the next
      if (plan.ending inside {FOLD_CLEAR, FOLD_RESET}) begin
        cut_fold(plan, banks[bank_now]);
        previous = null;
      end else if (plan.next == NEXT_AFTER_FLUSH) begin
        finish_flush(base + entries);
        previous = null;
        // Swap to the other bank at once, because no round is queued that the request could
        // bind to first
        if (n != experiments) begin
          longint busy_cycle;
          bank_now = 1 - bank_now;
          banks[bank_now] = fold_bank_random(paths[bank_now]);
          gen.code = banks[bank_now];
          env.load_table(banks[bank_now]);
          request_swap_timed(busy_cycle);
        end
      end
      if (previous == null) begin
        base = shifts_seen;
        entries = 0;
      end
    end
    gen.asap = 0;
    env.drain();

    // Report the situations and require each of the test plan
    classify_fold();
    foreach (fold_counts[name]) $display("[tb] situation %s: %0d", name, fold_counts[name]);
    wanted = '{"abort by an early first round", "abort by a sequence gap", "abort by a short round",
               "abort by a long round", "abort, H1 part", "abort, H2 part", "abort, H3 part", "abort, side X",
               "abort, side Z", "abort, sides X and Z", "abort, memory-2 bank", "abort, memory-3 bank",
               "abort, next experiment at once", "abort, next experiment in the flush",
               "abort, next experiment after the flush", "final round, memory-2 bank", "final round, memory-3 bank",
               "final round, next experiment at once", "final round, next experiment in the flush",
               "final round, next experiment after the flush", "soft clear while a correction is owed",
               "reset while a correction is owed", "back-to-back pair"};
    foreach (wanted[i]) begin
      if (!fold_counts.exists(wanted[i])) env.fail($sformatf("the test never reached the situation %s", wanted[i]));
    end
    env.finish_checks();
  endtask
endclass
