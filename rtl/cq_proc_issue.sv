// Window processor circulant issue

module cq_proc_issue
  import cq_pkg::*;
  import cq_proc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input cq_row_table_t [       NUM_SIDES-1:0][BLOCK_ROWS-1:0] cfg_issue_row,
    input logic          [STRENGTH_ENTRIES-1:0][STRENGTH_W-1:0] cfg_issue_strength,
    input cq_window_t                                           seq_issue_window,

    input  cq_layer_t       walk_issue_layer,
    input  logic            walk_issue_valid,
    input  cq_layer_t       walk_issue_next_layer,
    input  logic            walk_issue_next_valid,
    input  cq_layer_t [1:0] walk_issue_queue,
    input  logic            walk_issue_read_ptr,
    input  cq_layer_t       walk_issue_push_layer,
    input  logic            walk_issue_push,
    output logic            issue_walk_pop,

    input logic [    NUM_ACC-1:0]      writeback_issue_acc_free,
    input logic [    NUM_ACC-1:0][1:0] writeback_issue_busy_next,
    input logic                        writeback_issue_active_next,
    input logic                        writeback_issue_select_next,
    input logic [    COUNT_W-1:0]      writeback_issue_index_next,
    input logic                        writeback_issue_free,
    input logic [EDGE_ADDR_W-1:0]      writeback_issue_free_slot,

    output cq_var_read_req_t issue_store_var_req,
    input  logic             store_issue_var_ready,

    output logic         issue_read_accept,
    output cq_edge_tag_t issue_read_tag,
    output cq_strength_t issue_read_strength,
    output logic         issue_top_busy,
    output logic         issue_top_open
);

  // Circulant of one entry with the bank slot and strength of its variable round
  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [CB_W-1:0]    col_block;
    logic [SHIFT_W-1:0] shift;
    logic               soft_measurement;
    cq_strength_t       strength;
  } cq_entry_info_t;

  typedef cq_entry_info_t [LAYER_MAX-1:0] cq_layer_info_t;


  // Entry chosen for the next read
  typedef struct packed {
    logic valid;
    logic [ENTRY_W-1:0] entry;
    logic first;
    logic last;
    logic [ENTRY_W-1:0] rank;
    logic [COUNT_W-1:0] live_count;
    logic retiring;
    cq_bank_t var_bank;
    logic [CB_W-1:0] col_block;
    logic [SHIFT_W-1:0] shift;
    logic soft_measurement;
    cq_strength_t strength;
    cq_bank_t check_bank;
    logic [ROW_W-1:0] row;
  } cq_choice_t;

  logic           [  LAYER_MAX-1:0] issued_q;
  logic           [ EDGE_DEPTH-1:0] edge_free_q;
  logic                             acc_q;
  // Keep a copy of the previous layer's accumulator for the write-back test, because the fan-out
  // of the accumulator register started the longest path of the next choice
  (* keep *)logic                             previous_acc_q;
  cq_choice_t                       choice_stay_q;
  cq_choice_t                       choice_after_q;
  logic                             accepted_q;
  cq_choice_t                       choice_q;

  cq_layer_info_t [            1:0] info_queue;
  cq_choice_t     [            1:0] stay_queue;
  cq_choice_t     [            1:0] after_queue;
  cq_choice_t     [            1:0] first_queue;
  logic           [  LAYER_MAX-1:0] written_q;
  // verilator lint_off UNUSEDSIGNAL
  // Only the dependencies of the layers are needed here
  cq_layer_t                        stay_layer;
  cq_layer_t                        switch_layer;
  // verilator lint_on UNUSEDSIGNAL
  logic                             stay_known;
  logic                             switch_known;
  logic           [            1:0] stay_busy;
  logic                             stay_idle;
  logic                             stay_writing;
  logic           [  LAYER_MAX-1:0] written_stay;
  logic           [  LAYER_MAX-1:0] written_switch;
  logic           [  LAYER_MAX-1:0] written;
  logic           [  LAYER_MAX-1:0] issued_after;
  cq_choice_t                       choice_stay;
  cq_choice_t                       choice_after;
  logic           [EDGE_ADDR_W-1:0] edge_slot;
  logic                             edge_room;
  logic                             acc_clear;
  logic                             accept;

  // Look up the circulant, bank slot, soft flag and strength of every entry of a layer ahead of
  // the choice, so that the chosen entry only selects among them. The tables and the window are
  // arguments, because a continuous assignment is evaluated again only when an argument of the
  // call changes.
  // verilator lint_off UNUSEDSIGNAL
  // Only the side, row and position of the layer and the entries of the row are needed
  function automatic cq_layer_info_t layer_info(
      input cq_layer_t layer, input cq_row_table_t [NUM_SIDES-1:0][BLOCK_ROWS-1:0] rows,
      input logic [STRENGTH_ENTRIES-1:0][STRENGTH_W-1:0] strengths, input cq_window_t window);
    cq_layer_info_t result;
    cq_row_table_t  row;
    row = table_row(rows[layer.side], layer.row);
    for (int j = 0; j < LAYER_MAX; j++) begin
      int unsigned target;
      target = int'(layer.position) + int'(row.entry[j].coupling);
      if (target > WINDOW - 1) begin
        target = WINDOW - 1;
      end
      result[j].slot = window[target].slot;
      result[j].col_block = row.entry[j].col_block;
      result[j].shift = row.entry[j].shift;
      result[j].soft_measurement = window[target].soft_round &&
          (int'(row.entry[j].col_block) >= DATA_BLOCKS);
      result[j].strength = cq_strength_t'(strengths[target]);
    end
    return result;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Choose the lowest entry not yet issued, preferring one whose word is written back
  // verilator lint_off UNUSEDSIGNAL
  function automatic cq_choice_t choose(input cq_layer_t layer, input cq_layer_info_t info,
                                        input logic layer_valid, input logic [LAYER_MAX-1:0] issued,
                                        input logic [LAYER_MAX-1:0] preferred);
    cq_choice_t result;
    logic [LAYER_MAX-1:0] remaining;
    logic [LAYER_MAX-1:0] candidates;
    logic [LAYER_MAX-1:0] pick;
    logic [ENTRY_W-1:0] entry;
    logic [ENTRY_W-1:0] rank;
    cq_entry_info_t chosen;
    remaining = layer.live & ~issued;
    candidates = ((remaining & preferred) != '0) ? (remaining & preferred) : remaining;

    // Select the lowest candidate with a one-hot pick, which keeps the fan-out of each select low
    pick = lowest(candidates);
    entry = '0;
    rank = '0;
    chosen = '0;
    for (int j = 0; j < LAYER_MAX; j++) begin
      if (pick[j]) begin
        entry  = entry | ENTRY_W'(j);
        rank   = rank | layer.rank[j];
        chosen = chosen | info[j];
      end
    end

    result = '0;
    result.valid = layer_valid && (remaining != '0);
    result.entry = entry;
    result.first = (issued == '0);
    result.last = ((remaining & ~pick) == '0);
    result.rank = rank;
    result.live_count = layer.live_count;
    result.retiring = (layer.position == POS_W'(WINDOW - 1));
    result.var_bank.side = layer.side;
    result.var_bank.slot = chosen.slot;
    result.col_block = chosen.col_block;
    result.shift = chosen.shift;
    result.soft_measurement = chosen.soft_measurement;
    result.strength = chosen.strength;
    result.check_bank.side = layer.side;
    result.check_bank.slot = layer.slot;
    result.row = layer.row;
    return result;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  for (genvar q = 0; q < 2; q++) begin : g_info
    assign info_queue[q] = layer_info(
        walk_issue_queue[q], cfg_issue_row, cfg_issue_strength, seq_issue_window
    );
  end

  // Mark the entries whose word the previous layer has written back by the end of the next cycle,
  // counting a write in that cycle, and register the mask, because forming it in the cycle of the
  // choice from the accumulator and write-back state started the longest path of the block. The
  // layer of the next cycle is the current one, or after its last read the next one in the queue.
  // A layer pushed in this cycle is taken from the walk. A layer that follows a last read finds
  // the previous layer not yet written back, so only its own dependencies count.
  assign stay_known = walk_issue_valid || walk_issue_push;
  assign switch_known = walk_issue_next_valid || walk_issue_push;
  assign stay_layer = walk_issue_valid ? walk_issue_layer : walk_issue_push_layer;
  assign switch_layer = walk_issue_next_valid ? walk_issue_next_layer : walk_issue_push_layer;
  assign stay_busy = writeback_issue_busy_next[previous_acc_q];
  assign stay_idle = (stay_busy == 2'd0);
  assign stay_writing = (stay_busy == 2'd1) && writeback_issue_active_next &&
      (writeback_issue_select_next == previous_acc_q);

  always_comb begin
    for (int j = 0; j < LAYER_MAX; j++) begin
      written_stay[j] = !stay_known || !stay_layer.depend[j] || stay_idle || (stay_writing &&
          (int'(stay_layer.depend_rank[j]) <= int'(writeback_issue_index_next)));
      written_switch[j] = !switch_known || !switch_layer.depend[j];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '1;
    end else if (accept && choice_q.last) begin
      written_q <= written_switch;
    end else begin
      written_q <= written_stay;
    end
  end

  assign written  = written_q;

  // Prepare the next choice both for an accepted and for a refused read, and keep both, so that
  // the store's late ready loads a single flag that selects between them in the next cycle. The
  // request then leaves from registers, because the store's read data also arrives late.
  assign choice_q = accepted_q ? choice_after_q : choice_stay_q;

  // Choose from both queue entries and let the read pointer pick last, because the pointer
  // selecting the layer ahead of the table lookups started the longest path of the choice
  always_comb begin
    issued_after = issued_q | (LAYER_MAX'(1) << choice_q.entry);
    for (int q = 0; q < 2; q++) begin
      stay_queue[q] =
          choose(walk_issue_queue[q], info_queue[q], walk_issue_valid, issued_q, written);
      after_queue[q] =
          choose(walk_issue_queue[q], info_queue[q], walk_issue_valid, issued_after, written);
      first_queue[q] = choose(walk_issue_queue[q], info_queue[q], walk_issue_next_valid, '0,
                              ~walk_issue_queue[q].depend);
    end
    choice_stay = stay_queue[walk_issue_read_ptr];
    if (choice_q.last) begin
      choice_after = first_queue[!walk_issue_read_ptr];
    end else begin
      choice_after = after_queue[walk_issue_read_ptr];
    end
  end

  // Check edge buffer room and accumulator
  always_comb begin
    edge_slot = '0;
    for (int e = EDGE_DEPTH - 1; e >= 0; e--) begin
      if (edge_free_q[e]) begin
        edge_slot = EDGE_ADDR_W'(e);
      end
    end
  end

  assign edge_room = (edge_free_q != '0);
  assign acc_clear = !choice_q.first || writeback_issue_acc_free[acc_q];

  // Request the column block
  always_comb begin
    issue_store_var_req = '0;
    issue_store_var_req.valid = choice_q.valid && edge_room && acc_clear;
    issue_store_var_req.bank = choice_q.var_bank;
    issue_store_var_req.col_block = choice_q.col_block;
  end

  assign accept = issue_store_var_req.valid && store_issue_var_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      choice_stay_q <= '0;
      choice_after_q <= '0;
      accepted_q <= 1'b0;
    end else begin
      choice_stay_q <= choice_stay;
      choice_after_q <= choice_after;
      accepted_q <= accept;
    end
  end

  // Take the lowest free edge slot, and return slots as write-back reads them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_free_q <= '1;
    end else begin
      for (int e = 0; e < EDGE_DEPTH; e++) begin
        if (accept && (edge_slot == EDGE_ADDR_W'(e))) begin
          edge_free_q[e] <= 1'b0;
        end else if (writeback_issue_free && (writeback_issue_free_slot == EDGE_ADDR_W'(e))) begin
          edge_free_q[e] <= 1'b1;
        end
      end
    end
  end

  // Track issued entries and the accumulator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
      acc_q <= 1'b0;
      previous_acc_q <= 1'b1;
    end else if (accept) begin
      if (choice_q.last) begin
        issued_q <= '0;
        acc_q <= !acc_q;
        previous_acc_q <= acc_q;
      end else begin
        issued_q <= issued_after;
      end
    end
  end

  // Tag the edge for the read stages
  always_comb begin
    issue_read_tag = '0;
    issue_read_tag.entry = choice_q.entry;
    issue_read_tag.edge_slot = edge_slot;
    issue_read_tag.rank = choice_q.rank;
    issue_read_tag.retiring = choice_q.retiring;
    issue_read_tag.acc = acc_q;
    issue_read_tag.first = choice_q.first;
    issue_read_tag.last = choice_q.last;
    issue_read_tag.live_count = choice_q.live_count;
    issue_read_tag.var_bank = choice_q.var_bank;
    issue_read_tag.col_block = choice_q.col_block;
    issue_read_tag.shift = choice_q.shift;
    issue_read_tag.soft_measurement = choice_q.soft_measurement;
    issue_read_tag.check_bank = choice_q.check_bank;
    issue_read_tag.row = choice_q.row;
  end

  assign issue_read_accept = accept;
  assign issue_read_strength = choice_q.strength;
  assign issue_walk_pop = accept && choice_q.last;
  assign issue_top_busy = choice_q.valid;
  assign issue_top_open = accept && choice_q.first;

endmodule
