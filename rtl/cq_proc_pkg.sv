// Window processor definitions

package cq_proc_pkg;

  import cq_pkg::*;

  // Edge buffer for two layers in flight. Slots are reused as soon as write-back reads them, and
  // 14 entries measured no slower than 16 at the largest size, so the buffer is capped there. The
  // table check's slot bound reads EDGE_DEPTH for the words left to a layer behind a held finish.
  localparam int unsigned EDGE_FULL_DEPTH = 2 * LAYER_MAX;
  localparam int unsigned EDGE_DEPTH_CAP = 14;
  localparam int unsigned EDGE_DEPTH = (EDGE_FULL_DEPTH < EDGE_DEPTH_CAP) ?
      EDGE_FULL_DEPTH : EDGE_DEPTH_CAP;
  localparam int unsigned EDGE_ADDR_W = $clog2(EDGE_DEPTH);

  // Table indices padded to whole address ranges
  localparam int unsigned ENTRY_SPAN = 1 << ENTRY_W;
  localparam int unsigned ROW_SPAN = 1 << ROW_W;
  localparam int unsigned ROW_TABLE_W = $bits(cq_row_table_t);
  localparam int unsigned CIRC_ENTRY_W = $bits(cq_circ_entry_t);

  // Layer walk
  localparam int unsigned STEP_W = (SPAN > 1) ? $clog2(SPAN) : 1;
  localparam int unsigned LAYER_COUNT_W = 3;
  localparam int unsigned NUM_ACC = 2;

  // Write-backs a layer may still have left when the layer two after it opens on the same
  // accumulator. The opening read reaches the check node in the third stage after it.
  localparam int unsigned ACC_REUSE_LEFT = 3;

  // Finishes that can wait for a fold at once. The layer after the second needs the accumulator of
  // the first, which is released only once the first is written back.
  localparam int unsigned FINISH_DEPTH = NUM_ACC;
  localparam int unsigned FINISH_COUNT_W = $clog2(FINISH_DEPTH + 1);

  // Old message of one check lane, as its sign and both minima with the choice between them
  typedef struct packed {
    logic negative;
    logic use_second;
    logic [MAG_W-1:0] first;
    logic [MAG_W-1:0] second;
  } cq_msg_half_t;

  typedef cq_msg_half_t [CIRC-1:0] cq_msg_word_t;

  // Layer found live by the walk
  typedef struct packed {
    logic side;
    logic [ROW_W-1:0] row;
    logic [POS_W-1:0] position;
    logic [SLOT_W-1:0] slot;
    logic [LAYER_MAX-1:0] live;
    logic [COUNT_W-1:0] live_count;
    logic [LAYER_MAX-1:0][ENTRY_W-1:0] rank;
    logic [LAYER_MAX-1:0] depend;
    logic [LAYER_MAX-1:0][ENTRY_W-1:0] depend_rank;
  } cq_layer_t;

  // Variable word of an entry, by window position and column block
  typedef struct packed {
    logic [POS_W-1:0] position;
    logic [CB_W-1:0]  col_block;
  } cq_word_t;

  // Edge in flight through the read stages
  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    logic [EDGE_ADDR_W-1:0] edge_slot;
    logic [ENTRY_W-1:0] rank;
    logic retiring;
    logic acc;
    logic first;
    logic last;
    logic [COUNT_W-1:0] live_count;
    cq_bank_t var_bank;
    logic [CB_W-1:0] col_block;
    logic [SHIFT_W-1:0] shift;
    logic soft_measurement;
    cq_bank_t check_bank;
    logic [ROW_W-1:0] row;
  } cq_edge_tag_t;

  // Edge buffer sideband
  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    cq_bank_t var_bank;
    logic [CB_W-1:0] col_block;
    logic [SHIFT_W-1:0] shift;
  } cq_edge_side_t;

  // Check node update from the third read stage. A finishing update also takes the syndrome and
  // scales the minima.
  typedef struct packed {
    logic valid;
    logic acc;
    logic first;
    logic finish;
    logic [ENTRY_W-1:0] entry;
    logic [CIRC-1:0][MAG_W-1:0] mag;
    logic [CIRC-1:0] sign;
    logic [CIRC-1:0] syndrome;
  } cq_cn_update_t;

  // Edge buffer slot of one rank in write-back order
  typedef struct packed {
    logic valid;
    logic acc;
    logic [ENTRY_W-1:0] rank;
    logic [EDGE_ADDR_W-1:0] edge_slot;
  } cq_slot_map_t;

  // Finish of a layer whose last update has already landed
  typedef struct packed {
    logic valid;
    logic acc;
    logic [CIRC-1:0] syndrome;
  } cq_cn_finish_t;

  // Layer whose reads have all passed the check node
  typedef struct packed {
    logic valid;
    logic acc;
    logic retiring;
    logic [COUNT_W-1:0] live_count;
    cq_bank_t check_bank;
    logic [ROW_W-1:0] row;
  } cq_layer_ready_t;

  // Select one row of a side's table, a row past the last reading as an empty row
  function automatic cq_row_table_t table_row(input cq_row_table_t [BLOCK_ROWS-1:0] rows,
                                              input logic [ROW_W-1:0] row);
    cq_row_table_t [ROW_SPAN-1:0] padded;
    padded = (ROW_SPAN * ROW_TABLE_W)'(rows);
    return padded[row];
  endfunction

  // Select one circulant of a row, an entry past the last reading as invalid
  // verilator lint_off UNUSEDSIGNAL
  // The count and write-back order of the row are not needed here
  function automatic cq_circ_entry_t row_entry(input cq_row_table_t row,
                                               input logic [ENTRY_W-1:0] entry);
    cq_circ_entry_t [ENTRY_SPAN-1:0] padded;
    padded = (ENTRY_SPAN * CIRC_ENTRY_W)'(row.entry);
    return padded[entry];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Select the sign of one entry, an entry past the last reading as positive
  function automatic logic entry_sign(input logic [LAYER_MAX-1:0] signs,
                                      input logic [ENTRY_W-1:0] entry);
    logic [ENTRY_SPAN-1:0] padded;
    padded = ENTRY_SPAN'(signs);
    return padded[entry];
  endfunction

  // Message of one edge from a compressed check message
  function automatic cq_msg_t edge_message(input cq_cmsg_t message,
                                           input logic [ENTRY_W-1:0] entry);
    logic [MAG_W-1:0] magnitude;
    logic negative;
    magnitude = (entry == message.index) ? message.min2 : message.min1;
    negative  = message.parity ^ entry_sign(message.signs, entry);
    return negative ? -cq_msg_t'({1'b0, magnitude}) : cq_msg_t'({1'b0, magnitude});
  endfunction

  // Scale a minimum by the normalization factor
  function automatic logic [MAG_W-1:0] normalize(input logic [MAG_W-1:0] magnitude,
                                                 input logic [NORM_W-1:0] norm);
    logic [MAG_W+NORM_W-1:0] product;
    logic [MAG_W+NORM_W-1:0] scaled;
    product = magnitude * norm;
    scaled  = product >> NORM_SHIFT;
    return (scaled > (MAG_W + NORM_W)'(MAG_MAX)) ? MAG_W'(MAG_MAX) : scaled[MAG_W-1:0];
  endfunction

  // Keep the lowest set bit
  function automatic logic [LAYER_MAX-1:0] lowest(input logic [LAYER_MAX-1:0] bits);
    logic [LAYER_MAX-1:0] result;
    logic found;
    found = 1'b0;
    for (int j = 0; j < LAYER_MAX; j++) begin
      result[j] = bits[j] && !found;
      found = found || bits[j];
    end
    return result;
  endfunction

endpackage
