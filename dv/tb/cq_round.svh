// Syndrome round and its generator

typedef enum int {
  ROUND_GOOD,
  ROUND_SHORT,
  ROUND_LONG,
  ROUND_GAP,
  ROUND_ORPHAN
} cq_round_kind_e;

class cq_round;
  int unsigned index;
  bit [SEQ_W-1:0] seq;
  bit first_round;
  bit final_round;
  bit [CHECKS-1:0] syndrome[NUM_SIDES];
  bit [CHECKS-1:0] events[NUM_SIDES];
  cq_round_kind_e kind = ROUND_GOOD;
  int unsigned beat_count = BEATS_PER_ROUND;

  // Arrival timing
  bit asap = 0;
  int unsigned idle_before = 0;
  int jitter = 0;

  // Expectations and stamps
  bit accepted = 0;
  int experiment = -1;
  cq_code_table code;
  longint present_cycle = -1;
  longint accept_cycle = -1;
  longint ff_cycle = -1;
  bit [AXIS_W-1:0] beats[$];
  bit lasts[$];

  // Form the beats of the round
  function void build();
    bit [ROUND_PAYLOAD_W-1:0] payload = '0;
    payload[SEQ_W-1:0] = seq;
    payload[16] = first_round;
    payload[17] = final_round;
    payload[HEADER_W+:CHECKS] = syndrome[SIDE_X];
    payload[HEADER_W+CHECKS+:CHECKS] = syndrome[SIDE_Z];
    beats.delete();
    lasts.delete();
    for (int i = 0; i < beat_count; i++) begin
      beats.push_back((i < BEATS_PER_ROUND) ? payload[AXIS_W*i+:AXIS_W] : {$urandom, $urandom});
      lasts.push_back(i == beat_count - 1);
    end
  endfunction

  function string describe();
    return $sformatf("round %0d seq %0d%s%s exp %0d %s", index, seq, first_round ? " first" : "",
                     final_round ? " final" : "", experiment, kind.name());
  endfunction
endclass

// Shape of one experiment, drawn once per experiment
typedef enum int {
  END_FINAL,
  END_GAP,
  END_SHORT,
  END_LONG,
  END_EARLY_FIRST,
  END_MALFORMED_FIRST,
  END_GAP_SHORT,
  END_GAP_ORPHAN
} cq_experiment_end_e;

class cq_experiment_shape;
  int unsigned shortest = 8;
  int unsigned longest = 40;
  int unsigned error_percent = 0;
  rand int unsigned length;
  rand int unsigned break_after;
  rand cq_experiment_end_e ending;

  constraint c_length {
    length inside {[shortest : longest]};
  }

  constraint c_break {
    break_after inside {[1 : longest]};
    break_after < length;
  }

  constraint c_ending {
    length < 2 -> ending == END_FINAL;
    ending dist {
      END_FINAL := 100 - error_percent,
      END_GAP := error_percent / 7,
      END_SHORT := error_percent / 7,
      END_LONG := error_percent / 7,
      END_EARLY_FIRST := error_percent / 7,
      END_MALFORMED_FIRST := error_percent / 7,
      END_GAP_SHORT := error_percent / 7,
      END_GAP_ORPHAN := error_percent - 6 * (error_percent / 7)
    };
  }
endclass

