// Window processor write-back

module cq_proc_writeback
  import cq_pkg::*;
  import cq_proc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic issue_writeback_open,
    input logic issue_writeback_open_acc,

    input cq_slot_map_t    read_writeback_slot,
    input cq_layer_ready_t read_writeback_ready,

    output logic          [EDGE_ADDR_W-1:0] writeback_lookup_addr,
    input  cq_post_word_t                   edge_writeback_v2c,
    input  cq_edge_side_t                   edge_writeback_side,

    output logic           [   CIRC-1:0] writeback_check_acc,
    input  cq_cmsg_word_t                check_writeback_word,
    input  cq_cmsg_word_t  [NUM_ACC-1:0] check_writeback_acc_words,
    output cq_cmsg_write_t               writeback_store_cmsg_write,
    output cq_post_write_t               writeback_store_post_write,

    output logic [    NUM_ACC-1:0]      writeback_issue_acc_free,
    output logic [    NUM_ACC-1:0][1:0] writeback_issue_busy_next,
    output logic                        writeback_issue_active_next,
    output logic                        writeback_issue_select_next,
    output logic [    COUNT_W-1:0]      writeback_issue_index_next,
    output logic                        writeback_issue_free,
    output logic [EDGE_ADDR_W-1:0]      writeback_issue_free_slot,
    output logic                        writeback_top_retire_final,
    output logic                        writeback_top_done
);

  logic            [    NUM_ACC-1:0][           1:0]                  busy_q;
  logic            [    NUM_ACC-1:0]                                  ready_q;
  logic            [    NUM_ACC-1:0]                                  opened;
  logic            [    NUM_ACC-1:0]                                  closed;
  cq_layer_ready_t [    NUM_ACC-1:0]                                  layer_q;
  logic                                                               select_q;
  // Keep a copy of the select per check lane, because one register choosing the accumulator for
  // every lane was the start of the longest forwarding path
  (* keep *)logic            [       CIRC-1:0]                                  select_lane_q;
  logic            [    COUNT_W-1:0]                                  index_q;
  logic            [    NUM_ACC-1:0][ LAYER_MAX-1:0][EDGE_ADDR_W-1:0] slot_q;
  logic            [    NUM_ACC-1:0][ENTRY_SPAN-1:0][EDGE_ADDR_W-1:0] slot_rank;
  logic                                                               select_next;
  logic            [    NUM_ACC-1:0]                                  ready_next;
  logic            [    COUNT_W-1:0]                                  index_next;
  logic            [EDGE_ADDR_W-1:0]                                  slot_next;
  logic            [EDGE_ADDR_W-1:0]                                  slot_now_q;
  cq_edge_side_t                                                      side_now_q;
  cq_post_word_t                                                      v2c_now_q;

  // verilator lint_off UNUSEDSIGNAL
  // The stored copy keeps its valid and accumulator fields, which the selection already implies
  cq_layer_ready_t                                                    layer;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                               active;
  logic                                                               finalize;
  logic                                                               layer_last;
  logic            [    COUNT_W-1:0]                                  remaining;
  cq_post_word_t                                                      post_lane;
  cq_post_word_t                                                      post_var;

  assign layer = layer_q[select_q];
  assign active = ready_q[select_q];
  assign finalize = active && (index_q == '0);
  assign layer_last = active && (index_q == layer.live_count - 1'b1);
  assign remaining = layer.live_count - index_q;

  // Count layers holding each accumulator
  always_comb begin
    for (int a = 0; a < NUM_ACC; a++) begin
      opened[a] = issue_writeback_open && (issue_writeback_open_acc == 1'(a));
      closed[a] = layer_last && (select_q == 1'(a));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= '0;
      ready_q <= '0;
      layer_q <= '0;
    end else begin
      for (int a = 0; a < NUM_ACC; a++) begin
        if (opened[a] != closed[a]) begin
          busy_q[a] <= opened[a] ? busy_q[a] + 1'b1 : busy_q[a] - 1'b1;
        end
        if (read_writeback_ready.valid && (read_writeback_ready.acc == 1'(a))) begin
          ready_q[a] <= 1'b1;
          layer_q[a] <= read_writeback_ready;
        end else if (closed[a]) begin
          ready_q[a] <= 1'b0;
        end
      end
    end
  end

  // Note where each rank of a layer sits in the edge buffer
  always_ff @(posedge clk) begin
    for (int a = 0; a < NUM_ACC; a++) begin
      for (int r = 0; r < LAYER_MAX; r++) begin
        if (read_writeback_slot.valid && (read_writeback_slot.acc == 1'(a)) &&
            (read_writeback_slot.rank == ENTRY_W'(r))) begin
          slot_q[a][r] <= read_writeback_slot.edge_slot;
        end
      end
    end
  end

  // Step through the layer in write-back order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q <= 1'b0;
      select_lane_q <= '0;
      index_q <= '0;
    end else if (active) begin
      if (layer_last) begin
        select_q <= !select_q;
        select_lane_q <= {CIRC{!select_q}};
        index_q <= '0;
      end else begin
        index_q <= index_q + 1'b1;
      end
    end
  end

  // Pad the slot map to every rank value
  for (genvar a = 0; a < NUM_ACC; a++) begin : g_slot_rank
    assign slot_rank[a] = (ENTRY_SPAN * EDGE_ADDR_W)'(slot_q[a]);
  end

  // Look up the slot, sideband and v2c of the next write-back a cycle ahead, so that the write
  // address and the sums leave from flops. The read stages write a layer's last slot and rank
  // no later than two cycles before its first write-back, so nothing needs forwarding.
  always_comb begin
    if (active && layer_last) begin
      select_next = !select_q;
      index_next  = '0;
    end else if (active) begin
      select_next = select_q;
      index_next  = index_q + 1'b1;
    end else begin
      select_next = select_q;
      index_next  = index_q;
    end
    slot_next = slot_rank[select_next][index_next[ENTRY_W-1:0]];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_now_q <= '0;
      side_now_q <= '0;
    end else begin
      slot_now_q <= slot_next;
      side_now_q <= edge_writeback_side;
    end
  end

  always_ff @(posedge clk) begin
    v2c_now_q <= edge_writeback_v2c;
  end

  // Release an accumulator while its layer has at most three write-backs left. The next layer on
  // it updates it first in the third cycle after its first read, after the last of them.
  always_comb begin
    for (int a = 0; a < NUM_ACC; a++) begin
      writeback_issue_acc_free[a] = (busy_q[a] == 2'd0) ||
          ((busy_q[a] == 2'd1) && active && (select_q == 1'(a)) &&
           (remaining <= COUNT_W'(ACC_REUSE_LEFT)));
    end
  end

  // Add the new message and rotate back. Each lane adds and subtracts both minima of both
  // accumulators ahead, and the entry and the lane's accumulator select only pick among the sums on
  // the way into the store's posterior arrays, because either one fanning out ahead of the adders
  // started the longest path of the block.
  always_comb begin
    for (int k = 0; k < CIRC; k++) begin
      logic signed [POST_W+2:0] v2c;
      cq_post_t [NUM_ACC-1:0] acc_post;
      v2c = (POST_W + 3)'(cq_post_t'(v2c_now_q[k]));
      for (int a = 0; a < NUM_ACC; a++) begin
        cq_cmsg_t message;
        logic signed [POST_W+2:0] first_min;
        logic signed [POST_W+2:0] second_min;
        cq_post_t first_up;
        cq_post_t first_down;
        cq_post_t second_up;
        cq_post_t second_down;
        logic use_second;
        logic negative;
        message = check_writeback_acc_words[a][k];
        first_min = (POST_W + 3)'(message.min1);
        second_min = (POST_W + 3)'(message.min2);
        first_up = saturate(v2c + first_min, POST_MAX);
        first_down = saturate(v2c - first_min, POST_MAX);
        second_up = saturate(v2c + second_min, POST_MAX);
        second_down = saturate(v2c - second_min, POST_MAX);
        use_second = (side_now_q.entry == message.index);
        negative = message.parity ^ entry_sign(message.signs, side_now_q.entry);
        if (use_second) begin
          acc_post[a] = negative ? second_down : second_up;
        end else begin
          acc_post[a] = negative ? first_down : first_up;
        end
      end
      post_lane[k] = acc_post[select_lane_q[k]];
    end
    for (int v = 0; v < CIRC; v++) begin
      post_var[v] = post_lane[SHIFT_W'(v)-side_now_q.shift];
    end
  end

  // Drive the store writes
  always_comb begin
    writeback_store_cmsg_write = '0;
    writeback_store_cmsg_write.valid = finalize;
    writeback_store_cmsg_write.bank = layer.check_bank;
    writeback_store_cmsg_write.row = layer.row;
    writeback_store_cmsg_write.word = check_writeback_word;

    writeback_store_post_write = '0;
    writeback_store_post_write.valid = active;
    writeback_store_post_write.bank = side_now_q.var_bank;
    writeback_store_post_write.col_block = side_now_q.col_block;
    writeback_store_post_write.post = post_var;
  end

  // Tell issue the state of the next cycle apart from its own openings, so that it can register
  // which entries of a layer are written back
  always_comb begin
    for (int a = 0; a < NUM_ACC; a++) begin
      ready_next[a] = (read_writeback_ready.valid && (read_writeback_ready.acc == 1'(a))) ||
          (ready_q[a] && !closed[a]);
      writeback_issue_busy_next[a] = busy_q[a] - 2'(closed[a]);
    end
  end

  assign writeback_issue_active_next = ready_next[select_next];
  assign writeback_issue_select_next = select_next;
  assign writeback_issue_index_next = index_next;
  assign writeback_lookup_addr = slot_next;
  assign writeback_issue_free = active;
  assign writeback_issue_free_slot = slot_now_q;
  assign writeback_top_retire_final = finalize && layer.retiring;
  assign writeback_check_acc = select_lane_q;
  assign writeback_top_done = layer_last;

endmodule
