// Reference model self-test

// Checks compare fields of any width through one 64-bit helper
/* verilator lint_off WIDTHEXPAND */

module tb_model;

  import cq_pkg::*;
  import cq_model_pkg::*;

  localparam int MaxReports = 5;

  cq_ref_model model;
  int unsigned errors;
  int unsigned checks;
  int unsigned rounds_compared;
  int unsigned round_mismatches;

  // Report one failed check
  function automatic void fail(string message);
    errors++;
    if (errors <= 50) begin
      $display("tb_model: ERROR %s", message);
    end
  endfunction

  function automatic void expect_equal(string what, longint unsigned seen, longint unsigned wanted);
    checks++;
    if (seen != wanted) begin
      fail($sformatf("%s is 0x%0h, expected 0x%0h", what, seen, wanted));
    end
  endfunction

  function automatic void expect_wide(string what, bit [511:0] seen, bit [511:0] wanted);
    checks++;
    if (seen != wanted) begin
      fail($sformatf("%s is 0x%0h, expected 0x%0h", what, seen, wanted));
    end
  endfunction

  // Load a code's register writes
  function automatic bit load_apb(string path);
    int handle;
    string line;
    bit [15:0] addr;
    bit [31:0] data;
    int writes = 0;

    handle = $fopen(path, "r");
    if (handle == 0) begin
      fail($sformatf("cannot open %s", path));
      return 0;
    end
    while ($fgets(line, handle) > 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") begin
        continue;
      end
      if ($sscanf(line, "%h %h", addr, data) == 2) begin
        model.apb_write(addr, data);
        writes++;
      end
    end
    $fclose(handle);
    $display("tb_model: %0d register writes from %s", writes, path);
    return 1;
  endfunction

  // Find the code named in a stimulus file
  function automatic string stim_code(string path);
    int handle;
    string line;
    string code;

    handle = $fopen(path, "r");
    if (handle == 0) begin
      return "";
    end
    code = "";
    while ($fgets(line, handle) > 0) begin
      if (line.len() > 7 && line.substr(0, 6) == "# code ") begin
        void'($sscanf(line.substr(7, line.len() - 1), "%s", code));
        if (code.len() > 0 && code[code.len()-1] == ",") begin
          code = code.substr(0, code.len() - 2);
        end
        break;
      end
    end
    $fclose(handle);
    return code;
  endfunction

  // Send one round as three beats
  function automatic void push_round(int seq, bit first, bit final_round, bit [CHECKS-1:0] x,
                                     bit [CHECKS-1:0] z, int beats = BEATS_PER_ROUND,
                                     int last_beat = BEATS_PER_ROUND - 1);
    bit [ROUND_PAYLOAD_W-1:0] payload = '0;
    bit [AXIS_W-1:0] data;
    payload[SEQ_W-1:0] = seq[SEQ_W-1:0];
    payload[SEQ_W] = first;
    payload[SEQ_W+1] = final_round;
    payload[HEADER_W+:CHECKS] = x;
    payload[HEADER_W+CHECKS+:CHECKS] = z;
    for (int beat = 0; beat < beats; beat++) begin
      data = (beat < BEATS_PER_ROUND) ? payload[AXIS_W*beat+:AXIS_W] : '0;
      model.push_beat(data, beat == last_beat);
    end
  endfunction

  // Send one soft round as its three hard beats and its bin beats
  function automatic void push_soft_round(int seq, bit first, bit final_round, bit [CHECKS-1:0] x,
                                          bit [CHECKS-1:0] z, bit [SOFT_SIDE_BITS-1:0] x_bins,
                                          bit [SOFT_SIDE_BITS-1:0] z_bins,
                                          int beats = BEATS_PER_SOFT_ROUND,
                                          int last_beat = BEATS_PER_SOFT_ROUND - 1);
    bit [ROUND_PAYLOAD_W-1:0] payload = '0;
    bit [BIN_PAYLOAD_W-1:0] bin_payload = '0;
    bit [AXIS_W-1:0] data;
    payload[SEQ_W-1:0] = seq[SEQ_W-1:0];
    payload[SEQ_W] = first;
    payload[SEQ_W+1] = final_round;
    payload[SEQ_W+2] = 1'b1;
    payload[HEADER_W+:CHECKS] = x;
    payload[HEADER_W+CHECKS+:CHECKS] = z;
    bin_payload[0+:SOFT_SIDE_BITS] = x_bins;
    bin_payload[SOFT_SIDE_BITS+:SOFT_SIDE_BITS] = z_bins;
    for (int beat = 0; beat < beats; beat++) begin
      if (beat < BEATS_PER_ROUND) begin
        data = payload[AXIS_W*beat+:AXIS_W];
      end else if (beat < BEATS_PER_SOFT_ROUND) begin
        data = bin_payload[AXIS_W*(beat-BEATS_PER_ROUND)+:AXIS_W];
      end else begin
        data = '0;
      end
      model.push_beat(data, beat == last_beat);
    end
  endfunction

  // Run every round of a stimulus file, soft rounds with their two bin columns
  function automatic int run_stim(string path, bit idle_between);
    int handle;
    string line;
    int seq;
    int first;
    int final_round;
    int columns;
    bit [CHECKS-1:0] x;
    bit [CHECKS-1:0] z;
    bit [SOFT_SIDE_BITS-1:0] x_bins;
    bit [SOFT_SIDE_BITS-1:0] z_bins;
    int rounds = 0;

    handle = $fopen(path, "r");
    if (handle == 0) begin
      fail($sformatf("cannot open %s", path));
      return -1;
    end
    while ($fgets(line, handle) > 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") begin
        continue;
      end
      // Read the hard columns first, because a short line ends a longer scan early
      columns = $sscanf(line, "%h %d %d %h %h", seq, first, final_round, x, z);
      if (columns <= 0) begin
        continue;
      end else if (columns != 5) begin
        fail($sformatf("%s: a round line has %0d columns, not 5 or 7", path, columns));
        continue;
      end
      columns = $sscanf(line, "%h %d %d %h %h %h %h", seq, first, final_round, x, z, x_bins,
                        z_bins);
      if (columns == 7) begin
        push_soft_round(seq, first[0], final_round[0], x, z, x_bins, z_bins);
      end else if (columns == 6) begin
        fail($sformatf("%s: a soft round line has one bin column", path));
        continue;
      end else begin
        push_round(seq, first[0], final_round[0], x, z);
      end
      rounds++;
      if (idle_between && final_round[0]) begin
        model.idle_flush();
      end
    end
    $fclose(handle);
    model.idle_flush();
    return rounds;
  endfunction

  // Start a case from reset with a code loaded and swapped in
  function automatic bit start_code(string case_dir, string code);
    model.reset();
    if (!load_apb({case_dir, "/", code, ".apb"})) begin
      return 0;
    end
    model.apb_write(REG_CTRL, 32'h5);
    return model.swap_pending;
  endfunction

  // Compare the committed rounds with the expected-output file
  function automatic void compare_expected(string path, string label);
    int handle;
    string line;
    bit [EXP_W-1:0] experiment;
    bit [SEQ_W-1:0] seq;
    int first;
    int final_round;
    bit [VARS-1:0] faults_x;
    bit [VARS-1:0] faults_z;
    bit [CHECKS-1:0] residual_x;
    bit [CHECKS-1:0] residual_z;
    bit [NUM_OBS-1:0] flips_x;
    bit [NUM_OBS-1:0] flips_z;
    bit [NUM_OBS-1:0] frame_x;
    bit [NUM_OBS-1:0] frame_z;
    int index = 0;
    int lines = 0;
    int mismatches = 0;
    cq_commit_t result;
    cq_ff_payload_t transfer;

    handle = $fopen(path, "r");
    if (handle == 0) begin
      fail($sformatf("%s: expected-output file %s is missing", label, path));
      return;
    end
    while ($fgets(line, handle) > 0) begin
      bit same;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") begin
        continue;
      end
      if ($sscanf(line, "%h %h %d %d %h %h %h %h %h %h %h %h", experiment, seq, first, final_round,
                  faults_x, faults_z, residual_x, residual_z, flips_x, flips_z, frame_x,
                  frame_z) != 12) begin
        fail($sformatf("%s: cannot read line %0d of %s", label, lines + 1, path));
        break;
      end
      lines++;
      if (index >= model.commit_expected.size()) begin
        mismatches++;
        continue;
      end
      result = model.commit_expected[index];
      transfer = model.ff_expected[index];
      index++;
      same = result.round_valid && !result.abort_marker && result.experiment == experiment &&
          result.seq == seq && result.first_round == first[0] &&
          result.final_round == final_round[0] && result.faults[SIDE_X] == faults_x &&
          result.faults[SIDE_Z] == faults_z && result.residual[SIDE_X] == residual_x &&
          result.residual[SIDE_Z] == residual_z && transfer.flips[SIDE_X] == flips_x &&
          transfer.flips[SIDE_Z] == flips_z && transfer.frame[SIDE_X] == frame_x &&
          transfer.frame[SIDE_Z] == frame_z && transfer.experiment == experiment &&
          transfer.seq == seq;
      if (!same) begin
        mismatches++;
        if (mismatches <= MaxReports) begin
          $display("tb_model: %s: round %0d differs (exp %h seq %h)", label, index - 1, experiment,
                   seq);
          $display("tb_model:   faults x %h z %h, expected x %h z %h", result.faults[SIDE_X],
                   result.faults[SIDE_Z], faults_x, faults_z);
          $display("tb_model:   residual x %h z %h, expected x %h z %h", result.residual[SIDE_X],
                   result.residual[SIDE_Z], residual_x, residual_z);
          $display("tb_model:   flips %h %h frame %h %h, expected %h %h %h %h",
                   transfer.flips[SIDE_X], transfer.flips[SIDE_Z], transfer.frame[SIDE_X],
                   transfer.frame[SIDE_Z], flips_x, flips_z, frame_x, frame_z);
        end
      end
    end
    $fclose(handle);
    if (model.commit_expected.size() != lines) begin
      $display("tb_model: %s: model committed %0d results, the file holds %0d", label,
               model.commit_expected.size(), lines);
      mismatches++;
    end
    rounds_compared += lines;
    round_mismatches += mismatches;
    if (mismatches > 0) begin
      fail($sformatf("%s: %0d mismatches against %s", label, mismatches, path));
    end
    $display("tb_model: %s: %0d rounds compared, %0d mismatches", label, lines, mismatches);
  endfunction

  // Check that the records agree with the commit results
  function automatic void check_records(string label);
    int record_index = 0;
    int fault_parts = model.ctrl_fault_record_enable ? 3 : 0;
    cq_record_t record;
    foreach (model.commit_expected[index]) begin
      cq_commit_t result = model.commit_expected[index];
      cq_ff_payload_t transfer = model.ff_expected[index];
      if (record_index >= model.record_expected.size()) begin
        fail($sformatf("%s: records end early", label));
        return;
      end
      record = model.record_expected[record_index++];
      if (result.abort_marker) begin
        expect_equal({label, ": error record type"}, record.header.record_type, RECORD_ERROR);
        expect_equal({label, ": error record cause"}, record.header.cause, result.cause);
        expect_equal({label, ": error record frame"}, record.body[31:0], transfer.frame);
        expect_equal({label, ": error record post-processor flags"},
                     {record.header.unsolved, record.header.post_processed}, 0);
        continue;
      end
      expect_equal({label, ": round record type"}, record.header.record_type, RECORD_ROUND);
      expect_equal({label, ": round record seq"}, record.header.seq, result.seq);
      expect_equal({label, ": round record post-processor flags"},
                   {record.header.unsolved, record.header.post_processed},
                   {result.unsolved, result.post_processed});
      checks++;
      if (record.body[2*CHECKS-1:0] != {result.residual[SIDE_Z], result.residual[SIDE_X]} ||
          record.body[2*CHECKS+:2*NUM_OBS] != transfer.flips) begin
        fail($sformatf("%s: round record body of seq %h", label, result.seq));
      end

      // Fault records carry the round's flags, and closing records none
      for (int part = 0; part < fault_parts; part++) begin
        record = model.record_expected[record_index++];
        expect_equal({label, ": fault record post-processor flags"},
                     {record.header.unsolved, record.header.post_processed},
                     {result.unsolved, result.post_processed});
      end
      if (result.final_round) begin
        record = model.record_expected[record_index++];
        expect_equal({label, ": end record type"}, record.header.record_type, RECORD_END);
        expect_equal({label, ": end record frame"}, record.body[31:0], transfer.frame);
        expect_equal({label, ": end record post-processor flags"},
                     {record.header.unsolved, record.header.post_processed}, 0);
      end
    end
    expect_equal({label, ": record count"}, model.record_expected.size(), record_index);
  endfunction

  // Find the expected-output file of a stimulus file
  function automatic string expected_path(string expect_dir, string name);
    string path = {expect_dir, "/", name, ".exp"};
    int handle = $fopen(path, "r");
    if (handle != 0) begin
      $fclose(handle);
      return path;
    end
    return {expect_dir, "/", name, "_fixed.exp"};
  endfunction

  // Cross-check one stimulus file against the NumPy model
  task automatic run_case(string case_dir, string stim_dir, string expect_dir, string name);
    string stim_path = {stim_dir, "/", name, ".stim"};
    string code;
    int rounds;
    cq_commit_t first_pass[$];

    code = stim_code(stim_path);
    if (code == "") begin
      fail($sformatf("%s names no code or is missing", stim_path));
      return;
    end

    // Decode back to back
    if (!start_code(case_dir, code)) begin
      fail($sformatf("%s: swap of code %s refused", name, code));
      return;
    end
    rounds = run_stim(stim_path, 0);
    $display("tb_model: %s: %0d rounds sent, %0d accepted, %0d committed, %0d ended, %0d aborted",
             name, rounds, model.rounds_accepted, model.rounds_committed,
             model.experiments_ended, model.experiments_aborted);
    model.check_invariants();
    expect_equal({name, ": invariant failures"}, model.invariant_failures, 0);
    check_records(name);
    compare_expected(expected_path(expect_dir, name), name);
    first_pass = model.commit_expected;

    // Decode again with idle input after every final round
    void'(start_code(case_dir, code));
    model.apb_write(REG_CTRL, 32'h3);
    rounds = run_stim(stim_path, 1);
    checks++;
    if (model.commit_expected != first_pass) begin
      fail($sformatf("%s: idle input between experiments changes the results", name));
    end
    check_records({name, " with fault records"});
    $display("tb_model: %s: idle input between experiments leaves %0d results unchanged", name,
             first_pass.size());
  endtask

  // Directed checks of registers and tables
  task automatic run_register_checks(string case_dir);
    bit known;
    bit [31:0] value;

    $display("tb_model: register checks");
    model.reset();
    value = model.apb_read_expect(REG_ID, known);
    expect_equal("ID", value, CQ_ID_VALUE);
    value = model.apb_read_expect(REG_NORM, known);
    expect_equal("NORM after reset", {known, value}, {1'b1, 32'd8});
    value = model.apb_read_expect(REG_CIRC_BASE, known);
    expect_equal("table word after reset", {known, value}, {1'b1, 32'h0});
    value = model.apb_read_expect(REG_CIRC_BASE + 16'h3, known);
    expect_equal("address bits 1:0 ignored", {known, value}, {1'b1, 32'h0});

    // Read back the loaded shadow bank
    void'(load_apb({case_dir, "/small.apb"}));
    model.apb_write(REG_CIRC_BASE + 16'h4, 32'hFFFF_FFFF);
    value = model.apb_read_expect(REG_CIRC_BASE + 16'h4, known);
    expect_equal("table word field mask", {known, value}, {1'b1, 32'h8000_03FF});
    model.apb_write(REG_CIRC_BASE + 16'h4, 32'h8000_0032);
    value = model.apb_read_expect(REG_CIRC_BASE + 16'h28, known);
    expect_equal("entry 10 reads zero", {known, value}, {1'b1, 32'h0});
    model.apb_write(REG_CIRC_BASE + 16'h28, 32'h8000_0001);
    value = model.apb_read_expect(REG_CIRC_BASE + 16'h28, known);
    expect_equal("entry 10 ignores writes", value, 0);
    model.apb_write(REG_CTRL, 32'h3);
    value = model.apb_read_expect(REG_CTRL, known);
    expect_equal("CTRL", {known, value}, {1'b1, 32'h3});

    // Refuse a layer that repeats a matrix and column block
    value = model.apb_read_expect(REG_CIRC_BASE, known);
    model.apb_write(REG_CIRC_BASE + 16'h24, value);
    model.apb_write(REG_CTRL, 32'h5);
    expect_equal("repeated block refused",
                 {model.swap_pending, model.errors_seen[ERR_TABLE_REFUSED]}, 2'b01);
    model.apb_write(REG_CIRC_BASE + 16'h24, 32'h0);

    // Refuse a valid entry after an invalid one
    value = model.apb_read_expect(REG_CIRC_BASE, known);
    model.apb_write(REG_CIRC_BASE, value & 32'h7FFF_FFFF);
    model.errors_seen = '0;
    model.apb_write(REG_CTRL, 32'h5);
    expect_equal("entry after a gap refused",
                 {model.swap_pending, model.errors_seen[ERR_TABLE_REFUSED]}, 2'b01);
    model.apb_write(REG_CIRC_BASE, value);

    // Drop table writes while a swap waits
    model.errors_seen = '0;
    model.apb_write(REG_CTRL, 32'h5);
    expect_equal("valid table accepted", {model.swap_pending, model.errors_seen[ERR_TABLE_REFUSED]},
                 2'b10);
    model.apb_write(REG_NORM, 32'h7);
    value = model.apb_read_expect(REG_NORM, known);
    expect_equal("NORM write dropped while pending", value, 6);

    // Swap the banks at the next first round
    push_round(0, 1, 1, '0, '0);
    expect_equal("swap done", model.swap_pending, 0);
    value = model.apb_read_expect(REG_CIRC_BASE, known);
    expect_equal("old active bank after swap", {known, value}, {1'b1, 32'h0});
    value = model.apb_read_expect(REG_NORM, known);
    expect_equal("old active NORM after swap", {known, value}, {1'b1, 32'd8});
  endtask

  // Directed checks of aborts and the ingest rules
  task automatic run_abort_checks(string case_dir);
    cq_commit_t result;
    cq_ff_payload_t transfer;
    cq_record_t record;
    int commits;
    int unsigned slots;

    $display("tb_model: abort checks");

    // Gap after 15 good rounds: rounds 0 to 3 commit, 4 to 14 are cleared
    void'(start_code(case_dir, "small"));
    for (int round = 0; round < 15; round++) begin
      push_round(16'h20 + round, round == 0, 0, CHECKS'(round * 7), CHECKS'(round * 3));
    end
    push_round(16'h20 + 16, 0, 0, '0, '0);
    model.idle_flush();
    expect_equal("gap: rounds accepted", model.rounds_accepted, 15);
    expect_equal("gap: rounds committed", model.rounds_committed, 4);
    expect_equal("gap: experiments aborted", model.experiments_aborted, 1);
    expect_equal("gap: results", model.commit_expected.size(), 5);
    result = model.commit_expected[4];
    transfer = model.ff_expected[4];
    expect_equal("gap: marker", {result.round_valid, result.abort_marker}, 2'b01);
    expect_equal("gap: marker cause", result.cause, CAUSE_GAP);
    expect_equal("gap: marker seq", result.seq, 16'h20 + 14);
    expect_equal("gap: abort transfer", {transfer.aborted, transfer.final_round}, 2'b10);
    expect_equal("gap: abort frame", transfer.frame, model.ff_expected[3].frame);
    record = model.record_expected[$];
    expect_equal("gap: error record", record.header.record_type, RECORD_ERROR);
    expect_equal("gap: error record rounds", record.body[47:32], 4);
    model.check_invariants();
    expect_equal("gap: invariant failures", model.invariant_failures, 0);

    // Rounds without a first round are dropped after the abort
    push_round(16'h40, 0, 0, '0, '0);
    expect_equal("gap: dropped round", model.rounds_dropped, 1);

    // First round before the final round of an open experiment
    void'(start_code(case_dir, "small"));
    push_round(16'h1, 1, 0, CHECKS'(5), '0);
    push_round(16'h2, 0, 0, CHECKS'(5), '0);
    push_round(16'h9, 1, 1, CHECKS'(1), '0);
    model.idle_flush();
    commits = model.commit_expected.size();
    expect_equal("early first: results", commits, 2);
    result = model.commit_expected[0];
    expect_equal("early first: marker", {result.abort_marker, result.cause, result.experiment},
                 {1'b1, CAUSE_EARLY_FIRST, 16'h0});
    result = model.commit_expected[1];
    expect_equal("early first: next experiment", {result.round_valid, result.experiment,
                                                  result.seq}, {1'b1, 16'h1, 16'h9});
    expect_equal("early first: no fault on an empty window", result.faults != '0, 0);

    // Short round in an open experiment
    void'(start_code(case_dir, "small"));
    push_round(16'h1, 1, 0, '0, '0);
    push_round(16'h2, 0, 0, '0, '0, 2, 1);
    push_round(16'h3, 0, 1, '0, '0);
    model.idle_flush();
    expect_equal("short: results", model.commit_expected.size(), 1);
    result = model.commit_expected[0];
    expect_equal("short: marker", {result.abort_marker, result.cause, result.seq},
                 {1'b1, CAUSE_SHORT, 16'h1});
    expect_equal("short: dropped round after", model.rounds_dropped, 1);

    // Long round, then beats dropped through the next tlast
    void'(start_code(case_dir, "small"));
    push_round(16'h1, 1, 0, '0, '0);
    push_round(16'h2, 0, 0, '0, '0, 5, 4);
    push_round(16'h7, 1, 1, CHECKS'(3), '0);
    model.idle_flush();
    expect_equal("long: results", model.commit_expected.size(), 2);
    result = model.commit_expected[0];
    expect_equal("long: marker", {result.abort_marker, result.cause, result.seq},
                 {1'b1, CAUSE_LONG, 16'h1});
    result = model.commit_expected[1];
    expect_equal("long: next experiment", {result.round_valid, result.experiment, result.seq},
                 {1'b1, 16'h1, 16'h7});

    // Gap in a short round is a gap only
    void'(start_code(case_dir, "small"));
    push_round(16'h1, 1, 0, '0, '0);
    push_round(16'h3, 0, 0, '0, '0, 2, 1);
    push_round(16'h4, 0, 0, '0, '0);
    model.idle_flush();
    expect_equal("gap and short: results", model.commit_expected.size(), 1);
    result = model.commit_expected[0];
    expect_equal("gap and short: marker", {result.abort_marker, result.cause, result.seq},
                 {1'b1, CAUSE_GAP, 16'h1});
    expect_equal("gap and short: errors", model.errors_seen[ERR_SHORT], 0);
    expect_equal("gap and short: dropped rounds", model.rounds_dropped, 1);

    // Gap in a long round still drops through the next tlast
    void'(start_code(case_dir, "small"));
    push_round(16'h1, 1, 0, '0, '0);
    push_round(16'h5, 0, 0, '0, '0, 4, 3);
    push_round(16'h8, 1, 1, '0, '0);
    model.idle_flush();
    expect_equal("gap and long: results", model.commit_expected.size(), 2);
    result = model.commit_expected[0];
    expect_equal("gap and long: marker", {result.abort_marker, result.cause, result.seq},
                 {1'b1, CAUSE_GAP, 16'h1});
    result = model.commit_expected[1];
    expect_equal("gap and long: next experiment", {result.round_valid, result.seq},
                 {1'b1, 16'h8});
    expect_equal("gap and long: errors", {model.errors_seen[ERR_LONG], model.rounds_dropped}, 0);

    // Soft clear has no effect yet
    void'(start_code(case_dir, "small"));
    push_round(16'h1, 1, 0, '0, '0);
    model.apb_write(REG_CTRL, 32'h9);
    push_round(16'h2, 0, 1, '0, '0);
    model.idle_flush();
    expect_equal("soft clear: results", model.commit_expected.size(), 2);

    // No flush while an experiment is open
    void'(start_code(case_dir, "small"));
    push_round(16'h1, 1, 0, '0, '0);
    model.idle_flush();
    expect_equal("open experiment: no commit", model.commit_expected.size(), 0);

    // The flush stops once no valid round or marker is left, one slot after the last commit
    void'(start_code(case_dir, "small"));
    push_round(16'h1, 1, 0, '0, '0);
    push_round(16'h2, 0, 1, '0, '0);
    slots = model.slots_run;
    model.idle_flush();
    expect_equal("flush: slots after the final round", model.slots_run - slots, WINDOW);
    expect_equal("flush: results", model.commit_expected.size(), 2);
    slots = model.slots_run;
    model.idle_flush();
    expect_equal("flush: no slot on an empty window", model.slots_run - slots, 0);
    push_round(16'h3, 1, 0, '0, '0);
    push_round(16'h5, 0, 0, '0, '0);
    slots = model.slots_run;
    model.idle_flush();
    expect_equal("flush: slots after a marker", model.slots_run - slots, WINDOW);
    slots = model.slots_run;
    model.idle_flush();
    expect_equal("flush: no slot after the marker has left", model.slots_run - slots, 0);
  endtask

  // Load the soft check code into the shadow bank: one measurement circulant a side, Z
  // shifted by 3, and the Z soft table the X one reversed
  function automatic void load_soft_code(int x_bin0 = 2, bit [31:0] x_entry = 32'h8000_00A0);
    int x_table[SOFT_BINS] = '{2, 10, 14, 15, 16, 20, 31, -20};
    x_table[0] = x_bin0;
    load_settings(32'h0001_0101);
    model.apb_write(REG_CIRC_BASE, x_entry);
    model.apb_write(REG_CIRC_BASE + 16'h200, 32'h8000_00A3);
    for (int bin = 0; bin < SOFT_BINS; bin++) begin
      model.apb_write(REG_SOFT_BASE + 16'(4 * bin), 32'(x_table[bin]));
      model.apb_write(REG_SOFT_BASE + 16'(4 * (SOFT_BINS + bin)), 32'(x_table[SOFT_BINS-1-bin]));
    end
  endfunction

  function automatic bit start_soft_code(bit [31:0] x_entry = 32'h8000_00A0);
    model.reset();
    load_soft_code(2, x_entry);
    model.apb_write(REG_CTRL, 32'h5);
    return model.swap_pending;
  endfunction

  // Bin nibbles of one side, variable v at nibble v
  function automatic bit [SOFT_SIDE_BITS-1:0] bin_nibbles(int values[$], int fill);
    bit [SOFT_SIDE_BITS-1:0] nibbles = '0;
    for (int v = 0; v < MEAS_VARS; v++) begin
      nibbles[SOFT_NIBBLE_W*v+:SOFT_NIBBLE_W] = 4'((v < values.size()) ? values[v] : fill);
    end
    return nibbles;
  endfunction

  function automatic bit [SOFT_SIDE_BITS-1:0] bin_fill(int fill);
    int none[$];
    return bin_nibbles(none, fill);
  endfunction

  // Send the directed soft experiment: round 1 soft or hard, round 2 a hard final round, and
  // write the shadow soft table between the two when asked
  function automatic void push_soft_experiment(bit soft_round, int seq = 1, int shadow_bin0 = 0);
    int x_bins[$];
    int z_bins[$];

    // X: bins 0 to 7 on the checks with an event and again on those without, with the
    // reserved top bit set on variables 0 and 13
    for (int v = 0; v < CIRC; v++) begin
      x_bins.push_back(v % SOFT_BINS);
    end
    x_bins[0] = 4'h8;
    x_bins[13] = 4'hD;

    // Z: bin 3 everywhere but variable 3, which check 0 reaches through shift 3
    for (int v = 0; v < CIRC; v++) begin
      z_bins.push_back((v == 3) ? 6 : 3);
    end

    if (soft_round) begin
      push_soft_round(seq, 1, 0, CHECKS'(16'h00FF), CHECKS'(1), bin_nibbles(x_bins, 0),
                      bin_nibbles(z_bins, 0));
    end else begin
      push_round(seq, 1, 0, CHECKS'(16'h00FF), CHECKS'(1));
    end
    if (shadow_bin0 != 0) begin
      load_soft_code(shadow_bin0);
    end
    push_round(seq + 1, 0, 1, CHECKS'(16'h00FF), CHECKS'(1));
    model.idle_flush();
  endfunction

  // Compare the measurement faults and residuals of one committed round
  function automatic void expect_round(string label, int index, bit [MEAS_VARS-1:0] meas_x,
                                       bit [MEAS_VARS-1:0] meas_z, bit [CHECKS-1:0] residual_x,
                                       bit [CHECKS-1:0] residual_z);
    cq_commit_t result;
    if (index >= model.commit_expected.size()) begin
      fail($sformatf("%s: no result %0d", label, index));
      return;
    end
    result = model.commit_expected[index];
    expect_equal({label, ": data faults"},
                 {result.faults[SIDE_X][DATA_VARS-1:0] != '0, result.faults[SIDE_Z][DATA_VARS-1:0] != '0},
                 0);
    expect_wide({label, ": X measurement faults"}, result.faults[SIDE_X][DATA_VARS+:MEAS_VARS], meas_x);
    expect_wide({label, ": Z measurement faults"}, result.faults[SIDE_Z][DATA_VARS+:MEAS_VARS], meas_z);
    expect_wide({label, ": X residual"}, result.residual[SIDE_X], residual_x);
    expect_wide({label, ": Z residual"}, result.residual[SIDE_Z], residual_z);
  endfunction

  // Directed checks of soft rounds. Each check has one edge and norm is 8, so every check
  // message is 15, negative when the syndrome bit is set. A soft measurement variable then
  // holds P = prior - 15 under an event and P = prior + 15 without one for its whole life. A
  // hard one with class prior 20 and strength 4 is pulled by the memory term to L = 5 and
  // P = -10 under an event, and settles at L = 25 and P = 40 without one.
  task automatic run_soft_checks();
    bit known;
    bit [31:0] value;
    cq_commit_t result;
    cq_commit_t soft_results[$];

    $display("tb_model: soft round checks");

    // Read back the soft prior window
    model.reset();
    value = model.apb_read_expect(REG_SOFT_BASE + 16'h3C, known);
    expect_equal("soft prior after reset", {known, value}, {1'b1, 32'h0});
    model.apb_write(REG_SOFT_BASE + 16'h24, 32'hFFFF_FFEC);
    value = model.apb_read_expect(REG_SOFT_BASE + 16'h24, known);
    expect_equal("soft prior field mask", {known, value}, {1'b1, 32'h2C});
    model.apb_write(REG_SOFT_BASE + 16'h40, 32'h1F);
    value = model.apb_read_expect(REG_SOFT_BASE + 16'h40, known);
    expect_equal("soft window above 0xC3C", {known, value}, {1'b1, 32'h0});
    value = model.apb_read_expect(REG_OBS_BASE + 16'h3FC, known);
    expect_equal("observable window below the soft window", {known, value}, {1'b1, 32'h0});

    // Swap the table with the bank, and drop writes while the swap waits
    void'(start_soft_code());
    model.apb_write(REG_SOFT_BASE + 16'h4, 32'h7);
    value = model.apb_read_expect(REG_SOFT_BASE + 16'h4, known);
    expect_equal("soft prior write dropped while pending", value, 10);
    push_round(0, 1, 1, '0, '0);
    value = model.apb_read_expect(REG_SOFT_BASE + 16'h4, known);
    expect_equal("soft prior of the old active bank", value, 0);
    expect_equal("active soft prior X bin 7", model.tab_soft_prior[SIDE_X][7], -20);
    expect_equal("active soft prior Z bin 0", model.tab_soft_prior[SIDE_Z][0], -20);
    model.reset();
    value = model.apb_read_expect(REG_SOFT_BASE + 16'h24, known);
    expect_equal("soft prior cleared by reset", value, 0);
    expect_equal("active soft prior cleared by reset", model.tab_soft_prior[SIDE_X][1], 0);

    // Soft round: X variables 0, 1, 2 and 7 flip on their event, 15 flips with none, 3 stays
    // at P = 0, and the top nibble bit is ignored. Z variable 3 flips with its bin by variable.
    void'(start_soft_code());
    push_soft_experiment(1);
    expect_equal("soft: results", model.commit_expected.size(), 2);
    expect_round("soft round", 0, MEAS_VARS'(16'h8087), MEAS_VARS'(16'h0008),
                 CHECKS'(16'h8078), CHECKS'(0));
    expect_round("hard final round after a soft round", 1, '0, '0, CHECKS'(0), CHECKS'(0));
    soft_results = model.commit_expected;

    // Hard round with the same bits: the memory term flips every variable with an event
    void'(start_soft_code());
    push_soft_experiment(0);
    expect_round("hard round", 0, MEAS_VARS'(16'h00FF), MEAS_VARS'(16'h0008), CHECKS'(0), CHECKS'(0));

    // Bin 0 everywhere, which is -20 on side Z, then a soft final round, which has no
    // measurement faults whatever its bins
    void'(start_soft_code());
    push_soft_round(1, 1, 0, CHECKS'(16'h00FF), CHECKS'(1), bin_fill(0), bin_fill(0));
    push_soft_round(2, 0, 1, CHECKS'(16'h0F0F), CHECKS'(16'h0100), bin_fill(7),
                    bin_fill(7));
    model.idle_flush();
    expect_round("soft round with bin 0 everywhere", 0, MEAS_VARS'(16'h00FF), MEAS_VARS'(16'hFFFF),
                 CHECKS'(16'h0000), CHECKS'(16'hFFFE));
    expect_round("soft final round", 1, '0, '0, CHECKS'(16'h0FF0), CHECKS'(16'h0101));

    // Through H1 alone, a round's measurement block is first read by the next round's check,
    // and takes its own round's bins, not the reader's
    void'(start_soft_code(32'h8000_01A0));
    begin
      int x_bins[$];
      for (int v = 0; v < CIRC; v++) begin
        x_bins.push_back(v % SOFT_BINS);
      end
      push_soft_round(1, 1, 0, '0, '0, bin_nibbles(x_bins, 0), bin_fill(3));
    end
    push_soft_round(2, 0, 0, CHECKS'(16'h00FF), '0, bin_fill(0), bin_fill(3));
    push_round(3, 0, 1, CHECKS'(16'h00FF), '0);
    model.idle_flush();
    expect_equal("H1 only: results", model.commit_expected.size(), 3);
    expect_round("H1 only: first round", 0, MEAS_VARS'(16'h8087), '0, '0, '0);
    expect_round("H1 only: second round", 1, '0, '0, CHECKS'(16'h8078), '0);
    expect_round("H1 only: final round", 2, '0, '0, '0, '0);

    // The round keeps its flag and bins in the queue, and events come from the outcomes alone
    void'(start_soft_code());
    model.apb_write(REG_CTRL, 32'h0);
    push_soft_round(1, 1, 0, CHECKS'(16'h00FF), CHECKS'(1), bin_fill(5), bin_fill(5));
    push_round(2, 0, 0, CHECKS'(16'h00F0), CHECKS'(1));
    expect_equal("queued entries", {model.round_fifo.size(), model.bin_fifo.size()}, {32'd2, 32'd2});
    expect_equal("queued soft flags", {model.round_fifo[0].soft_round, model.round_fifo[1].soft_round},
                 2'b10);
    expect_equal("queued bin of Z variable 79", model.bin_fifo[0][SIDE_Z][MEAS_VARS-1], 5);
    expect_wide("events of the round after a soft round", model.round_fifo[1].events[SIDE_X],
                 16'h000F);
    model.soft_clear(0);
    expect_equal("queues after soft clear", {model.round_fifo.size(), model.bin_fifo.size()}, 0);
    model.apb_write(REG_CTRL, 32'h0);
    push_soft_experiment(1, 16'h30);
    model.apb_write(REG_CTRL, 32'h1);
    model.idle_flush();
    expect_equal("soft round let in from the queue after a soft clear", model.commit_expected.size(), 2);
    if (model.commit_expected.size() == 2) begin
      result = model.commit_expected[0];
      expect_wide("queued soft round faults", result.faults, soft_results[0].faults);
      expect_wide("queued soft round residual", result.residual, soft_results[0].residual);
    end

    // The bank that was active at entry decodes the round
    void'(start_soft_code());
    push_soft_experiment(1, 1, 31);
    expect_round("soft round with a new shadow table", 0, MEAS_VARS'(16'h8087), MEAS_VARS'(16'h0008),
                 CHECKS'(16'h8078), CHECKS'(0));
    model.apb_write(REG_CTRL, 32'h5);
    push_soft_experiment(1, 3);
    expect_round("soft round after the swap", 2, MEAS_VARS'(16'h8086), MEAS_VARS'(16'h0008),
                 CHECKS'(16'h8079), CHECKS'(0));

    // Length follows the round's own flag
    void'(start_soft_code());
    push_round(1, 1, 0, '0, '0);
    push_soft_round(2, 0, 0, '0, '0, '0, '0, BEATS_PER_ROUND, BEATS_PER_ROUND - 1);
    model.idle_flush();
    result = model.commit_expected[$];
    expect_equal("soft round of three beats", {result.abort_marker, result.cause, result.seq},
                 {1'b1, CAUSE_SHORT, 16'h1});
    void'(start_soft_code());
    push_round(1, 1, 0, '0, '0);
    push_round(2, 0, 0, '0, '0, BEATS_PER_SOFT_ROUND, BEATS_PER_SOFT_ROUND - 1);
    push_soft_round(3, 1, 1, '0, '0, '0, '0);
    model.idle_flush();
    expect_equal("hard round of thirteen beats: results", model.commit_expected.size(), 2);
    result = model.commit_expected[0];
    expect_equal("hard round of thirteen beats", {result.abort_marker, result.cause, result.seq},
                 {1'b1, CAUSE_LONG, 16'h1});
    expect_equal("hard round of thirteen beats: no dropped round", model.rounds_dropped, 0);
    void'(start_soft_code());
    push_soft_round(1, 1, 0, '0, '0, '0, '0);
    push_soft_round(2, 0, 0, '0, '0, '0, '0, BEATS_PER_SOFT_ROUND + 2, BEATS_PER_SOFT_ROUND + 1);
    push_soft_round(3, 0, 0, '0, '0, '0, '0);
    model.idle_flush();
    result = model.commit_expected[$];
    expect_equal("soft round without tlast on its last beat",
                 {result.abort_marker, result.cause, result.seq}, {1'b1, CAUSE_LONG, 16'h1});
    expect_equal("soft long round: dropped round after", model.rounds_dropped, 1);
    model.check_invariants();
    expect_equal("soft: invariant failures", model.invariant_failures, 0);
  endtask

  // Load the shadow bank's settings with class prior 20 and strength 4
  function automatic void load_settings(bit [31:0] dim);
    model.apb_write(REG_CODE_DIM, dim);
    model.apb_write(REG_PRIOR_CLASS, 32'h0);
    model.apb_write(REG_PRIOR_X, 32'd20);
    model.apb_write(REG_PRIOR_Z, 32'd20);
    model.apb_write(REG_STRENGTH_LO, 32'h4444_4444);
    model.apb_write(REG_STRENGTH_HI, 32'h4444_4444);
  endfunction

  // Load a code of one block row a side into the shadow bank
  function automatic void load_row_code(bit [31:0] dim, bit [31:0] x_words[$], bit [31:0] z_words[$]);
    load_settings(dim);
    for (int entry = 0; entry < LAYER_MAX; entry++) begin
      model.apb_write(REG_CIRC_BASE + 16'(4 * entry), (entry < x_words.size()) ? x_words[entry] : '0);
      model.apb_write(REG_CIRC_BASE + 16'h200 + 16'(4 * entry),
                      (entry < z_words.size()) ? z_words[entry] : '0);
    end
  endfunction

  // Request a swap and report the outcome of the table check
  function automatic bit request_swap(string label, bit accept);
    model.errors_seen = '0;
    model.apb_write(REG_CTRL, 32'h5);
    expect_equal({label, ": swap pending and table refused"},
                 {model.swap_pending, model.errors_seen[ERR_TABLE_REFUSED]}, {accept, !accept});
    return model.swap_pending;
  endfunction

  // STATUS bits 5 and 6 as the model gives them
  function automatic void expect_memory3(string label, bit active, bit shadow);
    bit known;
    bit [31:0] value = model.apb_read_expect(REG_STATUS, known);
    expect_equal({label, ": STATUS known bits"}, {known, model.known_bits}, {1'b0, 32'hFFFF_FFE0});
    expect_equal({label, ": STATUS memory-3 bits"}, value[6:5], {shadow, active});
  endfunction

  // Rotate a row of check bits onto the variables that a shift connects them to
  function automatic bit [CIRC-1:0] onto_vars(bit [CIRC-1:0] checks, int shift);
    bit [CIRC-1:0] vars = '0;
    for (int t = 0; t < CIRC; t++) begin
      vars[(t+shift)%CIRC] = checks[t];
    end
    return vars;
  endfunction

  // Send one experiment of the H3-only code, rounds seq to seq + count - 1, with the events of
  // row 0 given per round
  function automatic void push_h3_experiment(int seq, bit [CIRC-1:0] x_events[$],
                                             bit [CIRC-1:0] z_events[$], bit final_round = 1);
    bit [CHECKS-1:0] x = '0;
    bit [CHECKS-1:0] z = '0;
    foreach (x_events[round]) begin
      x[CIRC-1:0] ^= x_events[round];
      z[CIRC-1:0] ^= z_events[round];
      push_round(seq + round, round == 0, final_round && round == x_events.size() - 1, x, z);
    end
  endfunction

  // Each check of the H3-only code has one edge, so its message is 15, negative under an
  // event. The variable of round j that check t of round j + 3 reaches is a fault exactly
  // when that check has an event, and the fold then clears the event from round j + 3. The
  // first three rounds see nothing through H3 and keep their events.
  function automatic void expect_h3_experiment(string label, int first_index, bit [CIRC-1:0] x_events[$],
                                               bit [CIRC-1:0] z_events[$]);
    int rounds = x_events.size();
    for (int round = 0; round < rounds; round++) begin
      bit [MEAS_VARS-1:0] meas_x = '0;
      bit [MEAS_VARS-1:0] meas_z = '0;
      bit [CHECKS-1:0] residual_x = '0;
      bit [CHECKS-1:0] residual_z = '0;
      if (round + 3 < rounds) begin
        meas_x[CIRC-1:0] = onto_vars(x_events[round+3], 0);
        meas_z[CIRC-1:0] = onto_vars(z_events[round+3], 3);
      end
      if (round < 3) begin
        residual_x[CIRC-1:0] = x_events[round];
        residual_z[CIRC-1:0] = z_events[round];
      end
      expect_round($sformatf("%s round %0d", label, round), first_index + round, meas_x, meas_z,
                   residual_x, residual_z);
    end
  endfunction

  // Set the window by hand: valid rounds at positions 8 to 11, each in the physical slot of
  // its position, with the given first flags and a cleared round or marker where asked
  function automatic void set_oldest_positions(bit [3:0] first, bit [3:0] cleared, bit [3:0] marker);
    for (int position = 0; position < WINDOW; position++) begin
      model.pos_valid[position] = 0;
      model.pos_first[position] = 0;
      model.pos_final[position] = 0;
      model.pos_abort[position] = 0;
      model.pos_slot[position] = position;
    end
    for (int age = 0; age < 4; age++) begin
      int position = WINDOW - 4 + age;
      model.pos_valid[position] = !cleared[age] && !marker[age];
      model.pos_first[position] = first[age] && !cleared[age] && !marker[age];
      model.pos_abort[position] = marker[age];
    end
  endfunction

  // Check the fold and edge live rules of a hand-set window, bit 0 at position 8
  function automatic void expect_live(string label, bit [3:0] first, bit [3:0] cleared, bit [3:0] marker,
                                      bit [2:0] folds, bit [2:0] edges_from_8);
    int oldest = WINDOW - 1;
    set_oldest_positions(first, cleared, marker);
    model.find_live_folds();
    model.find_live_edges();
    expect_equal({label, ": folds 3 to 1"}, {model.fold_live[3], model.fold_live[2], model.fold_live[1]},
                 folds);
    expect_equal({label, ": edges k = 3 to 1 from position 8"},
                 {model.coupling_live[oldest-3][3], model.coupling_live[oldest-3][2],
                  model.coupling_live[oldest-3][1]}, edges_from_8);
    expect_equal({label, ": edges past the oldest position"},
                 {model.coupling_live[oldest-2][3], model.coupling_live[oldest-1][2],
                  model.coupling_live[oldest][1]}, 0);
  endfunction

  // Directed checks of coupling memory 3
  task automatic run_memory3_checks();
    bit known;
    bit [31:0] value;
    bit [31:0] x_words[$];
    bit [31:0] z_words[$];
    bit [CIRC-1:0] x_events[$];
    bit [CIRC-1:0] z_events[$];
    bit [31:0] no_words[$];
    cq_commit_t alone[$];
    cq_commit_t result;
    int commits;

    $display("tb_model: coupling memory 3 checks");

    // Read the feature register
    model.reset();
    value = model.apb_read_expect(REG_FEATURES, known);
    expect_equal("FEATURES", {known, value}, {1'b1, 32'h37});
    expect_equal("FEATURES known bits", model.known_bits, 32'hFFFF_FFFF);
    model.apb_write(REG_FEATURES, 32'h0);
    value = model.apb_read_expect(REG_FEATURES, known);
    expect_equal("FEATURES ignores writes", value, 32'h37);
    expect_memory3("after reset", 0, 0);

    // Fold a hand-set commit through H0 to H3. X row 0: H0 block 0 shift 0, H1 block 0
    // shift 1, H2 block 0 shift 2, H3 block 1 shift 5. Faults on variables 3 and 16 give
    // residual check 3, and checks 2, 1 and 11 of the rounds at positions 10, 9 and 8.
    model.reset();
    x_words = '{32'h8000_0000, 32'h8000_0101, 32'h8000_0202, 32'h8000_0315};
    load_row_code(32'h0001_0201, x_words, no_words);
    void'(request_swap("hand fold", 1));
    push_round(1, 1, 1, '0, '0);
    model.idle_flush();
    expect_equal("hand fold: memory-3 bank active", model.bank_memory3[model.active_bank], 1);
    model.commit_expected.delete();
    set_oldest_positions(4'b0000, 4'b0000, 4'b0000);
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int slot = 0; slot < WINDOW; slot++) begin
        model.syndrome[side][slot] = '0;
        for (int c = 0; c < COL_BLOCKS; c++) begin
          model.block_state[side][slot][c] = 1;
        end
        for (int v = 0; v < VARS; v++) begin
          model.post[side][slot][v] = 5;
        end
      end
    end
    model.post[SIDE_X][WINDOW-1][3] = -1;
    model.post[SIDE_X][WINDOW-1][CIRC] = -7;
    model.post[SIDE_X][WINDOW-1][CIRC+1] = 0;
    model.syndrome[SIDE_X][WINDOW-1] = CHECKS'(16'h0088);
    model.syndrome[SIDE_X][WINDOW-4] = CHECKS'(16'h0801);
    model.commit_oldest();
    expect_equal("hand fold: results", model.commit_expected.size(), 1);
    if (model.commit_expected.size() == 1) begin
      result = model.commit_expected[0];
      expect_wide("hand fold: X faults", result.faults[SIDE_X], VARS'(32'h0001_0008));
      expect_wide("hand fold: X residual", result.residual[SIDE_X], CHECKS'(16'h0080));
    end
    expect_wide("hand fold: H1 into position 10", model.syndrome[SIDE_X][WINDOW-2], CHECKS'(16'h0004));
    expect_wide("hand fold: H2 into position 9", model.syndrome[SIDE_X][WINDOW-3], CHECKS'(16'h0002));
    expect_wide("hand fold: H3 into position 8", model.syndrome[SIDE_X][WINDOW-4], CHECKS'(16'h0001));
    expect_wide("hand fold: side Z untouched", model.syndrome[SIDE_Z][WINDOW-4], '0);

    // Skip H3 when a first round sits at position 8, and every fold when it sits at 10
    model.syndrome[SIDE_X][WINDOW-4] = '0;
    set_oldest_positions(4'b0001, 4'b0000, 4'b0000);
    model.commit_oldest();
    expect_wide("hand fold: no H3 into a first round", model.syndrome[SIDE_X][WINDOW-4], '0);
    expect_wide("hand fold: H2 beside a first round", model.syndrome[SIDE_X][WINDOW-3], '0);
    set_oldest_positions(4'b0100, 4'b0000, 4'b0000);
    model.commit_oldest();
    expect_wide("hand fold: nothing past a first round at 10",
                {model.syndrome[SIDE_X][WINDOW-4], model.syndrome[SIDE_X][WINDOW-3],
                 model.syndrome[SIDE_X][WINDOW-2]}, '0);

    // Live rules of folds and edges, positions 8 to 11 from bit 0
    expect_live("all valid", 4'b0000, 4'b0000, 4'b0000, 3'b111, 3'b111);
    expect_live("first round at 8", 4'b0001, 4'b0000, 4'b0000, 3'b011, 3'b000);
    expect_live("first round at 9", 4'b0010, 4'b0000, 4'b0000, 3'b001, 3'b001);
    expect_live("first round at 10", 4'b0100, 4'b0000, 4'b0000, 3'b000, 3'b011);
    expect_live("first round at 11", 4'b1000, 4'b0000, 4'b0000, 3'b111, 3'b111);
    expect_live("aborted round cleared at 8", 4'b0000, 4'b0001, 4'b0000, 3'b011, 3'b000);
    expect_live("abort marker at 8", 4'b0000, 4'b0000, 4'b0001, 3'b011, 3'b000);
    expect_live("aborted round cleared at 11", 4'b0000, 4'b1000, 4'b0000, 3'b111, 3'b011);

    // One edge a check through H3: X block 10 shift 0, Z block 10 shift 3
    x_words = '{32'h8000_03A0};
    z_words = '{32'h8000_03A3};
    x_events = '{16'h00FF, 16'h1234, 16'h8001, 16'h0F0F, 16'hA5A5, 16'h0180};
    z_events = '{16'h0001, 16'h0000, 16'hFFFF, 16'h3C00, 16'h0001, 16'h7FFE};
    model.reset();
    load_row_code(32'h0001_0101, x_words, z_words);
    void'(request_swap("H3 only", 1));
    push_h3_experiment(1, x_events, z_events);
    model.idle_flush();
    expect_equal("H3 only: results", model.commit_expected.size(), x_events.size());
    expect_h3_experiment("H3 only", 0, x_events, z_events);
    model.check_invariants();
    expect_equal("H3 only: invariant failures", model.invariant_failures, 0);
    alone = model.commit_expected;

    // Back to back, the first round of the next experiment meets H3 at positions 10, 9 and 8
    model.reset();
    load_row_code(32'h0001_0101, x_words, z_words);
    void'(request_swap("H3 back to back", 1));
    push_h3_experiment(1, x_events, z_events);
    push_h3_experiment(1, x_events, z_events);
    push_h3_experiment(1, x_events, z_events);
    model.idle_flush();
    expect_equal("H3 back to back: results", model.commit_expected.size(), 3 * x_events.size());
    for (int experiment = 0; experiment < 3; experiment++) begin
      expect_h3_experiment($sformatf("H3 back to back %0d", experiment), experiment * x_events.size(),
                           x_events, z_events);
    end
    model.check_invariants();
    expect_equal("H3 back to back: invariant failures", model.invariant_failures, 0);

    // Abort the next experiment while the last rounds of this one sit at positions 9 to 11,
    // so that the marker empties positions 1 to 8
    model.reset();
    load_row_code(32'h0001_0101, x_words, z_words);
    void'(request_swap("H3 abort", 1));
    push_h3_experiment(1, x_events, z_events);
    push_h3_experiment(16'h40, {x_events, x_events[0:1]}, {z_events, z_events[0:1]}, 0);
    push_round(16'h50, 0, 0, '0, '0);
    model.idle_flush();
    commits = model.commit_expected.size();
    expect_equal("H3 abort: results", commits, x_events.size() + 1);
    for (int index = 0; index < x_events.size() && index < commits; index++) begin
      checks++;
      if (model.commit_expected[index] != alone[index]) begin
        fail($sformatf("H3 abort: round %0d differs from the experiment alone", index));
      end
    end
    if (commits > 0) begin
      result = model.commit_expected[commits-1];
      expect_equal("H3 abort: marker", {result.abort_marker, result.cause, result.seq},
                   {1'b1, CAUSE_GAP, 16'h47});
    end
    model.check_invariants();
    expect_equal("H3 abort: invariant failures", model.invariant_failures, 0);

    // Accept coupling 3, and carry the flag with the bank through two swaps
    model.reset();
    load_row_code(32'h0001_0101, x_words, z_words);
    void'(request_swap("memory-3 bank", 1));
    expect_memory3("memory-3 bank pending", 0, 1);
    push_round(1, 1, 1, '0, '0);
    expect_memory3("memory-3 bank active", 1, 0);
    load_row_code(32'h0001_0101, '{32'h8000_02A0}, '{32'h8000_00A3});
    expect_memory3("shadow written, not checked", 1, 0);
    void'(request_swap("memory-2 bank", 1));
    expect_memory3("memory-2 bank pending", 1, 0);
    push_round(2, 1, 1, '0, '0);
    expect_memory3("memory-2 bank active", 0, 1);
    model.apb_write(REG_CIRC_BASE, 32'h8000_02A0);
    model.apb_write(REG_CIRC_BASE + 16'h200, 32'h8000_00A3);
    expect_memory3("old memory-3 bank rewritten without H3", 0, 1);
    model.apb_write(REG_CIRC_BASE + 16'h4, 32'h8000_02A0);
    void'(request_swap("repeated entry in the rewritten bank", 0));
    expect_memory3("refused memory-2 bank", 0, 1);
    model.apb_write(REG_CIRC_BASE + 16'h4, 32'h0);
    void'(request_swap("rewritten bank without H3", 1));
    expect_memory3("memory-2 bank checked into the shadow", 0, 0);
    model.reset();
    expect_memory3("reset", 0, 0);

    // A refused memory-3 bank leaves the shadow flag clear
    load_row_code(32'h0001_0101, '{32'h8000_03A0, 32'h8000_03A0}, no_words);
    void'(request_swap("refused memory-3 bank", 0));
    expect_memory3("refused memory-3 bank", 0, 0);

    // Refuse coupling 3 outside the column blocks or repeated, and accept it beside coupling 2
    model.reset();
    load_row_code(32'h0001_0101, '{32'h8000_03B0}, no_words);
    void'(request_swap("H3 on a column block outside CODE_DIM", 0));
    model.reset();
    load_row_code(32'h0001_0101, '{32'h8000_03A0, 32'h8000_03A5}, no_words);
    void'(request_swap("H3 twice on one column block", 0));
    model.reset();
    load_row_code(32'h0001_0101, '{32'h8000_02A0, 32'h8000_03A5}, no_words);
    void'(request_swap("H2 and H3 on one column block", 1));

    // Refuse 49 entries on one side, 12 of them in H3
    model.reset();
    model.apb_write(REG_CODE_DIM, 32'h1005_0A05);
    for (int entry = 0; entry < 49; entry++) begin
      int row = entry % BLOCK_ROWS;
      int slot = entry / BLOCK_ROWS;
      bit [31:0] word = 32'h8000_0000 | ((entry % 4) << 8) | ((slot + 5 * (entry % 4 == 3)) % COL_BLOCKS) << 4;
      model.apb_write(REG_CIRC_BASE + 16'(4 * (row * CIRC_WINDOW_ENTRIES + slot)), word);
    end
    void'(request_swap("49 entries on side X", 0));

    // A soft round whose measurement block only H3 reaches takes its own bins when the check
    // round three younger reads it
    void'(start_soft_code(32'h8000_03A0));
    begin
      int x_bins[$];
      for (int v = 0; v < CIRC; v++) begin
        x_bins.push_back(v % SOFT_BINS);
      end
      push_soft_round(1, 1, 0, '0, '0, bin_nibbles(x_bins, 0), bin_fill(3));
    end
    push_soft_round(2, 0, 0, '0, '0, bin_fill(0), bin_fill(3));
    push_soft_round(3, 0, 0, '0, '0, bin_fill(0), bin_fill(3));
    push_round(4, 0, 0, CHECKS'(16'h00FF), '0);
    push_round(5, 0, 1, CHECKS'(16'h00FF), '0);
    model.idle_flush();
    expect_equal("H3 soft: results", model.commit_expected.size(), 5);
    expect_round("H3 soft: first round", 0, MEAS_VARS'(16'h8087), '0, '0, '0);
    expect_round("H3 soft: second round", 1, '0, '0, '0, '0);
    expect_round("H3 soft: fourth round", 3, '0, '0, CHECKS'(16'h8078), '0);
    expect_round("H3 soft: final round", 4, '0, '0, '0, '0);
  endtask

  // Check the slot-time bound of a stored table and the check's outcome
  function automatic void expect_bound(string case_dir, string name, int bound, bit exact = 1);
    int figure;
    model.reset();
    if (!load_apb({case_dir, "/", name, ".apb"})) begin
      return;
    end
    figure = model.slot_bound(!model.active_bank);
    $display("tb_model: %s: slot-time bound %0d cycles, %s bank", name, figure,
             model.has_memory3(!model.active_bank) ? "memory-3" : "memory-2");
    if (exact) begin
      expect_equal({name, ": slot-time bound"}, figure, bound);
    end else begin
      expect_equal({name, ": slot-time bound within the limit"}, figure <= bound, 1);
    end
    void'(request_swap(name, figure <= int'(SLOT_BUDGET)));
  endfunction

  // Slot-time bounds: memory-2 banks keep their figures, memory-3 banks add the barrier wait,
  // the fold hold and the capture hold
  task automatic run_bound_checks(string case_dir);
    bit [31:0] no_words[$];

    $display("tb_model: slot-time bound checks");
    expect_bound(case_dir, "largest", 306);
    expect_bound(case_dir, "slot_accepted", 320);
    expect_bound(case_dir, "slot_refused", 321);
    expect_bound(case_dir, "slot_worst", 336);
    expect_bound(case_dir, "slot_m3_accepted", 320);
    expect_bound(case_dir, "slot_m3_refused", 321);
    expect_bound(case_dir, "largest_m3", SLOT_BUDGET, 0);

    // A walk's last layer of phase B, at offset 0, ranks its couplings 3 to 0 for the barrier
    expect_bound(case_dir, "random_m3_01", 313);
    expect_bound(case_dir, "random_m3_09", 312);
    expect_bound(case_dir, "random_m3_13", 314);

    // One H3 entry on X row 0: a walk of 16 cycles each phase, and the new round's X bank
    // held for 13 - 1 cycles after the one entry read before offset 0
    model.reset();
    load_row_code(32'h0001_0101, '{32'h8000_0300}, no_words);
    expect_equal("X row 0 in H3: slot-time bound", model.slot_bound(!model.active_bank), 44);

    // Z row 0 one H0 entry, Z row 4 one H3 entry: processor 3 walks 19 cycles in phase A,
    // and its first layer of one entry waits 25 - 1 - 6 cycles for the fold, with no slack.
    // The other walks take 28 cycles. With H2 in place of H3 both phases take 28.
    model.reset();
    model.apb_write(REG_CODE_DIM, 32'h1005_0A05);
    model.apb_write(REG_CIRC_BASE + 16'h200, 32'h8000_0000);
    model.apb_write(REG_CIRC_BASE + 16'h200 + 16'(4 * 4 * CIRC_WINDOW_ENTRIES), 32'h8000_03E0);
    expect_equal("Z rows 0 and 4: slot-time bound", model.slot_bound(!model.active_bank), 65);
    model.apb_write(REG_CIRC_BASE + 16'h200 + 16'(4 * 4 * CIRC_WINDOW_ENTRIES), 32'h8000_02E0);
    expect_equal("Z rows 0 and 4 without H3: slot-time bound", model.slot_bound(!model.active_bank), 56);

    // With the post-processor on, phase B waits for the correction folds, and its 16 cycles
    // are raised to the released correction walk's 19. The largest codes keep their figures.
    model.reset();
    load_row_code(32'h0001_0101, '{32'h8000_0300}, no_words);
    model.apb_write(REG_POST_CFG, 32'h1008_0401);
    expect_equal("X row 0 in H3 with the post-processor: slot-time bound", model.slot_bound(!model.active_bank),
                 POST_D_LIMIT + POST_RELEASE_SHIFT_CYCLES);
    model.apb_write(REG_POST_CFG, 32'h1008_0400);
    expect_equal("X row 0 in H3 with the post-processor off: slot-time bound", model.slot_bound(!model.active_bank),
                 44);
    expect_bound(case_dir, "largest_post", 306);
    expect_bound(case_dir, "largest_m3_post", SLOT_BUDGET, 0);
  endtask

  // Load a random memory-3 code of two to six entries a row, the first of each row in H3,
  // and swap it in
  function automatic bit start_random_memory3(int unsigned seed);
    bit [31:0] word;
    void'($urandom(seed));
    model.reset();
    model.apb_write(REG_CODE_DIM, 32'h1005_0A05);
    model.apb_write(REG_NORM, 32'd6);
    model.apb_write(REG_PRIOR_CLASS, 32'h2AA0_0000);
    model.apb_write(REG_PRIOR_X, 32'h0D0D_0B09);
    model.apb_write(REG_PRIOR_Z, 32'h0D0D_0B09);
    model.apb_write(REG_STRENGTH_LO, 32'h2222_2222);
    model.apb_write(REG_STRENGTH_HI, 32'h2222_2222);
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int row = 0; row < BLOCK_ROWS; row++) begin
        bit used[NUM_MATRICES][COL_BLOCKS];
        int count = 2 + $urandom_range(4);
        for (int k = 0; k < NUM_MATRICES; k++) begin
          for (int c = 0; c < COL_BLOCKS; c++) begin
            used[k][c] = 0;
          end
        end
        for (int entry = 0; entry < count; entry++) begin
          int k;
          int c;
          do begin
            k = (entry == 0) ? 3 : $urandom_range(3);
            c = $urandom_range(COL_BLOCKS - 1);
          end while (used[k][c]);
          used[k][c] = 1;
          word = 32'h8000_0000 | (k << 8) | (c << 4) | $urandom_range(CIRC - 1);
          model.apb_write(REG_CIRC_BASE + 16'(4 * ((side * CIRC_WINDOW_ROWS + row) * CIRC_WINDOW_ENTRIES +
                                                   entry)), word);
        end
      end
      for (int obs = 0; obs < NUM_OBS; obs++) begin
        for (int part = 0; part < 5; part++) begin
          model.apb_write(REG_OBS_BASE + 16'(4 * ((side * 16 + obs) * OBS_WORDS_PER_ROW + part)),
                          $urandom());
        end
      end
    end
    return request_swap("random memory-3 code", 1);
  endfunction

  // Random memory-3 streams: the residual equation over H0 to H3 holds for every committed
  // round, and idle input between experiments changes nothing
  task automatic run_memory3_random(int unsigned seed, int unsigned rounds);
    bit [CHECKS-1:0] raw[NUM_SIDES];
    bit [CHECKS-1:0] x_rounds[$];
    bit [CHECKS-1:0] z_rounds[$];
    bit first_flags[$];
    bit final_flags[$];
    int seqs[$];
    cq_commit_t first_pass[$];
    int seq;
    int length;

    $display("tb_model: random memory-3 code, seed %0d", seed);
    if (!start_random_memory3(seed)) begin
      return;
    end

    // Draw experiments of 1 to 20 rounds with three syndrome flips a side and an occasional gap
    seq = $urandom_range(16'hFFFF);
    while (x_rounds.size() < rounds) begin
      length = 1 + $urandom_range(19);
      for (int side = 0; side < NUM_SIDES; side++) begin
        raw[side] = '0;
      end
      for (int round = 0; round < length; round++) begin
        for (int side = 0; side < NUM_SIDES; side++) begin
          for (int flip = 0; flip < 3; flip++) begin
            int check = $urandom_range(CHECKS - 1);
            raw[side][check] ^= 1'b1;
          end
        end
        seq = (round > 0 && $urandom_range(40) == 0) ? seq + 2 : seq + 1;
        x_rounds.push_back(raw[SIDE_X]);
        z_rounds.push_back(raw[SIDE_Z]);
        first_flags.push_back(round == 0);
        final_flags.push_back(round == length - 1);
        seqs.push_back(seq);
      end
    end

    // Send the stream back to back
    foreach (x_rounds[index]) begin
      push_round(seqs[index], first_flags[index], final_flags[index], x_rounds[index], z_rounds[index]);
    end
    model.idle_flush();
    $display("tb_model: random memory-3 code: %0d rounds sent, %0d committed, %0d ended, %0d aborted",
             x_rounds.size(), model.rounds_committed, model.experiments_ended, model.experiments_aborted);
    model.check_invariants();
    expect_equal("random memory-3 code: invariant failures", model.invariant_failures, 0);
    expect_equal("random memory-3 code: rounds committed", model.rounds_committed > rounds / 2, 1);
    check_records("random memory-3 code");
    first_pass = model.commit_expected;

    // Send it again with idle input after every final round
    void'(start_random_memory3(seed));
    model.apb_write(REG_CTRL, 32'h3);
    foreach (x_rounds[index]) begin
      push_round(seqs[index], first_flags[index], final_flags[index], x_rounds[index], z_rounds[index]);
      if (final_flags[index]) begin
        model.idle_flush();
      end
    end
    model.idle_flush();
    checks++;
    if (model.commit_expected != first_pass) begin
      fail("random memory-3 code: idle input between experiments changes the results");
    end
    check_records("random memory-3 code with fault records");
  endtask

  // Post-processor

  // Load X and Z rows 0 and 1 of a hand code with the post-processor on at thresholds 4, 8
  // and 16, and make it active through one empty experiment
  function automatic bit start_post_code(string label, bit [31:0] dim, bit [31:0] row0[$], bit [31:0] row1[$]);
    model.reset();
    load_settings(dim);
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int entry = 0; entry < LAYER_MAX; entry++) begin
        bit [15:0] base = REG_CIRC_BASE + 16'(4 * side * CIRC_WINDOW_ROWS * CIRC_WINDOW_ENTRIES);
        model.apb_write(base + 16'(4 * entry), (entry < row0.size()) ? row0[entry] : '0);
        model.apb_write(base + 16'(4 * (CIRC_WINDOW_ENTRIES + entry)), (entry < row1.size()) ? row1[entry] : '0);
      end
    end
    model.apb_write(REG_POST_CFG, 32'h1008_0401);
    if (!request_swap(label, 1)) begin
      return 0;
    end
    push_round(1, 1, 1, '0, '0);
    model.idle_flush();
    return model.tab_post.enable;
  endfunction

  // Set a hand round at position 11 with rounds at 8 to 10 behind it, every block read, no
  // syndrome and every posterior at 30 (level 3, no fault)
  function automatic void set_post_round(bit final_round);
    set_oldest_positions(4'b0000, 4'b0000, 4'b0000);
    model.pos_final[WINDOW-1] = final_round;
    for (int position = WINDOW - 4; position < WINDOW; position++) begin
      model.pos_exp[position] = 16'h0042;
      model.pos_seq[position] = 16'(position);
    end
    model.arrival_count = WINDOW - 1;
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int slot = 0; slot < WINDOW; slot++) begin
        model.syndrome[side][slot] = '0;
        for (int c = 0; c < COL_BLOCKS; c++) begin
          model.block_state[side][slot][c] = 1;
        end
        for (int v = 0; v < VARS; v++) begin
          model.post[side][slot][v] = 30;
        end
      end
    end
    model.commit_expected.delete();
    model.ff_expected.delete();
    model.record_expected.delete();
  endfunction

  // Commit the hand round and compare one side's faults, residual and flags
  function automatic void expect_post(string label, int side, bit [VARS-1:0] faults, bit [CHECKS-1:0] residual,
                                      bit post_processed, bit unsolved);
    cq_commit_t result;
    model.commit_oldest();
    expect_equal({label, ": results"}, model.commit_expected.size(), 1);
    if (model.commit_expected.size() != 1) begin
      return;
    end
    result = model.commit_expected[0];
    expect_wide({label, ": faults"}, result.faults[side], faults);
    expect_wide({label, ": residual"}, result.residual[side], residual);
    expect_equal({label, ": post-processed and unsolved"},
                 {result.post_processed[side], result.unsolved[side]}, {post_processed, unsolved});
    expect_equal({label, ": round record flags"},
                 {model.record_expected[0].header.unsolved, model.record_expected[0].header.post_processed},
                 {result.unsolved, result.post_processed});
  endfunction

  function automatic bit [VARS-1:0] var_set(int members[$]);
    bit [VARS-1:0] value = '0;
    foreach (members[index]) begin
      value[members[index]] = 1'b1;
    end
    return value;
  endfunction

  // Directed checks of the post-processor rule on hand-set rounds. Levels at thresholds 4, 8
  // and 16: |P| of 2 is level 0, 5 and 6 level 1, 9 and 10 level 2, 20 and 30 level 3.
  task automatic run_post_checks();
    bit known;
    bit [31:0] value;
    bit [31:0] no_words[$];
    bit [31:0] pair_row[$];
    int lanes[$];
    cq_round_entry_t marker;

    $display("tb_model: post-processor checks");

    // Read back POST_CFG in the shadow bank, swap it in, and keep it off STATUS until then
    model.reset();
    value = model.apb_read_expect(REG_POST_CFG, known);
    expect_equal("POST_CFG after reset", {known, value}, {1'b1, 32'h0});
    model.apb_write(REG_POST_CFG, 32'hFFFF_FFFF);
    value = model.apb_read_expect(REG_POST_CFG, known);
    expect_equal("POST_CFG field mask", {known, value}, {1'b1, 32'h3F3F_3F01});
    model.apb_write(REG_POST_CFG, 32'h1008_0401);
    value = model.apb_read_expect(REG_STATUS, known);
    expect_equal("STATUS post-processor bit before the swap", value[7], 0);
    load_row_code(32'h0001_0201, '{32'h8000_0000}, '{32'h8000_0000});
    void'(request_swap("post-processor bank", 1));
    model.apb_write(REG_POST_CFG, 32'h0000_0000);
    value = model.apb_read_expect(REG_POST_CFG, known);
    expect_equal("POST_CFG write dropped while a swap waits", value, 32'h1008_0401);
    push_round(1, 1, 1, '0, '0);
    model.idle_flush();
    value = model.apb_read_expect(REG_STATUS, known);
    expect_equal("STATUS post-processor bit after the swap", {model.known_bits[7], value[7]}, 2'b11);
    value = model.apb_read_expect(REG_POST_CFG, known);
    expect_equal("POST_CFG of the old active bank after the swap", value, 32'h0);
    expect_equal("active thresholds", {model.tab_post.threshold[2], model.tab_post.threshold[1],
                                       model.tab_post.threshold[0]}, {6'd16, 6'd8, 6'd4});

    // One row, data block 0 and measurement block 10 unshifted: variables t and 160 + t
    // each reach check t alone
    pair_row = '{32'h8000_0000, 32'h8000_00A0};
    if (!start_post_code("single checks", 32'h0001_0201, pair_row, no_words)) begin
      fail("single checks: post-processor bank not active");
      return;
    end

    // A single detector solved by the data variable of the lower level
    set_post_round(0);
    model.syndrome[SIDE_X][WINDOW-1] = CHECKS'(1) << 3;
    model.post[SIDE_X][WINDOW-1][3] = 2;
    model.post[SIDE_X][WINDOW-1][DATA_VARS+3] = 10;
    expect_post("data variable", SIDE_X, var_set('{3}), '0, 1, 0);
    expect_equal("data variable: side Z untouched",
                 {model.commit_expected[0].post_processed[SIDE_Z], model.commit_expected[0].unsolved[SIDE_Z]}, 0);
    expect_equal("data variable: correction owed", model.correction_owed, 1);

    // The same detector solved by the measurement variable of the lower level
    set_post_round(0);
    model.syndrome[SIDE_X][WINDOW-1] = CHECKS'(1) << 3;
    model.post[SIDE_X][WINDOW-1][3] = 20;
    model.post[SIDE_X][WINDOW-1][DATA_VARS+3] = 5;
    expect_post("measurement variable", SIDE_X, var_set('{DATA_VARS + 3}), '0, 1, 0);

    // Equal levels go by index, and a correction can take back a committed fault
    set_post_round(0);
    model.syndrome[SIDE_X][WINDOW-1] = CHECKS'(1) << 3;
    model.post[SIDE_X][WINDOW-1][3] = 6;
    model.post[SIDE_X][WINDOW-1][DATA_VARS+3] = 5;
    expect_post("equal levels", SIDE_X, var_set('{3}), '0, 1, 0);
    set_post_round(0);
    model.post[SIDE_Z][WINDOW-1][3] = -2;
    model.post[SIDE_Z][WINDOW-1][DATA_VARS+3] = 2;
    expect_post("committed fault taken back", SIDE_Z, '0, '0, 1, 0);

    // A zero residual leaves the round alone
    set_post_round(0);
    model.syndrome[SIDE_X][WINDOW-1] = CHECKS'(1) << 3;
    model.post[SIDE_X][WINDOW-1][3] = -20;
    expect_post("zero residual", SIDE_X, var_set('{3}), '0, 0, 0);
    expect_equal("zero residual: no correction owed", model.correction_owed, 0);

    // Two rows: data variable v also reaches check 16 + (v - 1) mod 16, and measurement
    // variable 176 + t check 16 + t. A final round has no measurement candidates, so check 3
    // stays unsolved. Otherwise variable 3 joins the basis first, and variable 163 then
    // solves it alone.
    if (!start_post_code("two rows", 32'h0002_0202, pair_row, '{32'h8000_0001, 32'h8000_00B0})) begin
      fail("two rows: post-processor bank not active");
      return;
    end
    set_post_round(1);
    model.syndrome[SIDE_X][WINDOW-1] = CHECKS'(1) << 3;
    model.post[SIDE_X][WINDOW-1][3] = 2;
    model.post[SIDE_X][WINDOW-1][DATA_VARS+3] = 2;
    expect_post("final round unsolved", SIDE_X, '0, CHECKS'(1) << 3, 1, 1);
    expect_equal("final round unsolved: no correction owed", model.correction_owed, 0);
    set_post_round(0);
    model.syndrome[SIDE_X][WINDOW-1] = CHECKS'(1) << 3;
    model.post[SIDE_X][WINDOW-1][3] = 2;
    expect_post("combination through the basis", SIDE_X, var_set('{DATA_VARS + 3}), '0, 1, 0);

    // Data blocks 0 and 1 with shifts 0 and 1: variables t and 16 + (t + 1) mod 16 reach
    // check t alone. Residual checks 3 and 5, taken in the order 3, 20, 22, 5: variable 20
    // depends on variable 3 and is skipped, and 22 then solves.
    if (!start_post_code("dependent", 32'h0001_0201, '{32'h8000_0000, 32'h8000_0011}, no_words)) begin
      fail("dependent: post-processor bank not active");
      return;
    end
    set_post_round(0);
    model.syndrome[SIDE_X][WINDOW-1] = CHECKS'(16'h0028);
    model.post[SIDE_X][WINDOW-1][3] = 1;
    model.post[SIDE_X][WINDOW-1][20] = 2;
    model.post[SIDE_X][WINDOW-1][22] = 9;
    model.post[SIDE_X][WINDOW-1][5] = 20;
    expect_post("dependent candidate skipped", SIDE_X, var_set('{3, 22}), '0, 1, 0);

    // Data blocks 0 to 3 in row 0 unshifted and in row 1 shifted by 1, and measurement block
    // 10 in row 0: the data variables of lane v share the column {v, 16 + (v - 1) mod 16}, so
    // checks 0 to 7 need the eight measurement variables 160 to 167. With 24 data candidates
    // at level 0 the last of those is candidate 32 and solves, and with 25 it is candidate 33
    // and the side stays unsolved.
    if (!start_post_code("limit", 32'h0002_0402,
                         '{32'h8000_0000, 32'h8000_0010, 32'h8000_0020, 32'h8000_0030, 32'h8000_00A0},
                         '{32'h8000_0001, 32'h8000_0011, 32'h8000_0021, 32'h8000_0031})) begin
      fail("limit: post-processor bank not active");
      return;
    end
    for (int lane = 0; lane < 8; lane++) begin
      lanes.push_back(DATA_VARS + lane);
    end
    for (int extra = 0; extra < 2; extra++) begin
      set_post_round(0);
      model.syndrome[SIDE_Z][WINDOW-1] = CHECKS'(8'hFF);
      for (int lane = 0; lane < 8; lane++) begin
        for (int block = 0; block < 3; block++) begin
          model.post[SIDE_Z][WINDOW-1][block*CIRC+lane] = 2;
        end
        model.post[SIDE_Z][WINDOW-1][3*CIRC+lane] = 20;
        model.post[SIDE_Z][WINDOW-1][DATA_VARS+lane] = 5;
      end
      if (extra == 1) begin
        model.post[SIDE_Z][WINDOW-1][3*CIRC] = 2;
        expect_post("33rd candidate not examined", SIDE_Z, '0, CHECKS'(8'hFF), 1, 1);
      end else begin
        expect_post("32nd candidate solves", SIDE_Z, var_set(lanes), '0, 1, 0);
      end
    end
    expect_equal("limit: sides counted", {model.sides_post_processed, model.sides_unsolved}, {32'd2, 32'd1});

    // The hand fold code: a correction of variable 3 folds through H1 into check 2 and through
    // H2 into check 1, after the next shift and not at the commit
    if (!start_post_code("correction folds", 32'h0001_0201,
                         '{32'h8000_0000, 32'h8000_0101, 32'h8000_0202, 32'h8000_0315}, no_words)) begin
      fail("correction folds: post-processor bank not active");
      return;
    end
    marker = '0;
    for (int variant = 0; variant < 4; variant++) begin
      string label;
      bit [CHECKS-1:0] at_10;
      bit [CHECKS-1:0] at_9;
      set_post_round(0);
      model.syndrome[SIDE_X][WINDOW-1] = CHECKS'(1) << 3;
      model.post[SIDE_X][WINDOW-1][3] = 2;
      model.syndrome[SIDE_X][WINDOW-2] = CHECKS'(16'h8000);
      at_10 = CHECKS'(16'h8004);
      at_9 = CHECKS'(16'h0002);
      case (variant)
        0: label = "correction folds";
        1: begin
          label = "correction folds: first round at 9";
          model.pos_first[WINDOW-3] = 1;
          at_9 = '0;
        end
        2: begin
          label = "correction folds: abort at the shift";
          at_10 = CHECKS'(16'h8000);
          at_9 = '0;
        end
        default: begin
          label = "correction folds: soft clear";
          at_10 = CHECKS'(16'h8000);
          at_9 = '0;
        end
      endcase
      expect_post(label, SIDE_X, var_set('{3}), '0, 1, 0);
      expect_wide({label, ": nothing folded at the commit"},
                  {model.syndrome[SIDE_X][WINDOW-2], model.syndrome[SIDE_X][WINDOW-3]},
                  {CHECKS'(16'h8000), CHECKS'(0)});
      if (variant == 3) begin
        model.soft_clear(0);
        expect_equal({label, ": correction dropped"}, model.correction_owed, 0);
        model.syndrome[SIDE_X][WINDOW-2] = CHECKS'(16'h8000);
        set_oldest_positions(4'b0000, 4'b0000, 4'b0000);
        model.arrival_count = WINDOW - 1;
      end
      marker.abort_marker = (variant == 2);
      marker.experiment = 16'h0042;
      marker.cause = CAUSE_GAP;
      model.shift_window(marker, '0, variant == 2);
      model.fold_correction();
      expect_wide({label, ": folds after the shift"},
                  {model.syndrome[SIDE_X][WINDOW-2], model.syndrome[SIDE_X][WINDOW-3]}, {at_10, at_9});
      expect_equal({label, ": correction no longer owed"}, model.correction_owed, 0);
    end

    // Reset drops an owed correction
    set_post_round(0);
    model.syndrome[SIDE_X][WINDOW-1] = CHECKS'(1) << 3;
    model.post[SIDE_X][WINDOW-1][3] = 2;
    model.commit_oldest();
    expect_equal("reset: correction owed before", model.correction_owed, 1);
    model.reset();
    expect_equal("reset: correction dropped", {model.correction_owed, model.tab_post.enable}, 0);
  endtask

  initial begin
    string case_dir;
    string expect_dir;
    string stim_dir;
    string names[$];
    string list;
    int start;

    errors = 0;
    checks = 0;
    rounds_compared = 0;
    round_mismatches = 0;
    model = new();
    if (!$value$plusargs("cases=%s", case_dir)) begin
      case_dir = "dv/tests/cases";
    end
    if (!$value$plusargs("stim_dir=%s", stim_dir)) begin
      stim_dir = case_dir;
    end
    if (!$value$plusargs("expect=%s", expect_dir)) begin
      expect_dir = stim_dir;
    end

    // Pick the stimulus files
    if ($value$plusargs("stim=%s", list)) begin
      start = 0;
      for (int position = 0; position <= list.len(); position++) begin
        if (position == list.len() || list[position] == ",") begin
          names.push_back(list.substr(start, position - 1));
          start = position + 1;
        end
      end
    end else begin
      names = '{"small_b2b", "pheno_p", "largest_zero", "largest_p", "largest_soft", "largest_mixed",
                 "meas_shift_soft", "largest_m3_zero", "largest_m3_p", "largest_m3_soft",
                 "h3_meas_soft", "largest_post_p", "largest_post_mixed", "largest_m3_post_p"};
    end

    run_register_checks(case_dir);
    run_abort_checks(case_dir);
    run_soft_checks();
    run_memory3_checks();
    run_post_checks();
    run_bound_checks(case_dir);
    run_memory3_random(11, 300);
    run_memory3_random(12, 300);
    foreach (names[index]) begin
      $display("tb_model: case %s", names[index]);
      run_case(case_dir, stim_dir, expect_dir, names[index]);
    end

    $display("tb_model: %0d checks, %0d rounds compared with the NumPy model, %0d mismatches",
             checks, rounds_compared, round_mismatches);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("tb_model: %0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

/* verilator lint_on WIDTHEXPAND */
