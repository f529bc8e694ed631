// Message and posterior store

module cq_store
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // Only the flush of the soft clear is read here
    input cq_clear_t seq_store_clear,
    // verilator lint_on UNUSEDSIGNAL

    // Level thresholds of the active bank
    input logic [LEVEL_THRESHOLDS-1:0][LEVEL_THRESHOLD_W-1:0] cfg_store_threshold,

    // Banks each processor reads in the current phase
    input logic [NUM_PROC-1:0][NUM_BANKS-1:0] proc_store_read_banks,

    // Variable reads
    input  cq_var_read_req_t  [NUM_PROC-1:0] proc_store_var_req,
    output logic              [NUM_PROC-1:0] store_proc_var_ready,
    output cq_var_read_data_t [NUM_PROC-1:0] store_proc_var_data,

    // Channel and posterior writes
    input cq_chan_write_t [NUM_PROC-1:0] proc_store_chan_write,
    input cq_post_write_t [NUM_PROC-1:0] proc_store_post_write,

    // Check messages
    input  cq_row_req_t        [NUM_PROC-1:0] proc_store_cmsg_req,
    output cq_cmsg_read_data_t [NUM_PROC-1:0] store_proc_cmsg_data,
    input  cq_cmsg_write_t     [NUM_PROC-1:0] proc_store_cmsg_write,

    // Syndrome rows
    input  cq_row_req_t [NUM_PROC-1:0]           proc_store_syn_req,
    output logic        [NUM_PROC-1:0][CIRC-1:0] store_proc_syn_data,

    // Shift
    // verilator lint_off UNUSEDSIGNAL
    // The soft flag of the entering round is for the bin buffer
    input cq_store_shift_t seq_store_shift,
    // verilator lint_on UNUSEDSIGNAL

    // Commit capture, syndrome copy and fold
    input  cq_bank_t                                    commit_store_capture_bank,
    output logic            [     VARS-1:0]             store_commit_capture_faults,
    output cq_side_levels_t                             store_commit_capture_levels,
    input  logic            [   SLOT_W-1:0]             commit_store_syn_slot,
    output logic            [NUM_SIDES-1:0][CHECKS-1:0] store_commit_syn,
    input  cq_syn_folds_t                               commit_store_fold,
    input  logic            [NUM_SIDES-1:0]             commit_store_block_valid,
    input  logic            [NUM_SIDES-1:0][SLOT_W-1:0] commit_store_block_slot
);

  localparam int unsigned SLOT_SPAN = 1 << SLOT_W;
  localparam int unsigned BLOCK_SPAN = 1 << CB_W;
  localparam int unsigned ROW_SPAN = 1 << ROW_W;
  localparam int unsigned STATE_W = $bits(cq_block_state_e);

  // Per-bank selects, indexed bank then processor
  logic            [ NUM_BANKS-1:0][  NUM_PROC-1:0]                              var_bank_match;
  logic            [ NUM_BANKS-1:0][  NUM_PROC-1:0]                              read_owner;
  logic            [ NUM_BANKS-1:0][  NUM_PROC-1:0]                              post_select;
  logic            [ NUM_BANKS-1:0][  NUM_PROC-1:0]                              chan_select;
  logic            [ NUM_BANKS-1:0][  NUM_PROC-1:0]                              cmsg_write_select;

  // Bank outputs
  cq_post_word_t   [ NUM_BANKS-1:0]                                              bank_post_word;
  cq_chan_word_t   [ NUM_BANKS-1:0]                                              bank_chan_word;
  cq_cmsg_word_t   [ NUM_BANKS-1:0]                                              bank_cmsg_word;
  logic            [ NUM_BANKS-1:0][COL_BLOCKS-1:0][      CIRC-1:0]              bank_signs;
  cq_post_word_t   [ NUM_BANKS-1:0][COL_BLOCKS-1:0]                              bank_posts;

  // Scoreboard and states
  logic            [ NUM_BANKS-1:0][COL_BLOCKS-1:0]                              read_block_set;
  logic            [ NUM_BANKS-1:0][COL_BLOCKS-1:0]                              write_block_clear;
  logic            [ NUM_BANKS-1:0][BLOCK_ROWS-1:0]                              cmsg_row_write;
  logic            [ NUM_BANKS-1:0][COL_BLOCKS-1:0]                              pending;
  cq_block_state_e [ NUM_BANKS-1:0][COL_BLOCKS-1:0]                              block_state;
  logic            [ NUM_BANKS-1:0][BLOCK_ROWS-1:0]                              row_fresh;
  logic            [COL_BLOCKS-1:0]                                              capture_fresh;

  // Bank outputs by tag, padded to whole address ranges
  cq_post_word_t   [ NUM_SIDES-1:0][ SLOT_SPAN-1:0]                              post_table;
  cq_chan_word_t   [ NUM_SIDES-1:0][ SLOT_SPAN-1:0]                              chan_table;
  cq_cmsg_word_t   [ NUM_SIDES-1:0][ SLOT_SPAN-1:0]                              cmsg_table;
  logic            [ NUM_SIDES-1:0][ SLOT_SPAN-1:0][COL_BLOCKS-1:0][   CIRC-1:0] signs_table;
  cq_post_word_t   [ NUM_SIDES-1:0][ SLOT_SPAN-1:0][COL_BLOCKS-1:0]              posts_table;
  cq_post_word_t   [COL_BLOCKS-1:0]                                              capture_posts;
  logic            [ NUM_SIDES-1:0][ SLOT_SPAN-1:0][BLOCK_SPAN-1:0]              pending_table;
  logic            [ NUM_SIDES-1:0][ SLOT_SPAN-1:0][BLOCK_SPAN-1:0][STATE_W-1:0] state_table;
  logic            [ NUM_SIDES-1:0][ SLOT_SPAN-1:0][  ROW_SPAN-1:0]              fresh_table;

  // Read handshake per processor
  logic            [  NUM_PROC-1:0]                                              read_pending;
  logic            [  NUM_PROC-1:0]                                              read_blocked;
  logic            [  NUM_PROC-1:0]                                              read_accept;

  // Decode bank tags
  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_side
    for (genvar slot = 0; slot < WINDOW; slot++) begin : g_slot
      localparam int unsigned BANK = side * WINDOW + slot;
      localparam cq_bank_t BANK_TAG = '{side: 1'(side), slot: SLOT_W'(slot)};

      for (genvar proc = 0; proc < NUM_PROC; proc++) begin : g_proc
        assign read_owner[BANK][proc] = proc_store_read_banks[proc][BANK];
        assign var_bank_match[BANK][proc] = (proc_store_var_req[proc].bank == BANK_TAG);
        assign post_select[BANK][proc] = proc_store_post_write[proc].valid &&
            (proc_store_post_write[proc].bank == BANK_TAG);
        assign chan_select[BANK][proc] = proc_store_chan_write[proc].valid &&
            (proc_store_chan_write[proc].bank == BANK_TAG);
        assign cmsg_write_select[BANK][proc] = proc_store_cmsg_write[proc].valid &&
            (proc_store_cmsg_write[proc].bank == BANK_TAG);
      end

      // Bank arrays
      cq_store_bank u_bank (
          .clk                  (clk),
          .read_owner           (read_owner[BANK]),
          .proc_store_var_req   (proc_store_var_req),
          .proc_store_post_write(proc_store_post_write),
          .post_select          (post_select[BANK]),
          .proc_store_chan_write(proc_store_chan_write),
          .chan_select          (chan_select[BANK]),
          .proc_store_cmsg_req  (proc_store_cmsg_req),
          .proc_store_cmsg_write(proc_store_cmsg_write),
          .cmsg_write_select    (cmsg_write_select[BANK]),
          .bank_post_word       (bank_post_word[BANK]),
          .bank_chan_word       (bank_chan_word[BANK]),
          .bank_cmsg_word       (bank_cmsg_word[BANK]),
          .bank_signs           (bank_signs[BANK]),
          .bank_posts           (bank_posts[BANK])
      );

      // Decode block and row events
      for (genvar block = 0; block < COL_BLOCKS; block++) begin : g_block
        always_comb begin
          read_block_set[BANK][block] = 1'b0;
          write_block_clear[BANK][block] = 1'b0;
          for (int proc = 0; proc < NUM_PROC; proc++) begin
            read_block_set[BANK][block] |= read_accept[proc] && var_bank_match[BANK][proc] &&
                (proc_store_var_req[proc].col_block == CB_W'(block));
            write_block_clear[BANK][block] |= post_select[BANK][proc] &&
                (proc_store_post_write[proc].col_block == CB_W'(block));
          end
        end
      end

      for (genvar row = 0; row < BLOCK_ROWS; row++) begin : g_row
        always_comb begin
          cmsg_row_write[BANK][row] = 1'b0;
          for (int proc = 0; proc < NUM_PROC; proc++) begin
            cmsg_row_write[BANK][row] |= cmsg_write_select[BANK][proc] &&
                (proc_store_cmsg_write[proc].row == ROW_W'(row));
          end
        end
      end
    end
  end

  // Pending-write scoreboard
  cq_store_scoreboard u_scoreboard (
      .clk              (clk),
      .rst_n            (rst_n),
      .read_block_set   (read_block_set),
      .write_block_clear(write_block_clear),
      .pending          (pending)
  );

  // Block states and row flags
  cq_store_state u_state (
      .clk           (clk),
      .rst_n         (rst_n),
      .shift_valid   (seq_store_shift.valid),
      .shift_slot    (seq_store_shift.slot),
      .clear_flush   (seq_store_clear.flush),
      .read_block_set(read_block_set),
      .cmsg_row_write(cmsg_row_write),
      .capture_bank  (commit_store_capture_bank),
      .block_state   (block_state),
      .row_fresh     (row_fresh),
      .capture_fresh (capture_fresh)
  );

  // Syndrome banks
  cq_store_syndrome u_syndrome (
      .clk                  (clk),
      .shift_valid          (seq_store_shift.valid),
      .shift_slot           (seq_store_shift.slot),
      .shift_events         (seq_store_shift.events),
      .commit_store_fold    (commit_store_fold),
      .proc_store_syn_req   (proc_store_syn_req),
      .store_proc_syn_data  (store_proc_syn_data),
      .commit_store_syn_slot(commit_store_syn_slot),
      .store_commit_syn     (store_commit_syn)
  );

  // Index bank outputs by the raw tag bits, which settle well before the bank data. Tags past
  // the window read zero, so no index passes the end of an array.
  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_table_side
    for (genvar slot = 0; slot < SLOT_SPAN; slot++) begin : g_table_slot
      if (slot < WINDOW) begin : g_bank
        localparam int unsigned BANK = side * WINDOW + slot;

        assign post_table[side][slot]  = bank_post_word[BANK];
        assign chan_table[side][slot]  = bank_chan_word[BANK];
        assign cmsg_table[side][slot]  = bank_cmsg_word[BANK];
        assign signs_table[side][slot] = bank_signs[BANK];
        assign posts_table[side][slot] = bank_posts[BANK];

        for (genvar block = 0; block < BLOCK_SPAN; block++) begin : g_block
          if (block < COL_BLOCKS) begin : g_block_live
            assign pending_table[side][slot][block] = pending[BANK][block];
            assign state_table[side][slot][block]   = block_state[BANK][block];
          end else begin : g_block_pad
            assign pending_table[side][slot][block] = 1'b0;
            assign state_table[side][slot][block]   = BLOCK_FRESH;
          end
        end

        for (genvar row = 0; row < ROW_SPAN; row++) begin : g_row
          if (row < BLOCK_ROWS) begin : g_row_live
            assign fresh_table[side][slot][row] = row_fresh[BANK][row];
          end else begin : g_row_pad
            assign fresh_table[side][slot][row] = 1'b0;
          end
        end
      end else begin : g_pad
        assign post_table[side][slot] = '0;
        assign chan_table[side][slot] = '0;
        assign cmsg_table[side][slot] = '0;
        assign signs_table[side][slot] = '0;
        assign posts_table[side][slot] = '0;
        assign pending_table[side][slot] = '0;
        assign state_table[side][slot] = '0;
        assign fresh_table[side][slot] = '0;
      end
    end
  end

  // Decide ready for each processor. A write-back is never forwarded into a read of its cycle,
  // because that path ran from one processor's write-back into another's read stage, so a read
  // of a pending word waits for the cycle after its write.
  for (genvar proc = 0; proc < NUM_PROC; proc++) begin : g_read
    cq_var_read_req_t              var_req;
    logic                          var_side;
    logic             [SLOT_W-1:0] var_slot;
    logic             [  CB_W-1:0] var_block;
    cq_bank_t                      cmsg_bank;
    logic             [ ROW_W-1:0] cmsg_row;

    assign var_req = proc_store_var_req[proc];
    assign var_side = var_req.bank.side;
    assign var_slot = var_req.bank.slot;
    assign var_block = var_req.col_block;
    assign cmsg_bank = proc_store_cmsg_req[proc].bank;
    assign cmsg_row = proc_store_cmsg_req[proc].row;
    assign read_pending[proc] = pending_table[var_side][var_slot][var_block];

    // Refuse reads of a bank that still waits for its commit capture
    always_comb begin
      read_blocked[proc] = 1'b0;
      for (int side = 0; side < NUM_SIDES; side++) begin
        read_blocked[proc] |= commit_store_block_valid[side] &&
            (var_req.bank.side == 1'(side)) &&
            (var_req.bank.slot == commit_store_block_slot[side]);
      end
    end

    assign store_proc_var_ready[proc] = !read_blocked[proc] && !read_pending[proc];
    assign read_accept[proc] = var_req.valid && store_proc_var_ready[proc];

    // Return read data through the crossbar
    always_comb begin
      store_proc_var_data[proc].state = cq_block_state_e'(
          state_table[var_side][var_slot][var_block]);
      store_proc_var_data[proc].post = post_table[var_side][var_slot];
      store_proc_var_data[proc].chan = chan_table[var_side][var_slot];
    end

    always_comb begin
      store_proc_cmsg_data[proc].fresh = fresh_table[cmsg_bank.side][cmsg_bank.slot][cmsg_row];
      store_proc_cmsg_data[proc].word  = cmsg_table[cmsg_bank.side][cmsg_bank.slot];
    end
  end

  // Capture the signs of one bank, FRESH blocks giving no fault
  always_comb begin
    store_commit_capture_faults =
        signs_table[commit_store_capture_bank.side][commit_store_capture_bank.slot];
    for (int block = 0; block < COL_BLOCKS; block++) begin
      if (capture_fresh[block]) begin
        store_commit_capture_faults[block*CIRC+:CIRC] = '0;
      end
    end
  end

  // Quantize the captured posteriors into levels after the bank select, so that one side's
  // comparators serve every bank. FRESH blocks give level 0 with their zero fault.
  assign capture_posts =
      posts_table[commit_store_capture_bank.side][commit_store_capture_bank.slot];

  always_comb begin
    for (int block = 0; block < COL_BLOCKS; block++) begin
      for (int lane = 0; lane < CIRC; lane++) begin
        store_commit_capture_levels[block*CIRC+lane] = capture_fresh[block] ? '0 :
            post_level(cq_post_t'(capture_posts[block][lane]), cfg_store_threshold);
      end
    end
  end

endmodule