// Rounds of a scenario, with what the ingest must make of them
class cq_round_gen;
  bit [SEQ_W-1:0] next_seq = 16'h0100;
  int unsigned event_permille = 80;
  bit zero = 0;
  int unsigned jitter = 0;
  bit asap = 0;
  int experiment = -1;
  bit open = 0;
  bit [SEQ_W-1:0] last_seq;
  bit [CHECKS-1:0] previous[NUM_SIDES];
  bit aborted[int];
  int unsigned made = 0;
  cq_round out[$];

  // Forget the ingest state, as a reset does
  function void reset_state();
    experiment = -1;
    open = 0;
    aborted.delete();
  endfunction

  function bit [CHECKS-1:0] random_events();
    bit [CHECKS-1:0] value = '0;
    if (zero) return value;
    for (int i = 0; i < CHECKS; i++) value[i] = ($urandom_range(999) < event_permille);
    return value;
  endfunction

  // Add one round and classify it by the ingest rules
  function cq_round add(bit [SEQ_W-1:0] seq, bit first_round, bit final_round,
                        bit [CHECKS-1:0] syndrome_x, bit [CHECKS-1:0] syndrome_z,
                        cq_round_kind_e kind = ROUND_GOOD, int unsigned beat_count = 3);
    cq_round r = new();
    r.index = made++;
    r.seq = seq;
    r.first_round = first_round;
    r.final_round = final_round;
    r.syndrome[SIDE_X] = syndrome_x;
    r.syndrome[SIDE_Z] = syndrome_z;
    r.kind = kind;
    r.beat_count = beat_count;
    r.asap = asap;
    r.jitter = (jitter == 0) ? 0 : $signed($urandom_range(2 * jitter)) - $signed(jitter);

    // Malformed rounds abort the open experiment, and a malformed first round its own one
    if (beat_count != BEATS_PER_ROUND) begin
      if (open) aborted[experiment] = 1;
      if (first_round) begin
        experiment = (experiment + 1) % 65536;
        aborted[experiment] = 1;
      end
      open = 0;
      r.experiment = experiment;
    end else if (first_round) begin
      if (open) aborted[experiment] = 1;
      experiment = (experiment + 1) % 65536;
      open = !final_round;
      r.accepted = 1;
      r.experiment = experiment;
      previous[SIDE_X] = '0;
      previous[SIDE_Z] = '0;
    end else if (!open) begin
      r.kind = ROUND_ORPHAN;
      r.experiment = experiment;
    end else if (seq != last_seq + 1'b1) begin
      r.kind = ROUND_GAP;
      aborted[experiment] = 1;
      open = 0;
      r.experiment = experiment;
    end else begin
      r.accepted = 1;
      r.experiment = experiment;
      open = !final_round;
    end

    if (r.accepted) begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        r.events[s] = r.syndrome[s] ^ previous[s];
        previous[s] = r.syndrome[s];
      end
      last_seq = seq;
    end
    r.build();
    out.push_back(r);
    return r;
  endfunction

  // Add a round with fresh random events
  function cq_round next(bit first_round, bit final_round);
    bit [CHECKS-1:0] syndrome[NUM_SIDES];
    for (int s = 0; s < NUM_SIDES; s++) begin
      syndrome[s] = (first_round ? '0 : previous[s]) ^ random_events();
    end
    return add(next_seq++, first_round, final_round, syndrome[SIDE_X], syndrome[SIDE_Z]);
  endfunction

  // Add a whole experiment
  function void experiment_rounds(int unsigned length);
    for (int unsigned i = 0; i < length; i++) void'(next(i == 0, i == length - 1));
  endfunction

  // Add the opening rounds of an experiment without its final round
  function void open_rounds(int unsigned length);
    for (int unsigned i = 0; i < length; i++) void'(next(i == 0, 0));
  endfunction

  // Add a malformed round in the open experiment
  function cq_round error_round(cq_round_kind_e kind);
    bit [CHECKS-1:0] syndrome[NUM_SIDES];
    bit [SEQ_W-1:0] seq = next_seq;
    int unsigned beat_count = BEATS_PER_ROUND;
    for (int s = 0; s < NUM_SIDES; s++) syndrome[s] = random_events();
    case (kind)
      ROUND_GAP: seq = next_seq + 1'b1;
      ROUND_SHORT: beat_count = $urandom_range(1, 2);
      ROUND_LONG: beat_count = $urandom_range(BEATS_PER_ROUND + 4, BEATS_PER_ROUND + 1);
      default: ;
    endcase
    next_seq = seq + 1'b1;
    return add(seq, 0, 0, syndrome[SIDE_X], syndrome[SIDE_Z], kind, beat_count);
  endfunction

  // Add a short or long round that carries the first flag
  function cq_round malformed_first(cq_round_kind_e kind);
    int unsigned beat_count = (kind == ROUND_SHORT) ? $urandom_range(2, 1) : BEATS_PER_ROUND + 1;
    return add(next_seq++, 1, 0, random_events(), random_events(), kind, beat_count);
  endfunction

  // Add a round that breaks the sequence and is short as well
  function cq_round gap_and_short();
    bit [SEQ_W-1:0] seq = next_seq + 1'b1;
    next_seq = seq + 1'b1;
    return add(seq, 0, 0, random_events(), random_events(), ROUND_GAP, 2);
  endfunction

  // Read rounds from a stimulus file of "seq first final x z" lines
  function bit load_stim(string path);
    int handle;
    string line;
    bit [SEQ_W-1:0] seq;
    bit first_round, final_round;
    bit [CHECKS-1:0] syndrome_x, syndrome_z;
    int count = 0;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $display("[tb] ERROR cannot open stimulus file %s", path);
      return 0;
    end
    while (!$feof(handle)) begin
      line = "";
      void'($fgets(line, handle));
      if (line.len() < 4 || line.substr(0, 0) == "#") continue;
      if ($sscanf(line, "%h %h %h %h %h", seq, first_round, final_round, syndrome_x, syndrome_z) != 5)
        continue;
      void'(add(seq, first_round, final_round, syndrome_x, syndrome_z));
      count++;
    end
    $fclose(handle);
    $display("[tb] loaded %0d rounds from %s", count, path);
    return count > 0;
  endfunction
endclass
