// Store reference model

package cq_store_model_pkg;

  import cq_pkg::*;

  // Inputs of one clock cycle
  typedef struct packed {
    cq_var_read_req_t [NUM_PROC-1:0]  var_req;
    cq_chan_write_t [NUM_PROC-1:0]    chan_write;
    cq_post_write_t [NUM_PROC-1:0]    post_write;
    cq_row_req_t [NUM_PROC-1:0]       cmsg_req;
    cq_cmsg_write_t [NUM_PROC-1:0]    cmsg_write;
    cq_row_req_t [NUM_PROC-1:0]       syn_req;
    cq_store_shift_t                  shift;
    cq_clear_t                        clear;
    cq_bank_t                         capture_bank;
    logic [SLOT_W-1:0]                syn_slot;
    cq_syn_folds_t                    fold;
    logic [NUM_SIDES-1:0]             block_valid;
    logic [NUM_SIDES-1:0][SLOT_W-1:0] block_slot;
  } store_inputs_t;

  // Cycle-level model of the store
  class cq_store_model;

    // Data, each entry with a flag that tells whether it was ever written
    cq_post_word_t              post          [NUM_BANKS][COL_BLOCKS];
    bit                         post_known    [NUM_BANKS][COL_BLOCKS];
    cq_chan_word_t              chan          [NUM_BANKS][COL_BLOCKS];
    bit                         chan_known    [NUM_BANKS][COL_BLOCKS];
    cq_cmsg_word_t              cmsg          [NUM_BANKS][BLOCK_ROWS];
    bit                         cmsg_known    [NUM_BANKS][BLOCK_ROWS];
    logic            [CIRC-1:0] syn           [NUM_BANKS][BLOCK_ROWS];
    bit                         syn_known     [NUM_BANKS][BLOCK_ROWS];

    // Control state
    cq_block_state_e            state         [NUM_BANKS][COL_BLOCKS];
    bit                         row_fresh     [NUM_BANKS][BLOCK_ROWS];
    bit                         pending       [NUM_BANKS][COL_BLOCKS];

    // Round that left the slot at the last shift
    bit                         retired_valid;
    int unsigned                retired_slot;
    cq_block_state_e            retired_state [NUM_SIDES][COL_BLOCKS];

    function new();
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int block = 0; block < COL_BLOCKS; block++) begin
          post_known[bank][block] = 1'b0;
          chan_known[bank][block] = 1'b0;
        end
        for (int row = 0; row < BLOCK_ROWS; row++) begin
          cmsg_known[bank][row] = 1'b0;
          syn_known[bank][row]  = 1'b0;
        end
      end
      reset();
    endfunction

    // Clear control state, data stays
    function void reset();
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int block = 0; block < COL_BLOCKS; block++) begin
          state[bank][block]   = BLOCK_FRESH;
          pending[bank][block] = 1'b0;
        end
        for (int row = 0; row < BLOCK_ROWS; row++) begin
          row_fresh[bank][row] = 1'b1;
        end
      end
      retired_valid = 1'b0;
      retired_slot  = 0;
    endfunction

    static function int unsigned bank_of(cq_bank_t tag);
      return int'(tag.side) * WINDOW + int'(tag.slot);
    endfunction

    // Tell whether a post write of this cycle lands on the word that processor reads
    function bit written_now(store_inputs_t in, int proc);
      for (int writer = 0; writer < NUM_PROC; writer++) begin
        if (in.post_write[writer].valid && in.post_write[writer].bank == in.var_req[proc].bank &&
            in.post_write[writer].col_block == in.var_req[proc].col_block) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function bit blocked(store_inputs_t in, int proc);
      cq_bank_t tag = in.var_req[proc].bank;
      return in.block_valid[tag.side] && (in.block_slot[tag.side] == tag.slot);
    endfunction

    function bit is_pending(store_inputs_t in, int proc);
      return pending[bank_of(in.var_req[proc].bank)][in.var_req[proc].col_block];
    endfunction

    // A read is refused while the block waits for its write-back, in the write-back's own cycle
    // too, or while the bank waits for capture
    function bit ready(store_inputs_t in, int proc);
      return !blocked(in, proc) && !is_pending(in, proc);
    endfunction

    // Expected read data, with a flag for each part that is known
    function void var_data(store_inputs_t in, int proc, output cq_var_read_data_t data,
                           output bit post_valid, output bit chan_valid);
      int unsigned   bank = bank_of(in.var_req[proc].bank);
      int unsigned   block = int'(in.var_req[proc].col_block);
      data = '0;
      data.state = state[bank][block];
      data.post  = post[bank][block];
      post_valid = post_known[bank][block];
      data.chan  = chan[bank][block];
      chan_valid = chan_known[bank][block];
    endfunction

    function void cmsg_data(store_inputs_t in, int proc, output cq_cmsg_read_data_t data,
                            output bit word_valid);
      int unsigned bank = bank_of(in.cmsg_req[proc].bank);
      int unsigned row = int'(in.cmsg_req[proc].row);
      data.fresh = row_fresh[bank][row];
      data.word  = cmsg[bank][row];
      word_valid = cmsg_known[bank][row];
    endfunction

    function void syn_data(store_inputs_t in, int proc, output logic [CIRC-1:0] data,
                           output bit data_valid);
      int unsigned bank = bank_of(in.syn_req[proc].bank);
      int unsigned row = int'(in.syn_req[proc].row);
      data = syn[bank][row];
      data_valid = syn_known[bank][row];
    endfunction

    // Syndromes of both sides of one slot, with a known mask
    function void commit_syn(store_inputs_t in, output logic [NUM_SIDES-1:0][CHECKS-1:0] data,
                             output logic [NUM_SIDES-1:0][CHECKS-1:0] known);
      for (int side = 0; side < NUM_SIDES; side++) begin
        for (int row = 0; row < BLOCK_ROWS; row++) begin
          int unsigned bank = side * WINDOW + int'(in.syn_slot);
          data[side][row*CIRC+:CIRC]  = syn[bank][row];
          known[side][row*CIRC+:CIRC] = syn_known[bank][row] ? '1 : '0;
        end
      end
    endfunction

    // Capture names the round at the oldest position. After the shift that reuses its slot,
    // that round's block states are the ones kept at the shift.
    function bit capture_fresh(cq_bank_t tag, int block);
      if (retired_valid && (int'(tag.slot) == retired_slot)) begin
        return retired_state[tag.side][block] == BLOCK_FRESH;
      end
      return state[bank_of(tag)][block] == BLOCK_FRESH;
    endfunction

    function void capture(store_inputs_t in, output logic [VARS-1:0] faults,
                          output logic [VARS-1:0] known);
      int unsigned bank = bank_of(in.capture_bank);
      for (int block = 0; block < COL_BLOCKS; block++) begin
        for (int lane = 0; lane < CIRC; lane++) begin
          if (capture_fresh(in.capture_bank, block)) begin
            faults[block*CIRC+lane] = 1'b0;
            known[block*CIRC+lane]  = 1'b1;
          end else begin
            faults[block*CIRC+lane] = $signed(post[bank][block][lane]) < 0;
            known[block*CIRC+lane]  = post_known[bank][block];
          end
        end
      end
    endfunction

    // Apply the clock edge
    function void step(store_inputs_t in);
      bit accepted[NUM_PROC];

      for (int proc = 0; proc < NUM_PROC; proc++) begin
        accepted[proc] = in.var_req[proc].valid && ready(in, proc);
      end

      // Writes
      for (int proc = 0; proc < NUM_PROC; proc++) begin
        if (in.post_write[proc].valid) begin
          int unsigned bank = bank_of(in.post_write[proc].bank);
          int unsigned block = int'(in.post_write[proc].col_block);
          post[bank][block] = in.post_write[proc].post;
          post_known[bank][block] = 1'b1;
          pending[bank][block] = 1'b0;
        end
        if (in.chan_write[proc].valid) begin
          int unsigned bank = bank_of(in.chan_write[proc].bank);
          int unsigned block = int'(in.chan_write[proc].col_block);
          chan[bank][block] = in.chan_write[proc].chan;
          chan_known[bank][block] = 1'b1;
        end
        if (in.cmsg_write[proc].valid) begin
          int unsigned bank = bank_of(in.cmsg_write[proc].bank);
          int unsigned row = int'(in.cmsg_write[proc].row);
          cmsg[bank][row] = in.cmsg_write[proc].word;
          cmsg_known[bank][row] = 1'b1;
          row_fresh[bank][row] = 1'b0;
        end
      end

      // Accepted reads
      for (int proc = 0; proc < NUM_PROC; proc++) begin
        if (accepted[proc]) begin
          int unsigned bank = bank_of(in.var_req[proc].bank);
          int unsigned block = int'(in.var_req[proc].col_block);
          pending[bank][block] = 1'b1;
          state[bank][block]   = BLOCK_CURRENT;
        end
      end

      // Folds, one row of up to three slots
      for (int k = 0; k < COUPLING; k++) begin
        if (in.fold[k].valid) begin
          int unsigned bank = bank_of(in.fold[k].bank);
          syn[bank][in.fold[k].row] = syn[bank][in.fold[k].row] ^ in.fold[k].mask;
        end
      end

      // A soft clear cancels the captures still owed, so the kept states go
      if (in.clear.flush) begin
        retired_valid = 1'b0;
      end

      // Shift
      if (in.shift.valid) begin
        retired_valid = 1'b1;
        retired_slot  = int'(in.shift.slot);
        for (int side = 0; side < NUM_SIDES; side++) begin
          for (int slot = 0; slot < WINDOW; slot++) begin
            int unsigned bank = side * WINDOW + slot;
            for (int block = 0; block < COL_BLOCKS; block++) begin
              if (slot == int'(in.shift.slot)) begin
                retired_state[side][block] = state[bank][block];
                state[bank][block] = BLOCK_FRESH;
              end else if (state[bank][block] == BLOCK_CURRENT) begin
                state[bank][block] = BLOCK_STALE;
              end
            end
            if (slot == int'(in.shift.slot)) begin
              for (int row = 0; row < BLOCK_ROWS; row++) begin
                row_fresh[bank][row] = 1'b1;
                syn[bank][row] = in.shift.events[side][row*CIRC+:CIRC];
                syn_known[bank][row] = 1'b1;
              end
            end
          end
        end
      end
    endfunction

  endclass

endpackage
