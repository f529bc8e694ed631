// Collioure-QLDPC shared definitions

package cq_pkg;

  // Build selection
`ifdef CQ_REDUCED
  localparam int unsigned NUM_PROC = 2;
  localparam int unsigned SPAN = 2;
  localparam int unsigned CIRC = 4;
  localparam int unsigned BLOCK_ROWS = 2;
  localparam int unsigned DATA_BLOCKS = 2;
  localparam int unsigned MEAS_BLOCKS = 1;
  localparam int unsigned LAYER_MAX = 4;
  localparam int unsigned SIDE_CIRC_MAX = 8;
  localparam int unsigned NUM_OBS = 4;
`else
  localparam int unsigned NUM_PROC = 4;
  localparam int unsigned SPAN = 3;
  localparam int unsigned CIRC = 16;
  localparam int unsigned BLOCK_ROWS = 5;
  localparam int unsigned DATA_BLOCKS = 10;
  localparam int unsigned MEAS_BLOCKS = 5;
  localparam int unsigned LAYER_MAX = 10;
  localparam int unsigned SIDE_CIRC_MAX = 48;
  localparam int unsigned NUM_OBS = 16;
`endif

  // Code and window geometry
  localparam int unsigned NUM_SIDES = 2;
  localparam int unsigned SIDE_X = 0;
  localparam int unsigned SIDE_Z = 1;
  localparam int unsigned COUPLING = 3;
  localparam int unsigned NUM_MATRICES = COUPLING + 1;
  localparam int unsigned COUPLING_MEM2 = 2;
  localparam int unsigned WINDOW = NUM_PROC * SPAN;
  localparam int unsigned COL_BLOCKS = DATA_BLOCKS + MEAS_BLOCKS;
  localparam int unsigned CHECKS = BLOCK_ROWS * CIRC;
  localparam int unsigned DATA_VARS = DATA_BLOCKS * CIRC;
  localparam int unsigned MEAS_VARS = MEAS_BLOCKS * CIRC;
  localparam int unsigned VARS = COL_BLOCKS * CIRC;
  localparam int unsigned NUM_BANKS = NUM_SIDES * WINDOW;

  // With a memory-2 bank side Z is final after phase A only when no processor but the oldest
  // touches the oldest position. Memory-3 banks capture both sides after the phase B drains of
  // the two oldest processors.
  localparam bit MEM2_Z_AFTER_A = (SPAN > COUPLING_MEM2);
  localparam int unsigned CAPTURE_PROC_FIRST = NUM_PROC - 2;

  // Field widths
  localparam int unsigned SLOT_W = $clog2(WINDOW);
  localparam int unsigned POS_W = $clog2(WINDOW);
  localparam int unsigned PROC_W = (NUM_PROC > 1) ? $clog2(NUM_PROC) : 1;
  localparam int unsigned ROW_W = (BLOCK_ROWS > 1) ? $clog2(BLOCK_ROWS) : 1;
  localparam int unsigned CB_W = $clog2(COL_BLOCKS);
  localparam int unsigned ENTRY_W = $clog2(LAYER_MAX);
  localparam int unsigned COUNT_W = $clog2(LAYER_MAX + 1);
  localparam int unsigned SHIFT_W = $clog2(CIRC);
  localparam int unsigned COUPLING_W = 2;
  localparam int unsigned OFFSET_W = (SPAN > 1) ? $clog2(SPAN) : 1;

  // Arithmetic widths
  localparam int unsigned MAG_W = 4;
  localparam int unsigned MSG_W = MAG_W + 1;
  localparam int unsigned PRIOR_W = 6;
  localparam int unsigned POST_W = 7;
  localparam int unsigned STRENGTH_W = 4;
  localparam int unsigned STRENGTH_ENTRIES = 16;
  localparam int unsigned NORM_W = 4;
  localparam int unsigned PRIOR_CLASSES = 4;
  localparam int unsigned CLASS_W = 2;
  localparam int unsigned MAG_MAX = (1 << MAG_W) - 1;
  localparam int unsigned PRIOR_MAX = (1 << (PRIOR_W - 1)) - 1;
  localparam int unsigned POST_MAX = (1 << (POST_W - 1)) - 1;
  localparam int unsigned NORM_SHIFT = 3;
  localparam int unsigned STRENGTH_SHIFT = 3;

  // Stream and numbering
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned EXP_W = 16;
  localparam int unsigned CAUSE_W = 4;
  localparam int unsigned AXIS_W = 64;
  localparam int unsigned BEATS_PER_ROUND = 3;
  localparam int unsigned ROUND_PAYLOAD_W = AXIS_W * BEATS_PER_ROUND;
  localparam int unsigned HEADER_W = 32;
  localparam int unsigned ROUND_FIFO_DEPTH = 16;

  // Soft rounds: a reliability bin per measurement variable, sent as 4-bit nibbles after the
  // three hard beats, X bins first and Z bins from SOFT_SIDE_BITS
  localparam int unsigned SOFT_BIN_W = 3;
  localparam int unsigned SOFT_BINS = 1 << SOFT_BIN_W;
  localparam int unsigned SOFT_NIBBLE_W = 4;
`ifdef CQ_REDUCED
  localparam int unsigned SOFT_BIN_BEATS = 1;
  localparam int unsigned SOFT_SIDE_BITS = 32;
