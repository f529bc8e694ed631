// Decoder reference model

class cq_ref_model;

  // Block states and register slots
  localparam int StateFresh = 0;
  localparam int StateStale = 1;
  localparam int StateCurrent = 2;
  localparam int RegCodeDim = 0;
  localparam int RegNorm = 1;
  localparam int RegPriorClass = 2;
  localparam int RegPriorX = 3;
  localparam int RegPriorZ = 4;
  localparam int RegStrengthLo = 5;
  localparam int RegStrengthHi = 6;
  localparam int RegPostCfg = 7;
  localparam int ShadowRegs = 8;
  localparam int ObsWindowRows = 16;
  localparam int ObsWords = (DATA_VARS + 31) / 32;
  localparam int NumCounters = 13;
  localparam bit [31:0] CircFieldMask = 32'h8000_03FF;
  localparam bit [31:0] CodeDimMask = 32'h1F07_0F07;
  localparam bit [31:0] PriorValueMask = 32'h3F3F_3F3F;
  localparam bit [31:0] PostCfgMask = 32'h3F3F_3F01;
  localparam int SoftWindowWords = NUM_SIDES * SOFT_BINS;

  // Memory-3 slot bound: edge buffer depth, fold hold ends of sides Z and X, capture hold
  localparam bit Reduced = (NUM_PROC == 2);
  localparam int EdgeBufferWords = Reduced ? 8 : 14;
  localparam int FoldHoldZ = Reduced ? 16 : 25;
  localparam int FoldHoldX = Reduced ? 18 : 30;
  localparam int CaptureHold = Reduced ? 7 : 13;

  // Record body fields sit at the shipped offsets in every build
  localparam int BodyResidualZ = 80;
  localparam int BodyFlipsX = 160;
  localparam int BodyFlipsZ = 176;
  localparam int BodyMeasZ = 80;
  localparam int BodyFrameZ = 16;
  localparam int BodyRounds = 32;

  // Expected outputs
  cq_pkg::cq_ff_payload_t ff_expected[$];
  cq_pkg::cq_commit_t commit_expected[$];
  cq_pkg::cq_record_t record_expected[$];
  int unsigned rounds_accepted;
  int unsigned rounds_committed;
  int unsigned experiments_ended;
  int unsigned experiments_aborted;
  int unsigned sides_post_processed;
  int unsigned sides_unsolved;

  // Further figures for the testbench
  int unsigned rounds_dropped;
  int unsigned slots_run;
  int unsigned invariant_failures;
  bit [ERR_W-1:0] errors_seen;
  bit swap_pending;

  // Bits of the last apb_read_expect value that a read must match
  bit [31:0] known_bits;

  // Control register
  bit ctrl_enable;
  bit ctrl_fault_record_enable;

  // Table banks, indexed by physical bank
  bit active_bank;
  bit bank_memory3[2];
  bit [31:0] circ_word[2][NUM_SIDES][BLOCK_ROWS][LAYER_MAX];
  bit [31:0] obs_word[2][NUM_SIDES][NUM_OBS][ObsWords];
  bit [31:0] shadow_reg[2][ShadowRegs];
  bit [PRIOR_W-1:0] soft_word[2][NUM_SIDES][SOFT_BINS];
  bit [31:0] irq_enable;
  bit [31:0] ring_base_lo;
  bit [31:0] ring_base_hi;
  bit [31:0] ring_size;

  // Active tables in decoded form
  int tab_count[NUM_SIDES][BLOCK_ROWS];
  int tab_coupling[NUM_SIDES][BLOCK_ROWS][LAYER_MAX];
  int tab_block[NUM_SIDES][BLOCK_ROWS][LAYER_MAX];
  int tab_shift[NUM_SIDES][BLOCK_ROWS][LAYER_MAX];
  int tab_norm;
  int tab_prior[NUM_SIDES][COL_BLOCKS];
  int tab_strength[STRENGTH_ENTRIES];
  int tab_soft_prior[NUM_SIDES][SOFT_BINS];
  bit [DATA_VARS-1:0] tab_obs[NUM_SIDES][NUM_OBS];
  cq_post_cfg_t tab_post;

  // Ingest
  int beat_count;
  int round_beats;
  bit [AXIS_W-1:0] beat_data[BEATS_PER_SOFT_ROUND];
  bit long_drop;
  bit round_gap;
  bit experiment_open;
  bit [EXP_W-1:0] experiment_count;
  bit [SEQ_W-1:0] last_seq;
  bit [CHECKS-1:0] previous_syndrome[NUM_SIDES];
  cq_round_entry_t round_fifo[$];
  cq_round_bins_t bin_fifo[$];

  // Window flags per position
  bit pos_valid[WINDOW];
  bit pos_first[WINDOW];
  bit pos_final[WINDOW];
  bit pos_abort[WINDOW];
  bit pos_soft[WINDOW];
  cq_round_bins_t pos_bins[WINDOW];
  int pos_slot[WINDOW];
  bit [EXP_W-1:0] pos_exp[WINDOW];
  bit [SEQ_W-1:0] pos_seq[WINDOW];
  cq_cause_e pos_cause[WINDOW];
  bit flushing;
  int unsigned arrival_count;
  bit coupling_live[WINDOW][NUM_MATRICES];
  bit fold_live[NUM_MATRICES];

  // Correction of the round that retires at the next shift, folded between its phases
  bit correction_owed;
  bit [VARS-1:0] correction_faults[NUM_SIDES];

  // Store contents per side and physical slot
  int post[NUM_SIDES][WINDOW][VARS];
  int chan[NUM_SIDES][WINDOW][VARS];
  int block_state[NUM_SIDES][WINDOW][COL_BLOCKS];
  int msg_min1[NUM_SIDES][WINDOW][CHECKS];
  int msg_min2[NUM_SIDES][WINDOW][CHECKS];
  int msg_index[NUM_SIDES][WINDOW][CHECKS];
  int msg_signs[NUM_SIDES][WINDOW][CHECKS];
  bit msg_parity[NUM_SIDES][WINDOW][CHECKS];
  bit row_fresh[NUM_SIDES][WINDOW][BLOCK_ROWS];
  bit [CHECKS-1:0] syndrome[NUM_SIDES][WINDOW];

  // Layer scratch
  bit entry_live[LAYER_MAX];
  int edge_v2c[LAYER_MAX][CIRC];
  int node_min1[CIRC];
  int node_min2[CIRC];
  int node_index[CIRC];
  int node_signs[CIRC];
  bit node_parity[CIRC];

  // Frame state of the experiment being committed
  bit frame_open;
  bit [EXP_W-1:0] frame_exp;
  bit [NUM_OBS-1:0] frame[NUM_SIDES];
  int unsigned frame_rounds;

  // Invariant bookkeeping
  cq_round_entry_t pending_rounds[$];
  bit aborted_exp[bit [EXP_W-1:0]];
  bit failed_exp[bit [EXP_W-1:0]];
  bit ended_exp[bit [EXP_W-1:0]];
  bit [VARS-1:0] older_faults[NUM_SIDES][COUPLING];

  function new();
    reset();
  endfunction

  // Reset everything
  function void reset();
    ff_expected.delete();
    commit_expected.delete();
    record_expected.delete();
    round_fifo.delete();
    pending_rounds.delete();
    aborted_exp.delete();
    failed_exp.delete();
    ended_exp.delete();
    rounds_accepted = 0;
    rounds_committed = 0;
    experiments_ended = 0;
    experiments_aborted = 0;
    sides_post_processed = 0;
    sides_unsolved = 0;
    rounds_dropped = 0;
    slots_run = 0;
    invariant_failures = 0;
    errors_seen = '0;
    swap_pending = 0;
    ctrl_enable = 0;
    ctrl_fault_record_enable = 0;
    irq_enable = '0;
    ring_base_lo = '0;
    ring_base_hi = '0;
    ring_size = '0;

    // Clear both table banks
    active_bank = 0;
    for (int bank = 0; bank < 2; bank++) begin
      bank_memory3[bank] = 0;
      for (int side = 0; side < NUM_SIDES; side++) begin
        for (int row = 0; row < BLOCK_ROWS; row++) begin
          for (int entry = 0; entry < LAYER_MAX; entry++) begin
            circ_word[bank][side][row][entry] = '0;
          end
        end
        for (int obs = 0; obs < NUM_OBS; obs++) begin
          for (int word = 0; word < ObsWords; word++) begin
            obs_word[bank][side][obs][word] = '0;
          end
        end
      end
      for (int index = 0; index < ShadowRegs; index++) begin
        shadow_reg[bank][index] = '0;
      end
      for (int side = 0; side < NUM_SIDES; side++) begin
        for (int bin = 0; bin < SOFT_BINS; bin++) begin
          soft_word[bank][side][bin] = '0;
        end
      end
      shadow_reg[bank][RegNorm] = 32'd8;
    end
    decode_active();

    clear_chain();
    arrival_count = 0;
    experiment_count = '1;
    frame_open = 0;
    frame_exp = '0;
    frame_rounds = 0;
    for (int side = 0; side < NUM_SIDES; side++) begin
      frame[side] = '0;
    end

    // Start the store from a known state
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int slot = 0; slot < WINDOW; slot++) begin
        syndrome[side][slot] = '0;
        for (int v = 0; v < VARS; v++) begin
          post[side][slot][v] = 0;
          chan[side][slot][v] = 0;
        end
        for (int c = 0; c < COL_BLOCKS; c++) begin
          block_state[side][slot][c] = StateFresh;
        end
        for (int check = 0; check < CHECKS; check++) begin
          msg_min1[side][slot][check]   = 0;
          msg_min2[side][slot][check]   = 0;
          msg_index[side][slot][check]  = 0;
          msg_signs[side][slot][check]  = 0;
          msg_parity[side][slot][check] = 0;
        end
        for (int row = 0; row < BLOCK_ROWS; row++) begin
          row_fresh[side][slot][row] = 1;
        end
      end
    end
  endfunction

  // Empty the window and the ingest
  function void clear_chain();
    beat_count = 0;
    round_beats = BEATS_PER_ROUND;
    long_drop = 0;
    round_gap = 0;
    experiment_open = 0;
    last_seq = '0;
    round_fifo.delete();
    bin_fifo.delete();
    pending_rounds.delete();
    for (int side = 0; side < NUM_SIDES; side++) begin
      previous_syndrome[side] = '0;
    end
    for (int position = 0; position < WINDOW; position++) begin
      pos_valid[position] = 0;
      pos_first[position] = 0;
      pos_final[position] = 0;
      pos_abort[position] = 0;
      pos_soft[position]  = 0;
      pos_bins[position]  = '0;
      pos_slot[position]  = 0;
      pos_exp[position]   = '0;
      pos_seq[position]   = '0;
      pos_cause[position] = CAUSE_NONE;
    end
    flushing   = 0;
    frame_open = 0;
    correction_owed = 0;
    for (int side = 0; side < NUM_SIDES; side++) begin
      correction_faults[side] = '0;
    end
  endfunction

  // Soft clear: forget the open experiment, its window and every output the block has not
  // given yet, apart from the feed-forward transfers still presented. Tables, registers and
  // the experiment counter stay. Counters go back by the commits that never happened.
  function void soft_clear(int unsigned ff_kept);
    foreach (commit_expected[i]) begin
      if (commit_expected[i].abort_marker) begin
        experiments_aborted--;
      end else begin
        rounds_committed--;
        sides_post_processed -= $countones(commit_expected[i].post_processed);
        sides_unsolved -= $countones(commit_expected[i].unsolved);
        if (commit_expected[i].final_round) begin
          experiments_ended--;
        end
      end
    end
    commit_expected.delete();
    while (ff_expected.size() > ff_kept) begin
      void'(ff_expected.pop_back());
    end
    record_expected.delete();
    clear_chain();
  endfunction

  // Registers

  function void apb_write(bit [15:0] addr, bit [31:0] data);
    bit shadow = !active_bank;
    bit table_access = 0;
    int reg_index = -1;
    int side;
    int row;
    int index;

    addr[1:0] = 2'b00;
    case (addr)
      REG_CTRL: begin
        bit starting = data[0] && !ctrl_enable;
        ctrl_enable = data[0];
        ctrl_fault_record_enable = data[1];

        // A head let in by the same write enters before the table check can end. Entries
        // behind it race with the check, so tests keep one entry queued for this case.
        if (data[2] && starting && !swap_pending) begin
          drain_fifo(1);
        end
        if (data[2]) begin
          request_swap();
        end

        // The testbench applies the soft clear through soft_clear() when the block ends it
        drain_fifo();
        return;
      end
      REG_ERR_STATUS, REG_IRQ_STATUS: return;
      REG_IRQ_ENABLE: begin
        irq_enable = data & 32'h3;
        return;
      end
      REG_RING_BASE_LO: begin
        ring_base_lo = data & 32'hFFFF_FFE0;
        return;
      end
      REG_RING_BASE_HI: begin
        ring_base_hi = data & 32'hFF;
        return;
      end
      REG_RING_SIZE: begin
        ring_size = data & 32'h1F;
        return;
      end
      REG_CODE_DIM: reg_index = RegCodeDim;
      REG_NORM: reg_index = RegNorm;
      REG_PRIOR_CLASS: reg_index = RegPriorClass;
      REG_PRIOR_X: reg_index = RegPriorX;
      REG_PRIOR_Z: reg_index = RegPriorZ;
      REG_STRENGTH_LO: reg_index = RegStrengthLo;
      REG_STRENGTH_HI: reg_index = RegStrengthHi;
      REG_POST_CFG: reg_index = RegPostCfg;
      default: ;
    endcase

    // Drop table writes while a swap waits
    table_access = (reg_index >= 0) || (addr >= REG_CIRC_BASE && addr < 16'h1000);
    if (!table_access || swap_pending) begin
      return;
    end

    if (reg_index >= 0) begin
      shadow_reg[shadow][reg_index] = data & shadow_reg_mask(reg_index);
    end else if (addr >= REG_SOFT_BASE) begin
      if (soft_entry(addr, side, index)) soft_word[shadow][side][index] = data[PRIOR_W-1:0];
    end else if (addr < REG_OBS_BASE) begin
      if (circ_entry(addr, side, row, index)) begin
        circ_word[shadow][side][row][index] = data & CircFieldMask;
      end
    end else begin
      if (obs_entry(addr, side, row, index)) obs_word[shadow][side][row][index] = data;
    end
  endfunction

  // Locate a word of the circulant, soft prior and observable windows
  function bit circ_entry(bit [15:0] addr, output int side, output int row, output int entry);
    int word = (int'(addr) - int'(REG_CIRC_BASE)) >> 2;
    entry = word % CIRC_WINDOW_ENTRIES;
    row = (word / CIRC_WINDOW_ENTRIES) % CIRC_WINDOW_ROWS;
    side = word / (CIRC_WINDOW_ENTRIES * CIRC_WINDOW_ROWS);
    return side < NUM_SIDES && row < BLOCK_ROWS && entry < LAYER_MAX;
  endfunction

  function bit soft_entry(bit [15:0] addr, output int side, output int bin);
    int word = (int'(addr) - int'(REG_SOFT_BASE)) >> 2;
    side = word / SOFT_BINS;
    bin = word % SOFT_BINS;
    return word < SoftWindowWords;
  endfunction

  function bit obs_entry(bit [15:0] addr, output int side, output int obs, output int part);
    int word = (int'(addr) - int'(REG_OBS_BASE)) >> 2;
    part = word % OBS_WORDS_PER_ROW;
    obs = (word / OBS_WORDS_PER_ROW) % ObsWindowRows;
    side = word / (OBS_WORDS_PER_ROW * ObsWindowRows);
    return side < NUM_SIDES && obs < NUM_OBS && part < ObsWords;
  endfunction

  function bit [31:0] shadow_reg_mask(int reg_index);
    case (reg_index)
      RegCodeDim: return CodeDimMask;
      RegNorm: return 32'hF;
      RegPriorClass: return (32'h1 << (2 * COL_BLOCKS)) - 1;
      RegPriorX, RegPriorZ: return PriorValueMask;
      RegPostCfg: return PostCfgMask;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  // Expected read data. known says that every bit holds, known_bits which bits hold.
  function bit [31:0] apb_read_expect(bit [15:0] addr, output bit known);
    bit shadow = !active_bank;
    int side;
    int row;
    int index;
    known = 1;
    known_bits = '1;
    addr[1:0] = 2'b00;

    case (addr)
      REG_ID: return CQ_ID_VALUE;
      REG_FEATURES: return features_value();

      // The low STATUS bits follow the hardware's timing. The memory-3 bits and the active
      // post-processor enable hold whenever the same read shows neither a pending swap nor a
      // busy check, and the reserved bits 31 to 8 always read 0.
      REG_STATUS: begin
        known = 0;
        known_bits = {24'hFF_FFFF, 8'b1110_0000};
        return {24'd0, tab_post.enable, bank_memory3[shadow], bank_memory3[active_bank], 5'd0};
      end
      REG_CTRL: return {30'd0, ctrl_fault_record_enable, ctrl_enable};
      REG_IRQ_ENABLE: return irq_enable;
      REG_RING_BASE_LO: return ring_base_lo;
      REG_RING_BASE_HI: return ring_base_hi;
      REG_RING_SIZE: return ring_size;
      REG_ERR_STATUS, REG_IRQ_STATUS, REG_RING_HEAD, REG_RING_TAIL: begin
        known = 0;
        known_bits = '0;
        return '0;
      end
      REG_CODE_DIM: return shadow_reg[shadow][RegCodeDim];
      REG_NORM: return shadow_reg[shadow][RegNorm];
      REG_PRIOR_CLASS: return shadow_reg[shadow][RegPriorClass];
      REG_PRIOR_X: return shadow_reg[shadow][RegPriorX];
      REG_PRIOR_Z: return shadow_reg[shadow][RegPriorZ];
      REG_STRENGTH_LO: return shadow_reg[shadow][RegStrengthLo];
      REG_STRENGTH_HI: return shadow_reg[shadow][RegStrengthHi];
      REG_POST_CFG: return shadow_reg[shadow][RegPostCfg];
      default: ;
    endcase

    // Counters follow the hardware's timing
    if (addr >= REG_COUNTER_BASE && int'(addr) < int'(REG_COUNTER_BASE) + 4 * NumCounters) begin
      known = 0;
      known_bits = '0;
      return '0;
    end

    if (addr >= REG_CIRC_BASE && addr < REG_OBS_BASE) begin
      if (circ_entry(addr, side, row, index)) return circ_word[shadow][side][row][index];
      return '0;
    end

    if (addr >= REG_SOFT_BASE) begin
      if (soft_entry(addr, side, index)) return 32'(soft_word[shadow][side][index]);
      return '0;
    end

    if (addr >= REG_OBS_BASE) begin
      if (obs_entry(addr, side, row, index)) return obs_word[shadow][side][row][index];
      return '0;
    end

    // Unmapped addresses read zero
    return '0;
  endfunction

  function bit [31:0] features_value();
    bit [31:0] value = '0;
    value[FEATURE_SOFT] = 1;
    value[FEATURE_MEM3] = 1;
    value[FEATURE_POST] = 1;
    value[FEATURE_COUPLING_LSB+:4] = 4'(COUPLING);
    return value;
  endfunction

  // Tables

  // Validate the shadow bank and arm the swap. Only a passing check records whether the bank
  // holds H3.
  function void request_swap();
    if (swap_pending) begin
      return;
    end
    if (shadow_valid()) begin
      bank_memory3[!active_bank] = has_memory3(!active_bank);
      swap_pending = 1;
    end else begin
      errors_seen[ERR_TABLE_REFUSED] = 1;
    end
  endfunction

  function bit shadow_valid();
    bit shadow = !active_bank;
    bit [31:0] dim = shadow_reg[shadow][RegCodeDim];
    int data_blocks = int'(dim[11:8]);
    int meas_blocks = int'(dim[18:16]);

    for (int side = 0; side < NUM_SIDES; side++) begin
      int side_total = 0;
      for (int row = 0; row < BLOCK_ROWS; row++) begin
        bit seen_invalid = 0;
        int count = 0;
        for (int entry = 0; entry < LAYER_MAX; entry++) begin
          bit [31:0] word = circ_word[shadow][side][row][entry];
          int coupling = int'(word[9:8]);
          int block = int'(word[7:4]);
          if (!word[31]) begin
            seen_invalid = 1;
            continue;
          end
          if (seen_invalid || coupling > COUPLING || block >= COL_BLOCKS) begin
            return 0;
          end
          if (block < DATA_BLOCKS ? block >= data_blocks : block - DATA_BLOCKS >= meas_blocks) begin
            return 0;
          end

          // Refuse a repeated matrix and column block in one layer
          for (int other = 0; other < entry; other++) begin
            bit [31:0] earlier = circ_word[shadow][side][row][other];
            if (earlier[9:8] == word[9:8] && earlier[7:4] == word[7:4]) begin
              return 0;
            end
          end
          count++;
        end
        side_total += count;
      end
      if (side_total > SIDE_CIRC_MAX) begin
        return 0;
      end
    end
    return slot_bound(shadow) <= FLUSH_INTERVAL;
  endfunction

  function bit has_memory3(bit bank);
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int row = 0; row < BLOCK_ROWS; row++) begin
        for (int entry = 0; entry < LAYER_MAX; entry++) begin
          if (entry_valid(bank, side, row, entry) && entry_coupling(bank, side, row, entry) == 3) begin
            return 1;
          end
        end
      end
    end
    return 0;
  endfunction

  // Slot-time bound of a bank (Table swap, Slot-time bound)
  function int slot_bound(bit bank);
    int figure[2][NUM_SIDES][2];
    int backlog[2][NUM_SIDES][2];
    int largest[2] = '{0, 0};
    int phase_b_hold = 0;
    bit memory3 = has_memory3(bank);

    // Walk every side and phase over every entry and over the oldest processor's
    for (int phase = 0; phase < 2; phase++) begin
      for (int side = 0; side < NUM_SIDES; side++) begin
        for (int oldest = 0; oldest < 2; oldest++) begin
          figure[phase][side][oldest] = walk_figure(bank, side, cq_phase_e'(phase), 1'(oldest),
                                                    backlog[phase][side][oldest]);
        end
      end
    end

    // Add the barrier wait or the hold of a memory-3 bank, whichever is larger, because issue
    // is in order. A phase B hold is a floor under phase A rather than a part of phase B.
    for (int phase = 0; phase < 2; phase++) begin
      for (int side = 0; side < NUM_SIDES; side++) begin
        for (int oldest = 0; oldest < 2; oldest++) begin
          int count = figure[phase][side][oldest];
          if (memory3) begin
            int hold = walk_hold(bank, side, cq_phase_e'(phase), 1'(oldest));
            int barrier = barrier_wait(bank, side, cq_phase_e'(phase), 1'(oldest), backlog);
            if (cq_phase_e'(phase) == PHASE_A) begin
              count += (hold > barrier) ? hold : barrier;
            end else begin
              count += barrier;
            end
            if (cq_phase_e'(phase) == PHASE_B && hold > phase_b_hold) begin
              phase_b_hold = hold;
            end
          end
          if (count > largest[phase]) largest[phase] = count;
        end
      end
    end
    if (phase_b_hold > largest[0]) largest[0] = phase_b_hold;

    // Hold phase B for the correction folds of a bank that enables the post-processor. In the
    // reduced build the release also waits for the phase-A finishes and the correction walk.
    // Phase B is charged at least the released correction walk, which the next shift waits for.
    if (shadow_reg[bank][RegPostCfg][0]) begin
      int floor = largest[0] + (Reduced ? int'(PROC_DRAIN_LIMIT + POST_D_WALK_CYCLES) : 0);
      int phase_b = largest[1];
      if (int'(POST_D_LIMIT) > floor) floor = int'(POST_D_LIMIT);
      if (int'(POST_RELEASE_SHIFT_CYCLES) > phase_b) phase_b = int'(POST_RELEASE_SHIFT_CYCLES);
      return floor + phase_b;
    end
    return largest[0] + largest[1];
  endfunction

  // Counted layers of a walk in walk order, as walk positions and entry masks
  function void walk_layers(bit bank, int side, cq_phase_e phase, bit oldest, output int position_of[$],
                            output bit [LAYER_MAX-1:0] counted[$]);
    position_of.delete();
    counted.delete();
    for (int position = 0; position < BLOCK_ROWS * SPAN; position++) begin
      int row = position / SPAN;
      int offset = span_offset(phase, position % SPAN);
      bit [LAYER_MAX-1:0] mask;
      for (int entry = 0; entry < LAYER_MAX; entry++) begin
        mask[entry] = entry_valid(bank, side, row, entry) &&
            (!oldest || offset + entry_coupling(bank, side, row, entry) <= SPAN - 1);
      end
      if (mask != '0) begin
        position_of.push_back(position);
        counted.push_back(mask);
      end
    end
  endfunction

  // Wait of a walk's first layer at the barrier, over its neighbour walks of the other phase
  function int barrier_wait(bit bank, int side, cq_phase_e phase, bit oldest, int backlog[2][NUM_SIDES][2]);
    int other = (phase == PHASE_A) ? 1 : 0;
    int largest = 0;
    int wait_of;
    if (oldest) begin
      return pair_wait(bank, side, phase, oldest, 0, 1'b0, backlog[other][side][0]);
    end
    largest = pair_wait(bank, side, phase, oldest, 1, 1'b1, backlog[other][side][1]);
    if (!Reduced) begin
      wait_of = pair_wait(bank, side, phase, oldest, 0, 1'b0, backlog[other][side][0]);
      if (wait_of > largest) largest = wait_of;
      wait_of = pair_wait(bank, side, phase, oldest, 0, 1'b1, backlog[other][side][0]);
      if (wait_of > largest) largest = wait_of;
    end
    return largest;
  endfunction

  // Wait of one pair: the first layer F of the walk against the last layers M and N of a lower
  // or upper neighbour walk, whose final backlog is given
  function int pair_wait(bit bank, int side, cq_phase_e phase, bit oldest, bit neighbour_oldest, bit upper,
                         int neighbour_backlog);
    cq_phase_e other = (phase == PHASE_A) ? PHASE_B : PHASE_A;
    int shift = (phase == PHASE_A) ? 1 : 0;
    int walk_position[$];
    bit [LAYER_MAX-1:0] walk_counted[$];
    int neighbour_position[$];
    bit [LAYER_MAX-1:0] neighbour_counted[$];
    int first_row;
    int first_offset;
    int first_count;
    int last;
    int last_row;
    int last_offset;
    int before_row;
    int before_offset;
    int largest;
    int ahead = 0;

    walk_layers(bank, side, phase, oldest, walk_position, walk_counted);
    walk_layers(bank, side, other, neighbour_oldest, neighbour_position, neighbour_counted);
    if (walk_position.size() == 0 || neighbour_position.size() == 0) begin
      return 0;
    end
    first_row = walk_position[0] / SPAN;
    first_offset = span_offset(phase, walk_position[0] % SPAN);
    first_count = $countones(walk_counted[0]);
    last = neighbour_position.size() - 1;
    last_row = neighbour_position[last] / SPAN;
    last_offset = span_offset(other, neighbour_position[last] % SPAN);

    // Reads after the first layer meet the last word of N
    largest = neighbour_backlog + $countones(neighbour_counted[last]) - 3 - first_count;

    // Reads of the first layer in table order
    for (int entry = 0; entry < LAYER_MAX; entry++) begin
      int position;
      if (!walk_counted[0][entry]) continue;
      position = first_offset + entry_coupling(bank, side, first_row, entry) + (upper ? -int'(SPAN) : int'(SPAN)) - shift;
      if (last > 0) begin
        before_row = neighbour_position[last-1] / SPAN;
        before_offset = span_offset(other, neighbour_position[last-1] % SPAN);
        for (int word = 0; word < LAYER_MAX; word++) begin
          if (neighbour_counted[last-1][word] &&
              before_offset + entry_coupling(bank, side, before_row, word) == position &&
              entry_block(bank, side, before_row, word) == entry_block(bank, side, first_row, entry) &&
              neighbour_backlog - 3 - ahead > largest) begin
            largest = neighbour_backlog - 3 - ahead;
          end
        end
      end
      for (int word = 0; word < LAYER_MAX; word++) begin
        if (neighbour_counted[last][word] &&
            last_offset + entry_coupling(bank, side, last_row, word) == position &&
            entry_block(bank, side, last_row, word) == entry_block(bank, side, first_row, entry)) begin
          int rank = write_rank(bank, side, other, neighbour_position[last], neighbour_counted[last], word);
          if (neighbour_backlog + rank - 2 - ahead > largest) begin
            largest = neighbour_backlog + rank - 2 - ahead;
          end
        end
      end
      ahead++;
    end
    return (largest > 0) ? largest : 0;
  endfunction

  // Capture hold or fold hold of a walk's first layer, whichever is larger
  function int walk_hold(bit bank, int side, cq_phase_e phase, bit oldest);
    int walk_position[$];
    bit [LAYER_MAX-1:0] walk_counted[$];
    bit fold_walk = oldest ? (side == SIDE_Z) == (phase == PHASE_A) :
        Reduced && (side == SIDE_X) == (phase == PHASE_A);
    bit capture_walk = !oldest && (side == SIDE_X) == (phase == PHASE_A);
    int hold = 0;

    walk_layers(bank, side, phase, oldest, walk_position, walk_counted);
    if (walk_position.size() == 0) begin
      return 0;
    end

    // Finish of the first layer against the retired round's walk of its side
    if (fold_walk) begin
      int first_count = $countones(walk_counted[0]);
      int hold_end = (side == SIDE_Z) ? FoldHoldZ : FoldHoldX;
      int slack = EdgeBufferWords - first_count - 4;
      int second_count = 0;
      int unshared = 0;
      int candidate;
      int fold_hold;

      // Count the second layer's entries, none when the walk has one layer
      if (walk_position.size() > 1) begin
        int first_row = walk_position[0] / SPAN;
        int first_offset = span_offset(phase, walk_position[0] % SPAN);
        int second_row = walk_position[1] / SPAN;
        int second_offset = span_offset(phase, walk_position[1] % SPAN);
        second_count = $countones(walk_counted[1]);
        for (int entry = 0; entry < LAYER_MAX; entry++) begin
          bit depends = 0;
          if (!walk_counted[1][entry]) continue;
          for (int other = 0; other < LAYER_MAX; other++) begin
            if (walk_counted[0][other] &&
                same_word(bank, side, first_row, first_offset, other, second_row, second_offset, entry)) begin
              depends = 1;
            end
          end
          unshared += int'(!depends);
        end
      end
      if (unshared < second_count && unshared - 4 < slack) slack = unshared - 4;
      candidate = second_count - 4 - ((first_count > 3) ? first_count - 3 : 0);
      if (candidate < slack) slack = candidate;
      if (slack < 0) slack = 0;
      fold_hold = hold_end - first_count - 6 - slack;
      if (fold_hold > hold) hold = fold_hold;
    end

    // Reads of the new round's bank against the retired round's capture
    if (capture_walk) begin
      int ahead = 0;
      for (int layer = 0; layer < walk_position.size(); layer++) begin
        if (span_offset(phase, walk_position[layer] % SPAN) == 0) begin
          if (CaptureHold - ahead > hold) hold = CaptureHold - ahead;
          break;
        end
        ahead += $countones(walk_counted[layer]);
      end
    end
    return hold;
  endfunction

  // Entry of a bank row as its valid bit, coupling and column block
  function bit entry_valid(bit bank, int side, int row, int entry);
    return circ_word[bank][side][row][entry][31];
  endfunction

  function int entry_coupling(bit bank, int side, int row, int entry);
    return int'(circ_word[bank][side][row][entry][9:8]);
  endfunction

  function int entry_block(bit bank, int side, int row, int entry);
    return int'(circ_word[bank][side][row][entry][7:4]);
  endfunction

  // Figure of one walk of one side in one phase, over every entry or the oldest processor's
  function int walk_figure(bit bank, int side, cq_phase_e phase, bit oldest, output int last_backlog);
    int positions = BLOCK_ROWS * SPAN;
    int row_of[$];
    int offset_of[$];
    int index_of[$];
    bit [LAYER_MAX-1:0] counted[$];
    int count[$];
    int figure = 7;
    int backlog = 0;

    // Find the counted entries of every layer in walk order, and keep the layers that have one
    for (int position = 0; position < positions; position++) begin
      int row = position / SPAN;
      int offset = span_offset(phase, position % SPAN);
      bit [LAYER_MAX-1:0] mask;
      int number = 0;
      for (int entry = 0; entry < LAYER_MAX; entry++) begin
        mask[entry] = entry_valid(bank, side, row, entry) &&
            (!oldest || offset + entry_coupling(bank, side, row, entry) <= SPAN - 1);
        number += int'(mask[entry]);
      end
      if (number > 0) begin
        row_of.push_back(row);
        offset_of.push_back(offset);
        index_of.push_back(position);
        counted.push_back(mask);
        count.push_back(number);
      end
    end

    // Add the reads and waits of every counted layer
    for (int layer = 0; layer < row_of.size(); layer++) begin
      int shared = 0;
      int wait_shared = 0;
      int refused = 0;
      bit [LAYER_MAX-1:0] depends;
      figure += count[layer];
      if (layer == 0) begin
        backlog = 0;
        continue;
      end

      // Entries that read a word of the previous layer
      for (int entry = 0; entry < LAYER_MAX; entry++) begin
        depends[entry] = 0;
        if (!counted[layer][entry]) continue;
        for (int other = 0; other < LAYER_MAX; other++) begin
          if (counted[layer-1][other] &&
              same_word(bank, side, row_of[layer-1], offset_of[layer-1], other, row_of[layer],
                        offset_of[layer], entry)) begin
            depends[entry] = 1;
          end
        end
        shared += int'(depends[entry]);
      end
      if (index_of[layer-1] + 1 != index_of[layer] && shared != 0) begin
        wait_shared = 4 + count[layer-1] - count[layer];
      end else begin
        wait_shared = 4 - (count[layer] - shared);
      end
      if (wait_shared < 0) wait_shared = 0;

      // Reads refused while the layer two before writes its last words
      if (layer >= 2) begin
        int older = layer - 2;
        int larger = (count[layer-1] > count[older]) ? count[layer-1] : count[older];
        int picked = 0;
        for (int entry = 0; entry < LAYER_MAX && picked < 3; entry++) begin
          if (!counted[layer][entry] || depends[entry]) continue;
          for (int other = 0; other < LAYER_MAX; other++) begin
            if (counted[older][other] &&
                same_word(bank, side, row_of[older], offset_of[older], other, row_of[layer],
                          offset_of[layer], entry)) begin
              int candidate = write_rank(bank, side, phase, index_of[older], counted[older], other) + 4 -
                  larger - picked;
              if (candidate > refused) refused = candidate;
            end
          end
          picked++;
        end
      end
      figure += wait_shared + refused + backlog;
      backlog = count[layer-1] - count[layer] - wait_shared;
      if (backlog < 0) backlog = 0;
    end

    // The oldest processor ends phase A only once its last layer at the oldest offset writes
    if (oldest && phase == PHASE_A && row_of.size() > 0 && offset_of[row_of.size()-1] == SPAN - 1) begin
      figure += 3 + backlog;
    end
    last_backlog = backlog;
    return figure;
  endfunction

  // Two entries read the same word
  function bit same_word(bit bank, int side, int row_a, int offset_a, int entry_a, int row_b, int offset_b,
                         int entry_b);
    return offset_a + entry_coupling(bank, side, row_a, entry_a) == offset_b + entry_coupling(bank, side, row_b, entry_b)
        && entry_block(bank, side, row_a, entry_a) == entry_block(bank, side, row_b, entry_b);
  endfunction

  // Write-back rank of one entry of the layer at a walk position
  function int write_rank(bit bank, int side, cq_phase_e phase, int position, bit [LAYER_MAX-1:0] counted,
                         int entry);
    int row = position / SPAN;
    int offset = span_offset(phase, position % SPAN);
    bit has_next = (position + 1 < BLOCK_ROWS * SPAN);
    int next_row = (position + 1) / SPAN;
    int next_offset = span_offset(phase, (position + 1) % SPAN);
    // The last layer of a walk ranks its couplings as if the walk went on at its first offset,
    // as the processor writes it back, with no word marked
    bit reversed = next_offset > offset;
    bit [LAYER_MAX-1:0] marked;
    int rank = 0;
    for (int one = 0; one < LAYER_MAX; one++) begin
      marked[one] = 0;
      if (!has_next) continue;
      for (int other = 0; other < LAYER_MAX; other++) begin
        if (entry_valid(bank, side, next_row, other) &&
            same_word(bank, side, next_row, next_offset, other, row, offset, one)) begin
          marked[one] = 1;
        end
      end
    end
    for (int one = 0; one < LAYER_MAX; one++) begin
      int key_one;
      int key_entry;
      if (!counted[one] || one == entry) continue;
      key_one = sort_key(bank, side, row, one, reversed);
      key_entry = sort_key(bank, side, row, entry, reversed);
      if ((marked[one] && !marked[entry]) ||
          (marked[one] == marked[entry] && (key_one < key_entry || (key_one == key_entry && one < entry)))) begin
        rank++;
      end
    end
    return rank;
  endfunction

  // Coupling, reversed when asked, then column block
  function int sort_key(bit bank, int side, int row, int entry, bit reversed);
    int coupling = entry_coupling(bank, side, row, entry);
    if (reversed) coupling = 3 - coupling;
    return coupling * 16 + entry_block(bank, side, row, entry);
  endfunction

  // Build the decoded active tables
  function void decode_active();
    bit bank = active_bank;
    bit [31:0] class_word = shadow_reg[bank][RegPriorClass];
    bit [31:0] strength_word;

    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int row = 0; row < BLOCK_ROWS; row++) begin
        int count = 0;
        for (int entry = 0; entry < LAYER_MAX; entry++) begin
          bit [31:0] word = circ_word[bank][side][row][entry];
          tab_coupling[side][row][entry] = int'(word[9:8]);
          tab_block[side][row][entry] = int'(word[7:4]);
          tab_shift[side][row][entry] = int'(word[3:0]) % CIRC;
          if (word[31] && count == entry) begin
            count++;
          end
        end
        tab_count[side][row] = count;
      end
      for (int obs = 0; obs < NUM_OBS; obs++) begin
        for (int v = 0; v < DATA_VARS; v++) begin
          tab_obs[side][obs][v] = obs_word[bank][side][obs][v/32][v%32];
        end
      end
    end

    tab_norm = int'(shadow_reg[bank][RegNorm][NORM_W-1:0]);
    for (int c = 0; c < COL_BLOCKS; c++) begin
      int prior_class = int'(class_word[2*c+:2]);
      tab_prior[SIDE_X][c] = int'(signed'(shadow_reg[bank][RegPriorX][8*prior_class+:PRIOR_W]));
      tab_prior[SIDE_Z][c] = int'(signed'(shadow_reg[bank][RegPriorZ][8*prior_class+:PRIOR_W]));
    end
    for (int n = 0; n < STRENGTH_ENTRIES; n++) begin
      strength_word   = shadow_reg[bank][(n<8)?RegStrengthLo : RegStrengthHi];
      tab_strength[n] = int'(signed'(strength_word[4*(n%8)+:STRENGTH_W]));
    end
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int bin = 0; bin < SOFT_BINS; bin++) begin
        tab_soft_prior[side][bin] = int'(signed'(soft_word[bank][side][bin]));
      end
    end
    tab_post.enable = shadow_reg[bank][RegPostCfg][0];
    for (int n = 0; n < LEVEL_THRESHOLDS; n++) begin
      tab_post.threshold[n] = shadow_reg[bank][RegPostCfg][8+8*n+:LEVEL_THRESHOLD_W];
    end
  endfunction

  // Ingest

  function void push_beat(bit [63:0] tdata, bit tlast);
    bit long_round;
    if (long_drop) begin
      long_drop = !tlast;
      return;
    end

    beat_data[beat_count] = tdata;
    beat_count++;

    // Check the sequence number and take the round length on the first beat
    if (beat_count == 1) begin
      round_beats = tdata[SEQ_W+2] ? BEATS_PER_SOFT_ROUND : BEATS_PER_ROUND;
      round_gap = !tdata[SEQ_W] && experiment_open && tdata[SEQ_W-1:0] != last_seq + 1'b1;
      if (round_gap) begin
        push_marker(CAUSE_GAP);
      end
    end

    // Close the round at tlast or at its last beat
    if (tlast || beat_count == round_beats) begin
      long_round = !tlast;
      long_drop  = long_round;
      if (round_gap) begin
        round_gap = 0;
      end else if (beat_count < round_beats || long_round) begin
        bad_round(long_round ? CAUSE_LONG : CAUSE_SHORT);
      end else begin
        complete_round();
      end
      beat_count = 0;
    end
    drain_fifo();
  endfunction

  // Abort the experiment that a malformed round belongs to
  function void bad_round(cq_cause_e cause);
    bit first = beat_data[0][SEQ_W];
    if (cause == CAUSE_SHORT) begin
      errors_seen[ERR_SHORT] = 1;
    end else begin
      errors_seen[ERR_LONG] = 1;
    end
    if (first) begin
      if (experiment_open) begin
        push_marker(CAUSE_EARLY_FIRST);
      end
      experiment_count++;
      last_seq = '0;
      experiment_open = 1;
      forget_experiment(experiment_count);
      push_marker(cause);
    end else if (experiment_open) begin
      push_marker(cause);
    end else begin
      rounds_dropped++;
      errors_seen[ERR_DROPPED_ROUND] = 1;
    end
  endfunction

  function void push_marker(cq_cause_e cause);
    cq_round_entry_t marker = '0;
    marker.abort_marker = 1;
    marker.cause = cause;
    marker.experiment = experiment_count;
    marker.seq = last_seq;
    round_fifo.push_back(marker);
    bin_fifo.push_back('0);
    experiment_open = 0;
    case (cause)
      CAUSE_GAP: errors_seen[ERR_GAP] = 1;
      CAUSE_EARLY_FIRST: errors_seen[ERR_EARLY_FIRST] = 1;
      default: ;
    endcase
  endfunction

  function void complete_round();
    bit [ROUND_PAYLOAD_W-1:0] payload = {beat_data[2], beat_data[1], beat_data[0]};
    bit [SEQ_W-1:0] seq = payload[SEQ_W-1:0];
    bit first = payload[SEQ_W];
    bit final_round = payload[SEQ_W+1];
    bit soft_flag = payload[SEQ_W+2];
    bit [CHECKS-1:0] raw[NUM_SIDES];
    bit [BIN_PAYLOAD_W-1:0] bin_payload;
    cq_round_bins_t round_bins = '0;
    cq_round_entry_t round = '0;

    raw[SIDE_X] = payload[HEADER_W+:CHECKS];
    raw[SIDE_Z] = payload[HEADER_W+CHECKS+:CHECKS];

    // Take each bin from the low bits of its nibble
    if (soft_flag) begin
      for (int beat = 0; beat < SOFT_BIN_BEATS; beat++) begin
        bin_payload[AXIS_W*beat+:AXIS_W] = beat_data[BEATS_PER_ROUND+beat];
      end
      for (int side = 0; side < NUM_SIDES; side++) begin
        for (int v = 0; v < MEAS_VARS; v++) begin
          round_bins[side][v] = bin_payload[side*SOFT_SIDE_BITS+SOFT_NIBBLE_W*v+:SOFT_BIN_W];
        end
      end
    end

    if (first) begin
      if (experiment_open) begin
        push_marker(CAUSE_EARLY_FIRST);
      end
      experiment_count++;
      experiment_open = 1;
      forget_experiment(experiment_count);
      for (int side = 0; side < NUM_SIDES; side++) begin
        previous_syndrome[side] = '0;
      end
    end else if (!experiment_open) begin
      rounds_dropped++;
      errors_seen[ERR_DROPPED_ROUND] = 1;
      return;
    end

    // Form detection events
    round.first_round = first;
    round.final_round = final_round;
    round.soft_round = soft_flag;
    round.experiment = experiment_count;
    round.seq = seq;
    for (int side = 0; side < NUM_SIDES; side++) begin
      round.events[side] = raw[side] ^ previous_syndrome[side];
      previous_syndrome[side] = raw[side];
    end
    last_seq = seq;
    round_fifo.push_back(round);
    bin_fifo.push_back(round_bins);
    pending_rounds.push_back(round);
    rounds_accepted++;
    if (final_round) begin
      experiment_open = 0;
    end
  endfunction

  // Chain

  function bit window_busy();
    for (int position = 0; position < WINDOW; position++) begin
      if (pos_valid[position] || pos_abort[position]) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Shift in every entry that may enter, or at most limit entries
  function void drain_fifo(int limit = -1);
    cq_round_entry_t empty = '0;
    cq_round_entry_t head;
    cq_round_bins_t head_bins;
    int entered = 0;
    while (ctrl_enable && round_fifo.size() > 0 && entered != limit) begin
      head = round_fifo.pop_front();
      head_bins = bin_fifo.pop_front();
      entered++;

      // Hold a first round for a pending swap until the window is empty
      if (swap_pending && !head.abort_marker && head.first_round) begin
        while (window_busy()) begin
          run_slot(empty, '0, 1'b0);
        end
        active_bank  = !active_bank;
        swap_pending = 0;
        decode_active();
      end
      run_slot(head, head_bins, 1'b1);
    end
  endfunction

  function void idle_flush();
    cq_round_entry_t empty = '0;
    drain_fifo();
    if (!ctrl_enable || round_fifo.size() > 0) begin
      return;
    end
    while (flushing && window_busy()) begin
      run_slot(empty, '0, 1'b0);
    end
  endfunction

  // One slot: shift, phase A, folds of the owed correction, phase B, commit of the oldest position
  function void run_slot(cq_round_entry_t entry, cq_round_bins_t entry_bins, bit is_entry);
    shift_window(entry, entry_bins, is_entry);
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      run_phase(proc, PHASE_A);
    end
    fold_correction();
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      run_phase(proc, PHASE_B);
    end
    commit_oldest();
    slots_run++;
  endfunction

  function void shift_window(cq_round_entry_t entry, cq_round_bins_t entry_bins, bit is_entry);
    int slot = arrival_count % WINDOW;
    bit is_round = is_entry && !entry.abort_marker;
    arrival_count++;

    // Move every round one position older
    for (int position = WINDOW - 1; position > 0; position--) begin
      pos_valid[position] = pos_valid[position-1];
      pos_first[position] = pos_first[position-1];
      pos_final[position] = pos_final[position-1];
      pos_abort[position] = pos_abort[position-1];
      pos_soft[position]  = pos_soft[position-1];
      pos_bins[position]  = pos_bins[position-1];
      pos_slot[position]  = pos_slot[position-1];
      pos_exp[position]   = pos_exp[position-1];
      pos_seq[position]   = pos_seq[position-1];
      pos_cause[position] = pos_cause[position-1];
    end
    pos_valid[0] = is_round;
    pos_first[0] = is_round && entry.first_round;
    pos_final[0] = is_round && entry.final_round;
    pos_abort[0] = is_entry && entry.abort_marker;
    pos_soft[0]  = is_round && entry.soft_round;
    pos_bins[0]  = is_round ? entry_bins : '0;
    pos_slot[0]  = slot;
    pos_exp[0]   = entry.experiment;
    pos_seq[0]   = entry.seq;
    pos_cause[0] = is_entry ? entry.cause : CAUSE_NONE;

    // Clear the aborted experiment
    if (pos_abort[0]) begin
      aborted_exp[entry.experiment] = 1;
      for (int position = 1; position < WINDOW; position++) begin
        if (pos_valid[position] && pos_exp[position] == entry.experiment) begin
          pos_valid[position] = 0;
        end
      end
    end

    if (is_round) begin
      flushing = entry.final_round;
    end else if (pos_abort[0]) begin
      flushing = 1;
    end

    // Update block and row states
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int other = 0; other < WINDOW; other++) begin
        for (int c = 0; c < COL_BLOCKS; c++) begin
          if (block_state[side][other][c] == StateCurrent) begin
            block_state[side][other][c] = StateStale;
          end
        end
      end
      for (int c = 0; c < COL_BLOCKS; c++) begin
        block_state[side][slot][c] = StateFresh;
      end
      for (int row = 0; row < BLOCK_ROWS; row++) begin
        row_fresh[side][slot][row] = 1;
      end
      syndrome[side][slot] = is_round ? entry.events[side] : '0;
    end

    find_live_edges();
  endfunction

  // Live couplings per check position. Edges past the oldest position are committed and
  // take part only through the fold.
  function void find_live_edges();
    for (int position = 0; position < WINDOW; position++) begin
      bit open = 1;
      for (int k = 0; k < NUM_MATRICES; k++) begin
        int target = position + k;
        if (k > 0 && target < WINDOW) begin
          open = open && !pos_first[target-1];
        end
        coupling_live[position][k] = target < WINDOW && open && pos_valid[position] &&
            pos_valid[target];
      end
    end
  endfunction

  // Even processors take side X in phase A and side Z in phase B, odd ones the reverse
  function void run_phase(int proc, cq_phase_e phase);
    int side = (proc % 2) ^ int'(phase == PHASE_B);
    for (int row = 0; row < BLOCK_ROWS; row++) begin
      for (int step = 0; step < SPAN; step++) begin
        run_layer(side, SPAN * proc + span_offset(phase, step), row);
      end
    end
  endfunction

  // Check-round offsets in the order that a phase takes them
  function int span_offset(cq_phase_e phase, int step);
    int shipped_a[3] = '{1, 0, 2};
    int shipped_b[3] = '{2, 1, 0};
    int reduced[2] = '{1, 0};
    if (SPAN == 2) return reduced[step];
    return (phase == PHASE_A) ? shipped_a[step] : shipped_b[step];
  endfunction

  // Layer

  function void run_layer(int side, int check_pos, int row);
    int count = tab_count[side][row];
    int check_slot;
    int live_count = 0;
    bit fresh;

    for (int entry = 0; entry < count; entry++) begin
      int k = tab_coupling[side][row][entry];
      bit live = coupling_live[check_pos][k];
      if (live && pos_final[check_pos+k] && tab_block[side][row][entry] >= DATA_BLOCKS) begin
        live = 0;
      end
      entry_live[entry] = live;
      live_count += live;
    end
    if (live_count == 0) begin
      return;
    end

    check_slot = pos_slot[check_pos];
    fresh = row_fresh[side][check_slot][row];
    for (int lane = 0; lane < CIRC; lane++) begin
      node_min1[lane]   = MAG_MAX;
      node_min2[lane]   = MAG_MAX;
      node_index[lane]  = 0;
      node_signs[lane]  = 0;
      node_parity[lane] = 0;
    end

    // Read the variables and update the check nodes
    for (int entry = 0; entry < count; entry++) begin
      int var_pos;
      int var_slot;
      int base;
      int shift;
      if (!entry_live[entry]) begin
        continue;
      end
      var_pos = check_pos + tab_coupling[side][row][entry];
      var_slot = pos_slot[var_pos];
      base = tab_block[side][row][entry] * CIRC;
      shift = tab_shift[side][row][entry];
      read_block(side, var_slot, tab_block[side][row][entry], var_pos);

      for (int lane = 0; lane < CIRC; lane++) begin
        int check = row * CIRC + lane;
        int value = post[side][var_slot][base+((lane+shift)%CIRC)];
        int magnitude;
        if (!fresh) begin
          value -= old_message(side, check_slot, check, entry);
        end
        value = saturate(value, POST_MAX);
        edge_v2c[entry][lane] = value;
        magnitude = (value < 0) ? -value : value;
        if (magnitude > MAG_MAX) begin
          magnitude = MAG_MAX;
        end
        if (magnitude < node_min1[lane]) begin
          node_min2[lane]  = node_min1[lane];
          node_min1[lane]  = magnitude;
          node_index[lane] = entry;
        end else if (magnitude < node_min2[lane]) begin
          node_min2[lane] = magnitude;
        end
        if (value < 0) begin
          node_signs[lane] |= 1 << entry;
          node_parity[lane] ^= 1;
        end
      end
    end

    // Scale and store the compressed messages
    for (int lane = 0; lane < CIRC; lane++) begin
      int check = row * CIRC + lane;
      msg_min1[side][check_slot][check]   = scale(node_min1[lane]);
      msg_min2[side][check_slot][check]   = scale(node_min2[lane]);
      msg_index[side][check_slot][check]  = node_index[lane];
      msg_signs[side][check_slot][check]  = node_signs[lane];
      msg_parity[side][check_slot][check] = node_parity[lane] ^ syndrome[side][check_slot][check];
    end
    row_fresh[side][check_slot][row] = 0;

    // Write back in entry order, which gives the same words as any other order
    for (int entry = 0; entry < count; entry++) begin
      int var_slot;
      int base;
      int shift;
      if (!entry_live[entry]) begin
        continue;
      end
      var_slot = pos_slot[check_pos+tab_coupling[side][row][entry]];
      base = tab_block[side][row][entry] * CIRC;
      shift = tab_shift[side][row][entry];
      for (int lane = 0; lane < CIRC; lane++) begin
        int check = row * CIRC + lane;
        post[side][var_slot][base+((lane+shift)%CIRC)] =
            saturate(edge_v2c[entry][lane] + old_message(side, check_slot, check, entry), POST_MAX);
      end
    end
  endfunction

  // Check-to-variable message of one edge from the stored row
  function int old_message(int side, int slot, int check, int entry);
    int magnitude = (msg_index[side][slot][check] == entry) ? msg_min2[side][slot][check] :
        msg_min1[side][slot][check];
    bit sign = msg_parity[side][slot][check] ^ msg_signs[side][slot][check][entry];
    return sign ? -magnitude : magnitude;
  endfunction

  function int scale(int magnitude);
    int scaled = (magnitude * tab_norm) >>> NORM_SHIFT;
    return (scaled > MAG_MAX) ? MAG_MAX : scaled;
  endfunction

  function int saturate(int value, int limit);
    if (value > limit) begin
      return limit;
    end
    if (value < -limit) begin
      return -limit;
    end
    return value;
  endfunction

  // First read of a column block in a slot
  function void read_block(int side, int slot, int block, int var_pos);
    int prior = tab_prior[side][block];
    int base = block * CIRC;
    int state = block_state[side][slot][block];
    bit soft_block = pos_soft[var_pos] && !pos_final[var_pos] && block >= DATA_BLOCKS;

    if (state == StateFresh) begin
      for (int lane = 0; lane < CIRC; lane++) begin
        if (soft_block) begin
          prior = tab_soft_prior[side][pos_bins[var_pos][side][(block-DATA_BLOCKS)*CIRC+lane]];
        end
        post[side][slot][base+lane] = prior;
        chan[side][slot][base+lane] = prior;
      end
    end else if (state == StateStale && !soft_block) begin
      int strength = tab_strength[var_pos];
      for (int lane = 0; lane < CIRC; lane++) begin
        int posterior = post[side][slot][base+lane];
        int channel = chan[side][slot][base+lane];
        int clipped = saturate(posterior, PRIOR_MAX);
        int refreshed = saturate(
            prior + ((strength * (clipped - prior)) >>> STRENGTH_SHIFT), PRIOR_MAX
        );
        post[side][slot][base+lane] = saturate(posterior - channel + refreshed, POST_MAX);
        chan[side][slot][base+lane] = refreshed;
      end
    end
    block_state[side][slot][block] = StateCurrent;
  endfunction

  // Commit

  // Apply one matrix of the active table to a fault vector
  function bit [CHECKS-1:0] apply_matrix(int side, int k, bit [VARS-1:0] faults);
    bit [CHECKS-1:0] result = '0;
    for (int row = 0; row < BLOCK_ROWS; row++) begin
      for (int entry = 0; entry < tab_count[side][row]; entry++) begin
        int base;
        int shift;
        if (tab_coupling[side][row][entry] != k) begin
          continue;
        end
        base  = tab_block[side][row][entry] * CIRC;
        shift = tab_shift[side][row][entry];
        for (int lane = 0; lane < CIRC; lane++) begin
          result[row*CIRC+lane] ^= faults[base+((lane+shift)%CIRC)];
        end
      end
    end
    return result;
  endfunction

  // Fold k is live when the round at position 11 - k is valid and no round from there to
  // position 10 is a first round
  function void find_live_folds();
    int oldest = WINDOW - 1;
    bit open = 1;
    fold_live[0] = 0;
    for (int k = 1; k < NUM_MATRICES; k++) begin
      open = open && !pos_first[oldest-k];
      fold_live[k] = open && pos_valid[oldest-k];
    end
  endfunction

  function void commit_oldest();
    int oldest = WINDOW - 1;
    if (pos_abort[oldest]) begin
      retire_marker();
    end else if (pos_valid[oldest]) begin
      commit_round();
    end
  endfunction

  function void commit_round();
    int oldest = WINDOW - 1;
    int slot = pos_slot[oldest];
    bit [VARS-1:0] faults[NUM_SIDES];
    bit [CHECKS-1:0] residual[NUM_SIDES];
    bit [NUM_OBS-1:0] flips[NUM_SIDES];
    bit [NUM_SIDES-1:0] post_processed = '0;
    bit [NUM_SIDES-1:0] unsolved = '0;
    cq_commit_t result = '0;
    cq_ff_payload_t transfer = '0;

    find_live_folds();
    correction_owed = 0;
    for (int side = 0; side < NUM_SIDES; side++) begin

      // Capture the hard decisions
      faults[side] = '0;
      for (int c = 0; c < COL_BLOCKS; c++) begin
        if (block_state[side][slot][c] == StateFresh) begin
          continue;
        end
        for (int lane = 0; lane < CIRC; lane++) begin
          faults[side][c*CIRC+lane] = post[side][slot][c*CIRC+lane] < 0;
        end
      end

      // Form the residual and fold Hk into the round k younger
      residual[side] = syndrome[side][slot] ^ apply_matrix(side, 0, faults[side]);
      for (int k = 1; k < NUM_MATRICES; k++) begin
        if (fold_live[k]) begin
          syndrome[side][pos_slot[oldest-k]] ^= apply_matrix(side, k, faults[side]);
        end
      end

      // Post-process a side left with unsatisfied detectors. The correction joins the faults
      // at once, but its folds wait for phase A of the next slot.
      correction_faults[side] = '0;
      if (tab_post.enable && residual[side] != '0) begin
        bit [VARS-1:0] correction;
        post_processed[side] = 1;
        if (post_process(side, slot, residual[side], pos_final[oldest], correction)) begin
          faults[side] ^= correction;
          residual[side] = '0;
          correction_faults[side] = correction;
          correction_owed = 1;
        end else begin
          unsolved[side] = 1;
        end
      end

      // Compute the observable flips
      for (int obs = 0; obs < NUM_OBS; obs++) begin
        flips[side][obs] = ^(tab_obs[side][obs] & faults[side][DATA_VARS-1:0]);
      end
    end

    // Accumulate the frame
    if (pos_first[oldest] || !frame_open || frame_exp != pos_exp[oldest]) begin
      frame_open = 1;
      frame_exp = pos_exp[oldest];
      frame_rounds = 0;
      for (int side = 0; side < NUM_SIDES; side++) begin
        frame[side] = '0;
      end
    end
    for (int side = 0; side < NUM_SIDES; side++) begin
      frame[side] ^= flips[side];
    end
    frame_rounds++;

    result.round_valid = 1;
    result.cause = CAUSE_NONE;
    result.first_round = pos_first[oldest];
    result.final_round = pos_final[oldest];
    result.experiment = pos_exp[oldest];
    result.seq = pos_seq[oldest];
    for (int side = 0; side < NUM_SIDES; side++) begin
      result.faults[side]   = faults[side];
      result.residual[side] = residual[side];
    end
    result.post_processed = post_processed;
    result.unsolved = unsolved;
    commit_expected.push_back(result);
    rounds_committed++;
    sides_post_processed += $countones(post_processed);
    sides_unsolved += $countones(unsolved);

    transfer.experiment = pos_exp[oldest];
    transfer.seq = pos_seq[oldest];
    transfer.final_round = pos_final[oldest];
    for (int side = 0; side < NUM_SIDES; side++) begin
      transfer.flips[side] = flips[side];
      transfer.frame[side] = frame[side];
    end
    ff_expected.push_back(transfer);

    push_round_records(result, flips);
    check_round(result);
    if (pos_final[oldest]) begin
      push_closing_record(RECORD_END, pos_exp[oldest], pos_seq[oldest], CAUSE_NONE);
      experiments_ended++;
      ended_exp[pos_exp[oldest]] = 1;
      frame_open = 0;
    end
  endfunction

  // Fold the owed correction of the round that left at this shift into the rounds that it
  // still reaches. The targets are one position older than at the commit, and the live rule
  // is taken again because an abort at this shift may have cleared them.
  function void fold_correction();
    bit open = 1;
    if (!correction_owed) begin
      return;
    end
    correction_owed = 0;
    for (int k = 1; k < NUM_MATRICES; k++) begin
      int target = WINDOW - k;
      open = open && !pos_first[target];
      if (open && pos_valid[target]) begin
        for (int side = 0; side < NUM_SIDES; side++) begin
          syndrome[side][pos_slot[target]] ^= apply_matrix(side, k, correction_faults[side]);
        end
      end
    end
  endfunction

  // Post-processor

  // H0 column of every variable of one side, as the checks that it reaches
  function void h0_columns(int side, output bit [CHECKS-1:0] column[VARS]);
    for (int v = 0; v < VARS; v++) begin
      column[v] = '0;
    end
    for (int row = 0; row < BLOCK_ROWS; row++) begin
      for (int entry = 0; entry < tab_count[side][row]; entry++) begin
        int base;
        int shift;
        if (tab_coupling[side][row][entry] != 0) begin
          continue;
        end
        base  = tab_block[side][row][entry] * CIRC;
        shift = tab_shift[side][row][entry];
        for (int lane = 0; lane < CIRC; lane++) begin
          column[base+((lane+shift)%CIRC)][row*CIRC+lane] ^= 1'b1;
        end
      end
    end
  endfunction

  // Level of every variable of a captured side, 0 for a block that was never read
  function int capture_level(int side, int slot, int v);
    if (block_state[side][slot][v/CIRC] == StateFresh) begin
      return 0;
    end
    return int'(post_level(cq_post_t'(post[side][slot][v]), tab_post.threshold));
  endfunction

  // Ordered elimination over one side's residual. Returns 1 when the residual is solved, with
  // the candidates that combine to it.
  function bit post_process(int side, int slot, bit [CHECKS-1:0] residual, bit final_round,
                            output bit [VARS-1:0] correction);
    bit [CHECKS-1:0] column[VARS];
    int level[VARS];
    int order[$];
    bit [CHECKS-1:0] basis[$];
    bit [VARS-1:0] basis_members[$];
    int pivot[$];
    bit [CHECKS-1:0] reduced = residual;
    bit [VARS-1:0] reduced_members = '0;
    int variables = final_round ? DATA_VARS : VARS;

    correction = '0;
    h0_columns(side, column);
    for (int v = 0; v < variables; v++) begin
      level[v] = capture_level(side, slot, v);
    end

    // List the candidates by level, then by index
    for (int rank = 0; rank <= LEVEL_THRESHOLDS; rank++) begin
      for (int v = 0; v < variables; v++) begin
        if (level[v] == rank && (column[v] & residual) != '0) begin
          order.push_back(v);
        end
      end
    end

    // Reduce each examined candidate against the basis
    for (int n = 0; n < order.size() && n < int'(POST_CANDIDATES); n++) begin
      bit [CHECKS-1:0] vector = column[order[n]];
      bit [VARS-1:0] members = '0;
      int lowest = 0;
      members[order[n]] = 1'b1;
      foreach (basis[b]) begin
        if (vector[pivot[b]]) begin
          vector  ^= basis[b];
          members ^= basis_members[b];
        end
      end
      if (vector == '0) begin
        continue;
      end

      // Take the lowest set row as the pivot and clear it from the rest
      while (!vector[lowest]) begin
        lowest++;
      end
      foreach (basis[b]) begin
        if (basis[b][lowest]) begin
          basis[b] ^= vector;
          basis_members[b] ^= members;
        end
      end
      if (reduced[lowest]) begin
        reduced ^= vector;
        reduced_members ^= members;
      end
      basis.push_back(vector);
      basis_members.push_back(members);
      pivot.push_back(lowest);
      if (reduced == '0) begin
        correction = reduced_members;
        return 1;
      end
    end
    return 0;
  endfunction

  function void retire_marker();
    int oldest = WINDOW - 1;
    cq_commit_t result = '0;
    cq_ff_payload_t transfer = '0;

    // Drop the frame of another experiment
    if (!frame_open || frame_exp != pos_exp[oldest]) begin
      frame_rounds = 0;
      for (int side = 0; side < NUM_SIDES; side++) begin
        frame[side] = '0;
      end
    end

    result.abort_marker = 1;
    result.cause = pos_cause[oldest];
    result.experiment = pos_exp[oldest];
    result.seq = pos_seq[oldest];
    commit_expected.push_back(result);

    transfer.aborted = 1;
    transfer.experiment = pos_exp[oldest];
    transfer.seq = pos_seq[oldest];
    for (int side = 0; side < NUM_SIDES; side++) begin
      transfer.frame[side] = frame[side];
    end
    ff_expected.push_back(transfer);

    push_closing_record(RECORD_ERROR, pos_exp[oldest], pos_seq[oldest], pos_cause[oldest]);
    experiments_aborted++;
    frame_open   = 0;
    frame_rounds = 0;
  endfunction

  // Records

  function void push_round_records(cq_commit_t result, bit [NUM_OBS-1:0] flips[NUM_SIDES]);
    cq_record_t record = '0;
    record.header.record_type = RECORD_ROUND;
    record.header.first_round = result.first_round;
    record.header.final_round = result.final_round;
    record.header.experiment = result.experiment;
    record.header.seq = result.seq;
    record.header.post_processed = result.post_processed;
    record.header.unsolved = result.unsolved;
    record.body[0+:CHECKS] = result.residual[SIDE_X];
    record.body[BodyResidualZ+:CHECKS] = result.residual[SIDE_Z];
    record.body[BodyFlipsX+:NUM_OBS] = flips[SIDE_X];
    record.body[BodyFlipsZ+:NUM_OBS] = flips[SIDE_Z];
    record_expected.push_back(record);
    if (!ctrl_fault_record_enable) begin
      return;
    end

    // Fault parts: X data, Z data, both measurement sets
    for (int part = 0; part < 3; part++) begin
      record.header.record_type = RECORD_FAULT;
      record.header.part = 4'(part);
      record.body = '0;
      if (part < 2) begin
        record.body[0+:DATA_VARS] = result.faults[part][DATA_VARS-1:0];
      end else begin
        record.body[0+:MEAS_VARS] = result.faults[SIDE_X][DATA_VARS+:MEAS_VARS];
        record.body[BodyMeasZ+:MEAS_VARS] = result.faults[SIDE_Z][DATA_VARS+:MEAS_VARS];
      end
      record_expected.push_back(record);
    end
  endfunction

  function void push_closing_record(cq_record_type_e record_type, bit [EXP_W-1:0] experiment,
                                    bit [SEQ_W-1:0] seq, cq_cause_e cause);
    cq_record_t record = '0;
    record.header.record_type = record_type;
    record.header.final_round = (record_type == RECORD_END);
    record.header.aborted = (record_type == RECORD_ERROR);
    record.header.experiment = experiment;
    record.header.seq = seq;
    record.header.cause = cause;
    record.body[0+:NUM_OBS] = frame[SIDE_X];
    record.body[BodyFrameZ+:NUM_OBS] = frame[SIDE_Z];
    record.body[BodyRounds+:16] = frame_rounds[15:0];
    record_expected.push_back(record);
  endfunction

  // Invariants

  function bit cleared(cq_round_entry_t accepted, cq_commit_t result);
    if (!aborted_exp.exists(accepted.experiment)) begin
      return 0;
    end
    return accepted.experiment != result.experiment || accepted.seq != result.seq;
  endfunction

  // Check order and the residual equation of one committed round
  function void check_round(cq_commit_t result);
    cq_round_entry_t accepted;
    bit [CHECKS-1:0] expected_events;

    // Skip rounds that an abort cleared
    while (pending_rounds.size() > 0 && cleared(
        pending_rounds[0], result
    )) begin
      void'(pending_rounds.pop_front());
    end
    if (pending_rounds.size() == 0) begin
      failed_exp[result.experiment] = 1;
      invariant_failures++;
      return;
    end
    accepted = pending_rounds.pop_front();
    if (accepted.experiment != result.experiment || accepted.seq != result.seq) begin
      failed_exp[result.experiment] = 1;
      invariant_failures++;
      return;
    end

    if (result.first_round) begin
      for (int side = 0; side < NUM_SIDES; side++) begin
        for (int age = 0; age < COUPLING; age++) begin
          older_faults[side][age] = '0;
        end
      end
    end
    for (int side = 0; side < NUM_SIDES; side++) begin
      expected_events = result.residual[side] ^ apply_matrix(side, 0, result.faults[side]);
      for (int k = 1; k < NUM_MATRICES; k++) begin
        expected_events ^= apply_matrix(side, k, older_faults[side][k-1]);
      end
      if (expected_events != accepted.events[side]) begin
        failed_exp[result.experiment] = 1;
        invariant_failures++;
      end
      for (int age = COUPLING - 1; age > 0; age--) begin
        older_faults[side][age] = older_faults[side][age-1];
      end
      older_faults[side][0] = result.faults[side];
    end
  endfunction

  // Drop the bookkeeping of an earlier experiment with a reused number
  function void forget_experiment(bit [EXP_W-1:0] experiment);
    aborted_exp.delete(experiment);
    failed_exp.delete(experiment);
    ended_exp.delete(experiment);
  endfunction

  function void check_invariants();
    foreach (failed_exp[experiment]) begin
      if (ended_exp.exists(experiment)) begin
        $error("cq_ref_model: invariant fails for experiment %0d", experiment);
      end else if (!aborted_exp.exists(experiment)) begin
        $error("cq_ref_model: round order fails in experiment %0d", experiment);
      end
    end
  endfunction

endclass
