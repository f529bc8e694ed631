// Column block states and check row flags

module cq_store_state
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Shift
    input logic              shift_valid,
    input logic [SLOT_W-1:0] shift_slot,

    // Soft clear flush
    input logic clear_flush,

    // Accepted reads and message writes, one bit per block or row
    input logic [NUM_BANKS-1:0][COL_BLOCKS-1:0] read_block_set,
    input logic [NUM_BANKS-1:0][BLOCK_ROWS-1:0] cmsg_row_write,

    // Commit capture
    input cq_bank_t capture_bank,

    output cq_block_state_e [ NUM_BANKS-1:0][COL_BLOCKS-1:0] block_state,
    output logic            [ NUM_BANKS-1:0][BLOCK_ROWS-1:0] row_fresh,
    output logic            [COL_BLOCKS-1:0]                 capture_fresh
);

  cq_block_state_e [ NUM_BANKS-1:0][COL_BLOCKS-1:0] state_q;
  logic            [ NUM_BANKS-1:0][BLOCK_ROWS-1:0] row_fresh_q;
  logic            [ NUM_SIDES-1:0][COL_BLOCKS-1:0] retired_fresh_q;
  logic            [ NUM_SIDES-1:0][COL_BLOCKS-1:0] retired_fresh_next;
  logic            [    SLOT_W-1:0]                 retired_slot_q;
  logic                                             retired_valid_q;
  logic            [ NUM_BANKS-1:0]                 capture_select;
  logic            [COL_BLOCKS-1:0]                 capture_fresh_live;

  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_side
    for (genvar slot = 0; slot < WINDOW; slot++) begin : g_slot
      localparam int unsigned BANK = side * WINDOW + slot;

      logic shift_here;

      assign shift_here = shift_valid && (shift_slot == SLOT_W'(slot));
      assign capture_select[BANK] = (capture_bank.side == 1'(side)) &&
          (capture_bank.slot == SLOT_W'(slot));

      // Update block states, a read in the shift cycle counting as before the shift
      for (genvar block = 0; block < COL_BLOCKS; block++) begin : g_block
        logic            update;
        cq_block_state_e read_state;
        cq_block_state_e state_next;

        assign update = shift_valid || read_block_set[BANK][block];
        assign read_state = read_block_set[BANK][block] ? BLOCK_CURRENT : state_q[BANK][block];

        always_comb begin
          state_next = read_state;
          if (shift_here) begin
            state_next = BLOCK_FRESH;
          end else if (shift_valid && (read_state == BLOCK_CURRENT)) begin
            state_next = BLOCK_STALE;
          end
        end

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            state_q[BANK][block] <= BLOCK_FRESH;
          end else if (update) begin
            state_q[BANK][block] <= state_next;
          end
        end
      end

      // Update check row flags
      for (genvar row = 0; row < BLOCK_ROWS; row++) begin : g_row
        logic update;

        assign update = shift_here || cmsg_row_write[BANK][row];

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            row_fresh_q[BANK][row] <= 1'b1;
          end else if (update) begin
            row_fresh_q[BANK][row] <= shift_here;
          end
        end
      end
    end
  end

  // Pick the FRESH mask of the slot being overwritten
  always_comb begin
    retired_fresh_next = '0;
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int slot = 0; slot < WINDOW; slot++) begin
        for (int block = 0; block < COL_BLOCKS; block++) begin
          retired_fresh_next[side][block] |= (shift_slot == SLOT_W'(slot)) &&
              (state_q[side*WINDOW+slot][block] == BLOCK_FRESH);
        end
      end
    end
  end

  // Keep the retired round's mask of both sides until the next shift. A capture can follow the
  // shift that reuses the slot (X of a memory-2 bank, both sides of a memory-3 bank), and by
  // then the slot's blocks are FRESH for the new round. The soft clear's flush drops the mask,
  // because it cancels every capture still owed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_fresh_q <= '0;
      retired_slot_q  <= '0;
      retired_valid_q <= 1'b0;
    end else if (clear_flush) begin
      retired_valid_q <= 1'b0;
    end else if (shift_valid) begin
      retired_fresh_q <= retired_fresh_next;
      retired_slot_q  <= shift_slot;
      retired_valid_q <= 1'b1;
    end
  end

  // Select the capture mask
  always_comb begin
    capture_fresh_live = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int block = 0; block < COL_BLOCKS; block++) begin
        capture_fresh_live[block] |= capture_select[bank] && (state_q[bank][block] == BLOCK_FRESH);
      end
    end
  end

  assign capture_fresh = (retired_valid_q && (capture_bank.slot == retired_slot_q)) ?
      retired_fresh_q[capture_bank.side] : capture_fresh_live;

  assign block_state = state_q;
  assign row_fresh = row_fresh_q;

endmodule