`else
  localparam int unsigned SOFT_BIN_BEATS = 10;
  localparam int unsigned SOFT_SIDE_BITS = 320;
`endif
  localparam int unsigned BEATS_PER_SOFT_ROUND = BEATS_PER_ROUND + SOFT_BIN_BEATS;
  localparam int unsigned BIN_PAYLOAD_W = AXIS_W * SOFT_BIN_BEATS;
  localparam int unsigned BIN_POSITIONS = COUPLING + 1;

  // Post-processor: candidates examined per side, posterior levels and their thresholds, and
  // the cycles that it may add to a round's result after the round's last walk
  localparam int unsigned POST_CANDIDATES = 32;
  localparam int unsigned POST_CAND_W = $clog2(POST_CANDIDATES + 1);
  localparam int unsigned LEVEL_W = 2;
  localparam int unsigned LEVEL_THRESHOLDS = 3;
  localparam int unsigned LEVEL_THRESHOLD_W = 6;
  localparam int unsigned VAR_W = $clog2(VARS);
  localparam int unsigned POST_ADDED_LIMIT = 64;

  // Cycles from a post-processor job to its result at most, with every candidate examined
`ifdef CQ_REDUCED
  localparam int unsigned POST_RESULT_LIMIT = 20;
`else
  localparam int unsigned POST_RESULT_LIMIT = 42;
`endif

  // Chain timing
  localparam int unsigned FLUSH_INTERVAL = 320;
  localparam int unsigned TIMER_W = 16;
  localparam int unsigned FF_DEPTH = 4;
  localparam int unsigned RECORDS_PER_ROUND = 5;
  localparam int unsigned RECORD_QUEUE_DEPTH = 16;

  // Slot-time bound of the table check: the processor's read-to-write latency, the cycles of
  // a phase besides its reads and stalls, and the budget that a table must meet
  localparam int unsigned SLOT_WRITE_LATENCY = 4;
  localparam int unsigned SLOT_PHASE_CYCLES = 7;
  localparam int unsigned SLOT_BUDGET = FLUSH_INTERVAL;
  localparam int unsigned SLOT_SUM_W = 12;

  // Cycles from a start pulse to issued, from issued or the last drained to drained, and from a
  // soft clear request to its flush. The checkers assert them and the chain proofs assume the
  // first two.
`ifdef CQ_REDUCED
  localparam int unsigned PROC_ISSUE_LIMIT = 39;
  localparam int unsigned PROC_DRAIN_LIMIT = 8;
  localparam int unsigned CLEAR_FLUSH_LIMIT = 101;
