// Window processor

module cq_window_proc
  import cq_pkg::*;
  import cq_proc_pkg::*;
#(
    parameter int unsigned PROC_INDEX = 0
) (
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // Priors and code dimensions are used elsewhere
    input  cq_cfg_active_t  cfg_proc_active,
    // verilator lint_on UNUSEDSIGNAL
    input  cq_seq_proc_t    seq_proc_ctrl,
    output cq_proc_status_t proc_seq_status,

    input logic [NUM_SIDES-1:0][WINDOW-1:0] commit_proc_fold_hold,
    input logic [NUM_SIDES-1:0][WINDOW-1:0] commit_proc_post_hold,

    output logic              [NUM_BANKS-1:0] proc_store_read_banks,
    output cq_var_read_req_t                  proc_store_var_req,
    input  logic                              store_proc_var_ready,
    input  cq_var_read_data_t                 store_proc_var_data,
    input  cq_prior_t                         prior_proc_value,
    input  cq_chan_word_t                     bin_proc_prior,
    output cq_chan_write_t                    proc_store_chan_write,
    output cq_post_write_t                    proc_store_post_write,

    output cq_row_req_t        proc_store_cmsg_req,
    input  cq_cmsg_read_data_t store_proc_cmsg_data,
    output cq_cmsg_write_t     proc_store_cmsg_write,

    output cq_row_req_t            proc_store_syn_req,
    input  logic        [CIRC-1:0] store_proc_syn_data
);

  localparam bit SOFT_PRIORS = (PROC_INDEX == 0);
  localparam int unsigned FIRST_READ_POS = SPAN * PROC_INDEX;
  localparam int unsigned LAST_READ_POS = (FIRST_READ_POS + SPAN + COUPLING - 1 < WINDOW) ?
      FIRST_READ_POS + SPAN + COUPLING - 1 : WINDOW - 1;

  logic            [    NUM_BANKS-1:0]      read_banks;
  logic                                     read_side;
  cq_layer_t                                walk_issue_layer;
  logic                                     walk_issue_valid;
  logic                                     issue_walk_pop;
  logic                                     walk_top_busy;
  cq_layer_t                                walk_issue_next_layer;
  logic                                     walk_issue_next_valid;
  cq_layer_t                                walk_issue_push_layer;
  logic                                     walk_issue_push;
  cq_layer_t       [              1:0]      walk_issue_queue;
  logic                                     walk_issue_read_ptr;
  logic                                     issue_top_busy;

  logic                                     issue_read_accept;
  cq_edge_tag_t                             issue_read_tag;
  cq_strength_t                             issue_read_strength;
  logic                                     issue_top_open;

  logic                                     read_edge_write;
  logic            [  EDGE_ADDR_W-1:0]      read_edge_addr;
  cq_post_word_t                            read_edge_v2c;
  cq_edge_side_t                            read_edge_side;
  cq_cn_update_t                            read_check_update;
  cq_cn_finish_t                            read_check_finish;
  cq_layer_ready_t                          read_writeback_ready;
  logic                                     read_top_busy;

  logic            [  EDGE_ADDR_W-1:0]      writeback_lookup_addr;
  cq_post_word_t                            edge_writeback_v2c;
  cq_edge_side_t                            edge_writeback_side;
  logic            [         CIRC-1:0]      writeback_check_acc;
  cq_cmsg_word_t                            check_writeback_word;
  cq_cmsg_word_t   [      NUM_ACC-1:0]      check_writeback_acc_words;
  logic            [      NUM_ACC-1:0]      writeback_issue_acc_free;
  logic            [      NUM_ACC-1:0][1:0] writeback_issue_busy_next;
  logic                                     writeback_issue_active_next;
  logic                                     writeback_issue_select_next;
  logic            [      COUNT_W-1:0]      writeback_issue_index_next;
  logic                                     writeback_issue_free;
  logic            [  EDGE_ADDR_W-1:0]      writeback_issue_free_slot;
  logic                                     writeback_top_retire_final;
  cq_slot_map_t                             read_writeback_slot;
  logic            [LAYER_COUNT_W-1:0]      retire_opened_q;
  logic            [LAYER_COUNT_W-1:0]      retire_finalized_q;
  logic                                     writeback_top_done;

  logic                                     phase_open_q;
  logic            [LAYER_COUNT_W-1:0]      layers_opened_q;
  logic            [LAYER_COUNT_W-1:0]      layers_done_q;
  logic            [              1:0]      drain_count_q;
  logic            [LAYER_COUNT_W-1:0]      drain_head_q;
  logic            [LAYER_COUNT_W-1:0]      drain_tail_q;
  logic                                     issued;
  logic                                     drained;

  // Claim the banks of the valid rounds this processor can read in the phase, on its own side.
  // Only valid positions count, because positions not yet filled after reset repeat slot 0.
  assign read_side = proc_side(PROC_INDEX, seq_proc_ctrl.phase);

  always_comb begin
    read_banks = '0;
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int slot = 0; slot < WINDOW; slot++) begin
        for (int pos = FIRST_READ_POS; pos <= LAST_READ_POS; pos++) begin
          read_banks[side*WINDOW+slot] |= (read_side == 1'(side)) &&
              seq_proc_ctrl.window[pos].valid && (seq_proc_ctrl.window[pos].slot == SLOT_W'(slot));
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proc_store_read_banks <= '0;
    end else if (seq_proc_ctrl.start) begin
      proc_store_read_banks <= read_banks;
    end
  end

  // Walk the layers of the phase
  cq_proc_walk #(
      .PROC_INDEX(PROC_INDEX)
  ) u_walk (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_walk_row         (cfg_proc_active.row),
      .seq_walk_ctrl        (seq_proc_ctrl),
      .issue_walk_pop       (issue_walk_pop),
      .walk_issue_layer     (walk_issue_layer),
      .walk_issue_valid     (walk_issue_valid),
      .walk_issue_next_layer(walk_issue_next_layer),
      .walk_issue_next_valid(walk_issue_next_valid),
      .walk_issue_push_layer(walk_issue_push_layer),
      .walk_issue_push      (walk_issue_push),
      .walk_issue_queue     (walk_issue_queue),
      .walk_issue_read_ptr  (walk_issue_read_ptr),
      .walk_top_busy        (walk_top_busy)
  );

  // Issue one circulant per cycle
  cq_proc_issue u_issue (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .cfg_issue_row              (cfg_proc_active.row),
      .cfg_issue_strength         (cfg_proc_active.strength),
      .seq_issue_window           (seq_proc_ctrl.window),
      .walk_issue_layer           (walk_issue_layer),
      .walk_issue_valid           (walk_issue_valid),
      .walk_issue_next_layer      (walk_issue_next_layer),
      .walk_issue_next_valid      (walk_issue_next_valid),
      .walk_issue_push_layer      (walk_issue_push_layer),
      .walk_issue_push            (walk_issue_push),
      .walk_issue_queue           (walk_issue_queue),
      .walk_issue_read_ptr        (walk_issue_read_ptr),
      .issue_walk_pop             (issue_walk_pop),
      .writeback_issue_acc_free   (writeback_issue_acc_free),
      .writeback_issue_busy_next  (writeback_issue_busy_next),
      .writeback_issue_active_next(writeback_issue_active_next),
      .writeback_issue_select_next(writeback_issue_select_next),
      .writeback_issue_index_next (writeback_issue_index_next),
      .writeback_issue_free       (writeback_issue_free),
      .writeback_issue_free_slot  (writeback_issue_free_slot),
      .issue_store_var_req        (proc_store_var_req),
      .store_issue_var_ready      (store_proc_var_ready),
      .issue_read_accept          (issue_read_accept),
      .issue_read_tag             (issue_read_tag),
      .issue_read_strength        (issue_read_strength),
      .issue_top_busy             (issue_top_busy),
      .issue_top_open             (issue_top_open)
  );

  // Refresh, rotate and subtract. Only processor 0 reads FRESH soft blocks, so only it builds the
  // soft prior path.
  cq_proc_read #(
      .SOFT_PRIORS(SOFT_PRIORS)
  ) u_read (
      .clk                  (clk),
      .rst_n                (rst_n),
      .commit_read_fold_hold(commit_proc_fold_hold | commit_proc_post_hold),
      .issue_read_request   (proc_store_var_req.valid),
      .issue_read_accept    (issue_read_accept),
      .issue_read_tag       (issue_read_tag),
      .issue_read_strength  (issue_read_strength),
      .store_read_var_data  (store_proc_var_data),
      .prior_read_value     (prior_proc_value),
      .bin_read_prior       (bin_proc_prior),
      .read_store_chan_write(proc_store_chan_write),
      .read_store_cmsg_req  (proc_store_cmsg_req),
      .store_read_cmsg_data (store_proc_cmsg_data),
      .read_store_syn_req   (proc_store_syn_req),
      .store_read_syn_data  (store_proc_syn_data),
      .read_edge_write      (read_edge_write),
      .read_edge_addr       (read_edge_addr),
      .read_edge_v2c        (read_edge_v2c),
      .read_edge_side       (read_edge_side),
      .read_check_update    (read_check_update),
      .read_check_finish    (read_check_finish),
      .read_writeback_slot  (read_writeback_slot),
      .read_writeback_ready (read_writeback_ready),
      .read_top_busy        (read_top_busy)
  );

  // Edge buffer
  cq_ram_1r1w #(
      .WIDTH($bits(cq_post_word_t)),
      .DEPTH(EDGE_DEPTH)
  ) u_edge_v2c (
      .clk  (clk),
      .we   (read_edge_write),
      .waddr(read_edge_addr),
      .wdata(read_edge_v2c),
      .raddr(writeback_lookup_addr),
      .rdata(edge_writeback_v2c)
  );

  cq_ram_1r1w #(
      .WIDTH($bits(cq_edge_side_t)),
      .DEPTH(EDGE_DEPTH)
  ) u_edge_side (
      .clk  (clk),
      .we   (read_edge_write),
      .waddr(read_edge_addr),
      .wdata(read_edge_side),
      .raddr(writeback_lookup_addr),
      .rdata(edge_writeback_side)
  );

  // Check node accumulators
  cq_proc_check u_check (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cfg_check_norm           (cfg_proc_active.norm),
      .read_check_update        (read_check_update),
      .read_check_finish        (read_check_finish),
      .writeback_check_acc      (writeback_check_acc),
      .check_writeback_word     (check_writeback_word),
      .check_writeback_acc_words(check_writeback_acc_words)
  );

  // Write back in table order
  cq_proc_writeback u_writeback (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .issue_writeback_open       (issue_top_open),
      .issue_writeback_open_acc   (issue_read_tag.acc),
      .read_writeback_slot        (read_writeback_slot),
      .read_writeback_ready       (read_writeback_ready),
      .writeback_lookup_addr      (writeback_lookup_addr),
      .edge_writeback_v2c         (edge_writeback_v2c),
      .edge_writeback_side        (edge_writeback_side),
      .writeback_check_acc        (writeback_check_acc),
      .check_writeback_word       (check_writeback_word),
      .check_writeback_acc_words  (check_writeback_acc_words),
      .writeback_store_cmsg_write (proc_store_cmsg_write),
      .writeback_store_post_write (proc_store_post_write),
      .writeback_issue_acc_free   (writeback_issue_acc_free),
      .writeback_issue_busy_next  (writeback_issue_busy_next),
      .writeback_issue_active_next(writeback_issue_active_next),
      .writeback_issue_select_next(writeback_issue_select_next),
      .writeback_issue_index_next (writeback_issue_index_next),
      .writeback_issue_free       (writeback_issue_free),
      .writeback_issue_free_slot  (writeback_issue_free_slot),
      .writeback_top_retire_final (writeback_top_retire_final),
      .writeback_top_done         (writeback_top_done)
  );

  // Hold the issue barrier until the message of a layer on the oldest check round has landed.
  // A shift right after the barrier marks that slot's rows FRESH, and a later write would undo it.
  assign issued = phase_open_q && !walk_top_busy && !issue_top_busy && !read_top_busy &&
      (retire_finalized_q == retire_opened_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_open_q <= 1'b0;
    end else if (seq_proc_ctrl.start) begin
      phase_open_q <= 1'b1;
    end else if (issued) begin
      phase_open_q <= 1'b0;
    end
  end

  // Count layers opened and written back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layers_opened_q <= '0;
      layers_done_q <= '0;
      retire_opened_q <= '0;
      retire_finalized_q <= '0;
    end else begin
      if (issue_top_open && issue_read_tag.retiring) begin
        retire_opened_q <= retire_opened_q + 1'b1;
      end
      if (writeback_top_retire_final) begin
        retire_finalized_q <= retire_finalized_q + 1'b1;
      end
      if (issue_top_open) begin
        layers_opened_q <= layers_opened_q + 1'b1;
      end
      if (writeback_top_done) begin
        layers_done_q <= layers_done_q + 1'b1;
      end
    end
  end

  // Queue the drain targets of up to two phases
  assign drained = (drain_count_q != 2'd0) && (drain_head_q == layers_done_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_count_q <= '0;
      drain_head_q  <= '0;
      drain_tail_q  <= '0;
    end else begin
      if (issued != drained) begin
        drain_count_q <= issued ? drain_count_q + 1'b1 : drain_count_q - 1'b1;
      end
      if (issued && ((drain_count_q == 2'd0) || ((drain_count_q == 2'd1) && drained))) begin
        drain_head_q <= layers_opened_q;
      end else if (drained) begin
        drain_head_q <= drain_tail_q;
      end
      if (issued && (drain_count_q != 2'd0)) begin
        drain_tail_q <= layers_opened_q;
      end
    end
  end

  always_comb begin
    proc_seq_status = '0;
    proc_seq_status.issued = issued;
    proc_seq_status.drained = drained;
  end

endmodule