`else
  localparam int unsigned PROC_ISSUE_LIMIT = 406;
  localparam int unsigned PROC_DRAIN_LIMIT = 14;
  localparam int unsigned CLEAR_FLUSH_LIMIT = 442;
`endif

  // Post-processor correction walk. POST_D_WALK_CYCLES runs from a side's walk request to its
  // last fold, behind a walk of the other side. POST_D_LIMIT runs from a shift until the last
  // correction fold of the round that the shift retired has landed on both sides: the last
  // drain, two cycles to the Z capture, both fault walks, the job and both correction walks.
  localparam int unsigned POST_D_WALK_CYCLES = 2 * BLOCK_ROWS + 4;
  localparam int unsigned POST_D_LIMIT = PROC_DRAIN_LIMIT + 2 + (2 * BLOCK_ROWS + 3) + 2 +
      POST_RESULT_LIMIT + (POST_D_WALK_CYCLES - 1);

  // Cycles from the phase-A barrier that releases a side's correction walk to the next shift
  // that the walk allows: the walk itself, the pop, the next round's syndrome copy and its Z
  // capture. The slot bound of a bank with the post-processor never charges phase B less.
  localparam int unsigned POST_RELEASE_SHIFT_CYCLES = POST_D_WALK_CYCLES + 5;

  // Bus widths
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned RECORD_W = 256;
  localparam int unsigned RECORD_BEATS = RECORD_W / AXI_DATA_W;

  // Largest RAM built from flops. Larger arrays tile the register file macro.
  localparam int unsigned FLOP_ARRAY_BITS = 4096;

  // Record ring and result DMA
  localparam int unsigned RING_INDEX_W = 20;
  localparam int unsigned RING_SIZE_W = 5;
  localparam int unsigned RING_SIZE_MIN = 2;
  localparam int unsigned RING_SIZE_MAX = 20;
  localparam int unsigned RECORD_BYTES = RECORD_W / 8;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned BURST_RECORDS = 4;
  localparam int unsigned DMA_BUFFER_RECORDS = 16;
  localparam int unsigned DMA_MAX_BURSTS = 4;
  localparam int unsigned DMA_COUNT_W = 5;
  localparam logic [AXI_ID_W-1:0] DMA_AWID = '0;
  localparam logic [3:0] DMA_AWCACHE = 4'b0011;
  localparam logic [2:0] DMA_AWPROT = 3'b000;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;

  // Register addresses
  localparam logic [APB_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] REG_CODE_DIM = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] REG_NORM = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] REG_PRIOR_CLASS = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] REG_PRIOR_X = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] REG_PRIOR_Z = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] REG_STRENGTH_LO = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] REG_STRENGTH_HI = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] REG_POST_CFG = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_STATUS = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 16'h0034;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 16'h0038;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE_LO = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE_HI = 16'h0044;
  localparam logic [APB_ADDR_W-1:0] REG_RING_SIZE = 16'h0048;
  localparam logic [APB_ADDR_W-1:0] REG_RING_HEAD = 16'h004C;
  localparam logic [APB_ADDR_W-1:0] REG_RING_TAIL = 16'h0050;
  localparam logic [APB_ADDR_W-1:0] REG_FEATURES = 16'h0054;
  localparam logic [APB_ADDR_W-1:0] REG_COUNTER_BASE = 16'h0080;
  localparam logic [APB_ADDR_W-1:0] REG_CIRC_BASE = 16'h0400;
  localparam logic [APB_ADDR_W-1:0] REG_OBS_BASE = 16'h0800;
  localparam logic [APB_ADDR_W-1:0] REG_SOFT_BASE = 16'h0C00;
  localparam logic [31:0] CQ_ID_VALUE = 32'h4351_0100;
  localparam int unsigned FEATURE_SOFT = 0;
  localparam int unsigned FEATURE_MEM3 = 1;
  localparam int unsigned FEATURE_POST = 2;
  localparam int unsigned FEATURE_COUPLING_LSB = 4;
  localparam int unsigned CIRC_WINDOW_ENTRIES = 16;
  localparam int unsigned CIRC_WINDOW_ROWS = 8;
  localparam int unsigned OBS_WORDS_PER_ROW = 8;

  // Error causes
  typedef enum logic [CAUSE_W-1:0] {
    CAUSE_NONE = 4'd0,
    CAUSE_GAP = 4'd1,
    CAUSE_SHORT = 4'd2,
    CAUSE_LONG = 4'd3,
    CAUSE_EARLY_FIRST = 4'd4
  } cq_cause_e;

  // Error status bits
  localparam int unsigned ERR_GAP = 0;
  localparam int unsigned ERR_SHORT = 1;
  localparam int unsigned ERR_LONG = 2;
  localparam int unsigned ERR_EARLY_FIRST = 3;
  localparam int unsigned ERR_DROPPED_ROUND = 4;
  localparam int unsigned ERR_TABLE_REFUSED = 5;
  localparam int unsigned ERR_DMA_RESPONSE = 6;
  localparam int unsigned ERR_RECORDS_DROPPED = 7;
  localparam int unsigned ERR_W = 8;

  // Record types
  typedef enum logic [3:0] {
    RECORD_NONE  = 4'd0,
    RECORD_ROUND = 4'd1,
    RECORD_FAULT = 4'd2,
    RECORD_END   = 4'd3,
    RECORD_ERROR = 4'd4
  } cq_record_type_e;

  // Column block states
  typedef enum logic [1:0] {
    BLOCK_FRESH   = 2'd0,
    BLOCK_STALE   = 2'd1,
    BLOCK_CURRENT = 2'd2
  } cq_block_state_e;

  // Phases
  typedef enum logic {
    PHASE_A = 1'b0,
    PHASE_B = 1'b1
  } cq_phase_e;

  // Signed value types
  typedef logic signed [MSG_W-1:0] cq_msg_t;
  typedef logic signed [PRIOR_W-1:0] cq_prior_t;
  typedef logic signed [POST_W-1:0] cq_post_t;
  typedef logic signed [STRENGTH_W-1:0] cq_strength_t;

  // Round header in the first beat
  typedef struct packed {
    logic [HEADER_W-SEQ_W-4:0] reserved;
    logic soft_round;
    logic final_round;
    logic first_round;
    logic [SEQ_W-1:0] seq;
  } cq_round_header_t;

  // Bins of one round, by side and measurement variable
  typedef logic [NUM_SIDES-1:0][MEAS_VARS-1:0][SOFT_BIN_W-1:0] cq_round_bins_t;

  localparam int unsigned ROUND_BINS_W = $bits(cq_round_bins_t);

  // Round FIFO entry, a round or an abort marker. The bins of a soft round travel in a queue
  // of their own beside it.
  typedef struct packed {
    logic abort_marker;
    logic soft_round;
    cq_cause_e cause;
    logic first_round;
    logic final_round;
    logic [EXP_W-1:0] experiment;
    logic [SEQ_W-1:0] seq;
    logic [NUM_SIDES-1:0][CHECKS-1:0] events;
  } cq_round_entry_t;

  // One circulant of a block row
  typedef struct packed {
    logic valid;
    logic [COUPLING_W-1:0] coupling;
    logic [CB_W-1:0] col_block;
    logic [SHIFT_W-1:0] shift;
  } cq_circ_entry_t;

  // One block row of one side: the entry count and the entries in issue order
  typedef struct packed {
    logic [COUNT_W-1:0] count;
    cq_circ_entry_t [LAYER_MAX-1:0] entry;
  } cq_row_table_t;

  // Code dimensions
  typedef struct packed {
    logic [4:0] observables;
    logic [2:0] meas_blocks;
    logic [3:0] data_blocks;
    logic [2:0] block_rows;
  } cq_code_dim_t;

  // Post-processor settings of a bank; threshold n - 1 is the n-th level threshold
  typedef struct packed {
    logic enable;
    logic [LEVEL_THRESHOLDS-1:0][LEVEL_THRESHOLD_W-1:0] threshold;
  } cq_post_cfg_t;

  // Active bank seen by the core
  typedef struct packed {
    cq_row_table_t [NUM_SIDES-1:0][BLOCK_ROWS-1:0] row;
    logic [NUM_SIDES-1:0][PRIOR_CLASSES-1:0][PRIOR_W-1:0] prior_value;
    logic [COL_BLOCKS-1:0][CLASS_W-1:0] prior_class;
    logic [STRENGTH_ENTRIES-1:0][STRENGTH_W-1:0] strength;
    logic [NORM_W-1:0] norm;
    cq_code_dim_t code_dim;
    logic [NUM_SIDES-1:0][SOFT_BINS-1:0][PRIOR_W-1:0] soft_prior;
    logic memory3;
    cq_post_cfg_t post;
  } cq_cfg_active_t;

  // Per-position window flags
  typedef struct packed {
    logic valid;
    logic first_round;
    logic final_round;
    logic soft_round;
    logic abort_marker;
    logic [SLOT_W-1:0] slot;
  } cq_pos_flags_t;

  typedef cq_pos_flags_t [WINDOW-1:0] cq_window_t;

  // Window position in the sequencer, kept from entry to retirement
  typedef struct packed {
    logic              occupied;
    logic              valid;
    logic              first_round;
    logic              final_round;
    logic              soft_round;
    logic              abort_marker;
    cq_cause_e         cause;
    logic [EXP_W-1:0]  experiment;
    logic [SEQ_W-1:0]  seq;
    logic [SLOT_W-1:0] slot;
  } cq_seq_pos_t;

  // Phase control from the sequencer to every processor
  typedef struct packed {
    logic start;
    cq_phase_e phase;
    cq_window_t window;
  } cq_seq_proc_t;

  // Bank tag
  typedef struct packed {
    logic side;
    logic [SLOT_W-1:0] slot;
  } cq_bank_t;

  // Posterior and channel words
  typedef logic [CIRC-1:0][POST_W-1:0] cq_post_word_t;
  typedef logic [CIRC-1:0][PRIOR_W-1:0] cq_chan_word_t;

  // Variable read request
  typedef struct packed {
    logic valid;
    cq_bank_t bank;
    logic [CB_W-1:0] col_block;
  } cq_var_read_req_t;

  // Variable read data, same cycle as the request
  typedef struct packed {
    cq_block_state_e state;
    cq_post_word_t   post;
    cq_chan_word_t   chan;
  } cq_var_read_data_t;

  // Channel write in the read stage, marks the block CURRENT
  typedef struct packed {
    logic valid;
    cq_bank_t bank;
    logic [CB_W-1:0] col_block;
    cq_chan_word_t chan;
  } cq_chan_write_t;

  // Posterior write-back, clears the pending bit
  typedef struct packed {
    logic valid;
    cq_bank_t bank;
    logic [CB_W-1:0] col_block;
    cq_post_word_t post;
  } cq_post_write_t;

  // Compressed check message of one check
  typedef struct packed {
    logic [MAG_W-1:0] min1;
    logic [MAG_W-1:0] min2;
    logic [ENTRY_W-1:0] index;
    logic [LAYER_MAX-1:0] signs;
    logic parity;
  } cq_cmsg_t;

  localparam int unsigned CMSG_W = $bits(cq_cmsg_t);

  typedef cq_cmsg_t [CIRC-1:0] cq_cmsg_word_t;

  // Check-message and syndrome row access
  typedef struct packed {
    logic valid;
    cq_bank_t bank;
    logic [ROW_W-1:0] row;
  } cq_row_req_t;

  typedef struct packed {
    logic fresh;
    cq_cmsg_word_t word;
  } cq_cmsg_read_data_t;

  typedef struct packed {
    logic valid;
    cq_bank_t bank;
    logic [ROW_W-1:0] row;
    cq_cmsg_word_t word;
  } cq_cmsg_write_t;

  // Syndrome fold, XORed into one row
  typedef struct packed {
    logic valid;
    cq_bank_t bank;
    logic [ROW_W-1:0] row;
    logic [CIRC-1:0] mask;
  } cq_syn_fold_t;

  // Folds of one block row through H1 to H3, element k - 1 into the round k after the committed one
  typedef cq_syn_fold_t [COUPLING-1:0] cq_syn_folds_t;

  // Shift seen by the store and the bin buffer; soft_round marks a valid soft round entering
  typedef struct packed {
    logic valid;
    logic soft_round;
    logic [SLOT_W-1:0] slot;
    logic [NUM_SIDES-1:0][CHECKS-1:0] events;
  } cq_store_shift_t;

  // Processor status to the sequencer
  typedef struct packed {
    logic issued;
    logic drained;
  } cq_proc_status_t;

  // Retiring round from the sequencer to the commit unit
  typedef struct packed {
    logic valid;
    logic abort_marker;
    cq_cause_e cause;
    logic first_round;
    logic final_round;
    logic [EXP_W-1:0] experiment;
    logic [SEQ_W-1:0] seq;
    logic [SLOT_W-1:0] slot;
    logic fold_live_1;
    logic fold_live_2;
    logic fold_live_3;
  } cq_retire_t;

  // Commit result to the frame unit
  typedef struct packed {
    logic round_valid;
    logic abort_marker;
    cq_cause_e cause;
    logic first_round;
    logic final_round;
    logic [EXP_W-1:0] experiment;
    logic [SEQ_W-1:0] seq;
    logic [NUM_SIDES-1:0][VARS-1:0] faults;
    logic [NUM_SIDES-1:0][CHECKS-1:0] residual;
    logic [NUM_SIDES-1:0] post_processed;
    logic [NUM_SIDES-1:0] unsolved;
  } cq_commit_t;

  // Posterior levels of one side's variables, taken with the signs at the capture
  typedef logic [VARS-1:0][LEVEL_W-1:0] cq_side_levels_t;

  // Post-processor job of one side, valid for one cycle. The commit unit holds the residual,
  // levels and flag unchanged until the job's result or a flush.
  typedef struct packed {
    logic valid;
    logic final_round;
    logic [CHECKS-1:0] residual;
    cq_side_levels_t level;
  } cq_post_job_t;

  // Post-processor result of one side, valid for one cycle; correction is 0 unless solved
  typedef struct packed {
    logic valid;
    logic solved;
    logic [VARS-1:0] correction;
  } cq_post_result_t;

  // Feed-forward payload
  typedef struct packed {
    logic aborted;
    logic final_round;
    logic [NUM_SIDES-1:0][NUM_OBS-1:0] frame;
    logic [NUM_SIDES-1:0][NUM_OBS-1:0] flips;
    logic [SEQ_W-1:0] seq;
    logic [EXP_W-1:0] experiment;
  } cq_ff_payload_t;

  localparam int unsigned FF_W = $bits(cq_ff_payload_t);

  // Record header, word 0 of every record
  typedef struct packed {
    logic [11:0] reserved_hi;
    cq_cause_e cause;
    logic [SEQ_W-1:0] seq;
    logic [EXP_W-1:0] experiment;
    logic reserved_lo;
    logic [NUM_SIDES-1:0] unsolved;
    logic [NUM_SIDES-1:0] post_processed;
    logic aborted;
    logic final_round;
    logic first_round;
    logic [3:0] part;
    cq_record_type_e record_type;
  } cq_record_header_t;

  typedef struct packed {
    logic [RECORD_W-AXI_DATA_W-1:0] body;
    cq_record_header_t header;
  } cq_record_t;

  // Control from the registers
  typedef struct packed {
    logic enable;
    logic fault_record_enable;
    logic soft_clear;
  } cq_ctrl_t;

  // Soft clear from the sequencer: active from the request to completion, flush for one
  // cycle once the processors have stopped
  typedef struct packed {
    logic active;
    logic flush;
  } cq_clear_t;

  // Ring settings from the registers; restart and error_clear are one-cycle pulses
  typedef struct packed {
    logic [AXI_ADDR_W-1:5] base;
    logic [RING_SIZE_W-1:0] size;
    logic [RING_INDEX_W-1:0] head;
    logic restart;
    logic error_clear;
  } cq_ring_ctrl_t;

  // Result DMA state and event counts to the registers
  typedef struct packed {
    logic [RING_INDEX_W-1:0] tail;
    logic idle;
    logic response_error;
    logic [DMA_COUNT_W-1:0] records_written;
    logic [DMA_COUNT_W-1:0] records_dropped;
  } cq_dma_status_t;

  // Events counted by the registers
  typedef struct packed {
    logic round_accepted;
    logic round_committed;
    logic experiment_ended;
    logic experiment_aborted;
    logic [NUM_SIDES-1:0] side_post_processed;
    logic [NUM_SIDES-1:0] side_unsolved;
    logic [ERR_W-1:0] error;
  } cq_event_t;

  // Table window access from the register block
  typedef struct packed {
    logic valid;
    logic write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] wdata;
  } cq_table_req_t;

  typedef struct packed {
    logic ready;
    logic error;
    logic [APB_DATA_W-1:0] rdata;
  } cq_table_rsp_t;

  // Circulant entry fields that the slot-time bound reads
  typedef struct packed {
    logic valid;
    logic [COUPLING_W-1:0] coupling;
    logic [CB_W-1:0] col_block;
  } cq_slot_entry_t;

  typedef cq_slot_entry_t [NUM_SIDES-1:0][BLOCK_ROWS-1:0][LAYER_MAX-1:0] cq_slot_table_t;

  // Swap control status
  typedef struct packed {
    logic swap_pending;
    logic check_busy;
    logic refused;
    logic active_memory3;
    logic shadow_memory3;
    logic active_post;
  } cq_cfg_status_t;

  // Observable row request
  typedef struct packed {
    logic valid;
    logic side;
    logic [$clog2(NUM_OBS)-1:0] index;
  } cq_obs_row_req_t;

  // Clamp a sum to +-limit, the posterior or the prior limit
  // verilator lint_off UNUSEDSIGNAL
  // The limits are constants that fit the posterior
  function automatic cq_post_t saturate(input logic signed [POST_W+2:0] value,
                                        input int unsigned limit);
    if (value > $signed((POST_W + 3)'(limit))) begin
      return cq_post_t'(limit);
    end else if (value < -$signed((POST_W + 3)'(limit))) begin
      return -cq_post_t'(limit);
    end
    return value[POST_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Write-back order of a layer's entries, ahead[j][i] set when entry i goes ahead of entry j.
  // The coupling order falls when the next layer of the walk sits at a higher position, because
  // that layer shares the words of the higher couplings, and it rises otherwise.
  // verilator lint_off UNUSEDSIGNAL
  // The valid bits are tested by the callers
  function automatic logic [LAYER_MAX-1:0][LAYER_MAX-1:0] writeback_order(
      input cq_slot_entry_t [LAYER_MAX-1:0] entries, input logic descending);
    logic [LAYER_MAX-1:0][COUPLING_W+CB_W-1:0] key;
    logic [LAYER_MAX-1:0][LAYER_MAX-1:0] ahead;
    for (int j = 0; j < LAYER_MAX; j++) begin
      key[j] = {entries[j].coupling ^ {COUPLING_W{descending}}, entries[j].col_block};
    end
    for (int j = 0; j < LAYER_MAX; j++) begin
      for (int i = 0; i < LAYER_MAX; i++) begin
        ahead[j][i] = (key[i] < key[j]) || ((key[i] == key[j]) && (i < j));
      end
    end
    return ahead;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Rank of every entry in write-back order, the live words that the next layer also reads first
  function automatic logic [LAYER_MAX-1:0][ENTRY_W-1:0] writeback_rank(
      input logic [LAYER_MAX-1:0] live, input logic [LAYER_MAX-1:0] shared,
      input logic [LAYER_MAX-1:0][LAYER_MAX-1:0] ahead);
    logic [LAYER_MAX-1:0][ENTRY_W-1:0] rank;
    for (int j = 0; j < LAYER_MAX; j++) begin
      logic [LAYER_MAX-1:0] earlier;
      for (int i = 0; i < LAYER_MAX; i++) begin
        earlier[i] = live[i] &&
            ((shared[i] && !shared[j]) || ((shared[i] == shared[j]) && ahead[j][i]));
      end
      rank[j] = ENTRY_W'($countones(earlier));
    end
    return rank;
  endfunction

  // Level of a posterior: the number of thresholds that its magnitude reaches
  function automatic logic [LEVEL_W-1:0] post_level(
      input cq_post_t value, input logic [LEVEL_THRESHOLDS-1:0][LEVEL_THRESHOLD_W-1:0] threshold);
    logic [POST_W-1:0] magnitude;
    logic [LEVEL_W-1:0] level;
    magnitude = value[POST_W-1] ? POST_W'(-value) : POST_W'(value);
    level = '0;
    for (int unsigned n = 0; n < LEVEL_THRESHOLDS; n++) begin
      level = level + LEVEL_W'(magnitude >= POST_W'(threshold[n]));
    end
    return level;
  endfunction

  // Offset order of a phase
  function automatic logic [OFFSET_W-1:0] phase_offset(input cq_phase_e phase,
                                                       input int unsigned step);
    if (SPAN == 3) begin
      if (phase == PHASE_A) begin
        return (step == 0) ? OFFSET_W'(1) : (step == 1) ? OFFSET_W'(0) : OFFSET_W'(2);
      end
      return (step == 0) ? OFFSET_W'(2) : (step == 1) ? OFFSET_W'(1) : OFFSET_W'(0);
    end
    return (step == 0) ? OFFSET_W'(1) : OFFSET_W'(0);
  endfunction

  // Side worked by a processor in a phase
  function automatic logic proc_side(input int unsigned proc, input cq_phase_e phase);
    return logic'(proc % 2) ^ logic'(phase == PHASE_B);
  endfunction

  // Window slot some rounds later. Steps must stay below WINDOW, because a single subtraction
  // wraps the sum.
  function automatic logic [SLOT_W-1:0] slot_add(input logic [SLOT_W-1:0] slot,
                                                 input int unsigned steps);
    int unsigned sum;
    sum = int'(slot) + steps;
    return SLOT_W'((sum >= WINDOW) ? sum - WINDOW : sum);
  endfunction

endpackage
