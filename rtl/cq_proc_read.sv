// Window processor read stages

module cq_proc_read
  import cq_pkg::*;
  import cq_proc_pkg::*;
#(
    parameter bit SOFT_PRIORS = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_SIDES-1:0][WINDOW-1:0] commit_read_fold_hold,

    input logic         issue_read_request,
    input logic         issue_read_accept,
    input cq_edge_tag_t issue_read_tag,
    input cq_strength_t issue_read_strength,

    input cq_var_read_data_t store_read_var_data,
    input cq_prior_t         prior_read_value,
    // verilator lint_off UNUSEDSIGNAL
    // Only processor 0 reads FRESH soft blocks, and the others leave the bins out
    input cq_chan_word_t     bin_read_prior,
    // verilator lint_on UNUSEDSIGNAL

    output cq_chan_write_t read_store_chan_write,

    output cq_row_req_t        read_store_cmsg_req,
    input  cq_cmsg_read_data_t store_read_cmsg_data,

    output cq_row_req_t            read_store_syn_req,
    input  logic        [CIRC-1:0] store_read_syn_data,

    output logic                            read_edge_write,
    output logic          [EDGE_ADDR_W-1:0] read_edge_addr,
    output cq_post_word_t                   read_edge_v2c,
    output cq_edge_side_t                   read_edge_side,

    output cq_cn_update_t   read_check_update,
    output cq_cn_finish_t   read_check_finish,
    output cq_slot_map_t    read_writeback_slot,
    output cq_layer_ready_t read_writeback_ready,
    output logic            read_top_busy
);

  localparam int unsigned SCALED_W = PRIOR_W + STRENGTH_W + 2;
  localparam int unsigned PRIOR_SCALED_W = PRIOR_W + STRENGTH_W;
  localparam int unsigned SUM_W = POST_W + 3;
  localparam int unsigned FAR_MIN = 2 * MAG_MAX;
  localparam int unsigned NEAR_W = MAG_W + 3;
  localparam int unsigned SLOT_SPAN = 1 << SLOT_W;
  localparam int unsigned FINISH_PTR_W = $clog2(FINISH_DEPTH);

  cq_post_word_t                                       post_first;
  cq_chan_word_t                                       chan_first;
  logic signed     [    STRENGTH_W+1:0]                prior_weight;
  logic signed     [PRIOR_SCALED_W-1:0]                prior_scaled;

  logic                                                valid_r1_q;
  cq_edge_tag_t                                        tag_r1_q;
  cq_block_state_e                                     state_r1_q;
  cq_post_word_t                                       post_r1_q;
  cq_chan_word_t                                       chan_r1_q;
  logic signed     [PRIOR_SCALED_W-1:0]                prior_scaled_r1_q;
  cq_chan_word_t                                       soft_prior_r1_q;
  logic                                                refresh_r1;
  // Keep one copy of the strength per lane, because a single register fanning out to every
  // lane's product was the longest part of the refresh path
  (* keep *)cq_strength_t    [          CIRC-1:0]                strength_r1_q;
  cq_msg_word_t                                        message_r1;
  cq_chan_word_t                                       chan_back_r2;
  logic                                                chan_write_r2_q;
  logic signed     [          CIRC-1:0][     POST_W:0] base_r1;
  cq_chan_word_t                                       chan_new_r1;

  logic                                                valid_r2_q;
  cq_edge_tag_t                                        tag_r2_q;
  logic signed     [          CIRC-1:0][     POST_W:0] base_r2_q;
  cq_chan_word_t                                       chan_new_r2_q;
  cq_msg_word_t                                        message_r2_q;
  logic            [          CIRC-1:0][    MAG_W-1:0] magnitude_r2;
  cq_post_word_t                                       v2c_r2;

  logic            [          CIRC-1:0][    MAG_W-1:0] mag_r2;
  logic            [          CIRC-1:0]                sign_r2;

  logic                                                valid_r3_q;
  // verilator lint_off UNUSEDSIGNAL
  // The third stage reads only the tag fields of the check node and the layer notice
  cq_edge_tag_t                                        tag_r3_q;
  // verilator lint_on UNUSEDSIGNAL
  logic            [          CIRC-1:0][    MAG_W-1:0] mag_r3_q;
  logic            [          CIRC-1:0]                sign_r3_q;
  logic            [          CIRC-1:0]                syndrome_r3_q;

  logic            [     NUM_SIDES-1:0][SLOT_SPAN-1:0] fold_hold;
  logic                                                finish_r1;
  logic                                                finish_r2_q;
  logic                                                finish_r3_q;
  logic                                                defer_r2;
  logic                                                finish_waiting;
  cq_layer_ready_t [  FINISH_DEPTH-1:0]                pending_q;
  logic                                                pending_write;
  logic            [  FINISH_PTR_W-1:0]                pending_write_addr;
  logic            [  FINISH_PTR_W-1:0]                pending_read_addr;
  logic                                                pending_not_empty;
  logic                                                pending_full;
  logic            [FINISH_COUNT_W-1:0]                pending_free;
  logic            [FINISH_COUNT_W-1:0]                pending_level;
  logic                                                unused_pending;
  cq_layer_ready_t                                     pending_head;
  logic                                                launch;
  cq_layer_ready_t                                     launch_q;
  cq_layer_ready_t                                     finish_q;
  logic            [          CIRC-1:0]                finish_syndrome_q;
  cq_layer_ready_t                                     ready_r3;

  // Rotate variables onto check lanes as the block arrives, and start a FRESH block from the prior
  always_comb begin
    for (int k = 0; k < CIRC; k++) begin
      if (store_read_var_data.state == BLOCK_FRESH) begin
        post_first[k] = POST_W'(prior_read_value);
        chan_first[k] = prior_read_value;
      end else begin
        post_first[k] = store_read_var_data.post[SHIFT_W'(k)+issue_read_tag.shift];
        chan_first[k] = store_read_var_data.chan[SHIFT_W'(k)+issue_read_tag.shift];
      end
    end
  end

  // Rotate the soft priors with the variables. They stay apart from the block data until the
  // first stage, because a select in this cycle would lengthen the store read path.
  if (SOFT_PRIORS) begin : g_soft_rotate
    cq_chan_word_t soft_first;

    always_comb begin
      for (int k = 0; k < CIRC; k++) begin
        soft_first[k] = bin_read_prior[SHIFT_W'(k)+issue_read_tag.shift];
      end
    end

    always_ff @(posedge clk) begin
      if (issue_read_request && issue_read_tag.soft_measurement) begin
        soft_prior_r1_q <= soft_first;
      end
    end
  end else begin : g_soft_none
    assign soft_prior_r1_q = '0;
  end

  // Scale the prior once per block, so that each lane of the refresh adds one product. The
  // product (8 - strength) * prior lies within +-496, so ten bits hold it.
  assign prior_weight = (STRENGTH_W + 2)'(1 << STRENGTH_SHIFT) -
      (STRENGTH_W + 2)'(issue_read_strength);
  assign prior_scaled = PRIOR_SCALED_W'(prior_read_value) * PRIOR_SCALED_W'(prior_weight);

  // Capture the read data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r1_q <= 1'b0;
      tag_r1_q <= '0;
      state_r1_q <= BLOCK_FRESH;
      strength_r1_q <= '0;
    end else begin
      valid_r1_q <= issue_read_accept;
      if (issue_read_request) begin
        tag_r1_q <= issue_read_tag;
        state_r1_q <= store_read_var_data.state;
        strength_r1_q <= {CIRC{issue_read_strength}};
      end
    end
  end

  // Load on every request rather than on acceptance, because the store's ready comes late and
  // a refused read leaves the stage empty anyway
  always_ff @(posedge clk) begin
    if (issue_read_request) begin
      post_r1_q <= post_first;
      chan_r1_q <= chan_first;
      prior_scaled_r1_q <= prior_scaled;
    end
  end

  // Refresh the memory term of a STALE block. The posterior less the old channel term and the
  // new channel term go to the next stage apart, because adding them here as well made the
  // stage too long. A FRESH block passes its prior the same way, and a CURRENT block passes its
  // posterior with no channel term. A soft measurement block takes the soft prior when FRESH,
  // where P - L is 0, and is not refreshed when STALE, which then reads as CURRENT.
  assign refresh_r1 = (state_r1_q == BLOCK_STALE) && !tag_r1_q.soft_measurement;

  always_comb begin
    for (int k = 0; k < CIRC; k++) begin
      cq_post_t post;
      cq_prior_t chan;
      cq_prior_t clipped;
      cq_prior_t chan_new;
      logic signed [SCALED_W-1:0] scaled;
      post = cq_post_t'(post_r1_q[k]);
      chan = cq_prior_t'(chan_r1_q[k]);
      clipped = cq_prior_t'(saturate(SUM_W'(post), PRIOR_MAX));
      scaled = strength_r1_q[k] * clipped + SCALED_W'(prior_scaled_r1_q);
      chan_new = cq_prior_t'(saturate(SUM_W'(scaled >>> STRENGTH_SHIFT), PRIOR_MAX));

      // Select the refreshed term with a single flag, because it is the latest input
      if (refresh_r1) begin
        chan_new_r1[k] = chan_new;
      end else if (state_r1_q == BLOCK_FRESH) begin
        chan_new_r1[k] = (SOFT_PRIORS && tag_r1_q.soft_measurement) ? soft_prior_r1_q[k] : chan;
      end else begin
        chan_new_r1[k] = '0;
      end

      if ((state_r1_q != BLOCK_CURRENT) && !tag_r1_q.soft_measurement) begin
        base_r1[k] = (POST_W + 1)'(post) - (POST_W + 1)'(chan);
      end else if (state_r1_q == BLOCK_FRESH) begin
        base_r1[k] = '0;
      end else begin
        base_r1[k] = (POST_W + 1)'(post);
      end
    end
  end

  // Read the stored check message and find each lane's sign and minimum, which the second stage
  // selects, because the row arrives late in the cycle
  always_comb begin
    read_store_cmsg_req = '0;
    read_store_cmsg_req.valid = valid_r1_q;
    read_store_cmsg_req.bank = tag_r1_q.check_bank;
    read_store_cmsg_req.row = tag_r1_q.row;
    for (int k = 0; k < CIRC; k++) begin
      cq_cmsg_t message;
      message = store_read_cmsg_data.word[k];
      message_r1[k].first = store_read_cmsg_data.fresh ? '0 : message.min1;
      message_r1[k].second = store_read_cmsg_data.fresh ? '0 : message.min2;
      message_r1[k].use_second = (tag_r1_q.entry == message.index);
      message_r1[k].negative = !store_read_cmsg_data.fresh &&
          (message.parity ^ entry_sign(message.signs, tag_r1_q.entry));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r2_q <= 1'b0;
      tag_r2_q <= '0;
      chan_write_r2_q <= 1'b0;
    end else begin
      valid_r2_q <= valid_r1_q;
      if (valid_r1_q) begin
        tag_r2_q <= tag_r1_q;
        chan_write_r2_q <= (state_r1_q == BLOCK_FRESH) || refresh_r1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_r1_q) begin
      base_r2_q <= base_r1;
      chan_new_r2_q <= chan_new_r1;
      message_r2_q <= message_r1;
    end
  end

  // Add the new channel term and subtract the old message. The refreshed posterior clamps at
  // +-63 before the subtraction, so the sums are formed side by side and chosen by the range of
  // the posterior.
  always_comb begin
    for (int k = 0; k < CIRC; k++) begin
      magnitude_r2[k] = message_r2_q[k].use_second ? message_r2_q[k].second : message_r2_q[k].first;
    end
  end

  always_comb begin
    for (int k = 0; k < CIRC; k++) begin
      logic signed [SUM_W-1:0] message;
      logic signed [SUM_W-1:0] total;
      logic signed [SUM_W-1:0] difference;
      message = message_r2_q[k].negative ? -SUM_W'(magnitude_r2[k]) : SUM_W'(magnitude_r2[k]);
      total   = SUM_W'($signed(base_r2_q[k])) + SUM_W'(cq_prior_t'(chan_new_r2_q[k]));
      if (total > $signed(SUM_W'(POST_MAX))) begin
        difference = $signed(SUM_W'(POST_MAX)) - message;
      end else if (total < -$signed(SUM_W'(POST_MAX))) begin
        difference = -$signed(SUM_W'(POST_MAX)) - message;
      end else begin
        difference = SUM_W'($signed(base_r2_q[k])) + SUM_W'(cq_prior_t'(chan_new_r2_q[k])) -
            message;
      end
      v2c_r2[k] = saturate(difference, POST_MAX);
    end
  end

  // Take the magnitude and sign for the check node apart from the sum above, because this path
  // runs on through the check node. A posterior at least twice the largest magnitude away from
  // zero gives the largest magnitude and its own sign whatever the old message, and the clamp
  // never acts below that, so the other case needs only a narrow difference.
  always_comb begin
    for (int k = 0; k < CIRC; k++) begin
      logic signed [ SUM_W-1:0] total;
      logic signed [NEAR_W-1:0] message;
      logic signed [NEAR_W-1:0] near_difference;
      logic signed [NEAR_W-1:0] near_negated;
      logic        [NEAR_W-1:0] near_size;
      logic                     far;
      total = SUM_W'($signed(base_r2_q[k])) + SUM_W'(cq_prior_t'(chan_new_r2_q[k]));
      far = (total >= $signed(SUM_W'(FAR_MIN))) || (total <= -$signed(SUM_W'(FAR_MIN)));
      message = message_r2_q[k].negative ? -NEAR_W'(magnitude_r2[k]) : NEAR_W'(magnitude_r2[k]);
      near_difference = NEAR_W'(base_r2_q[k]) + NEAR_W'(cq_prior_t'(chan_new_r2_q[k])) - message;
      near_negated = message - NEAR_W'(base_r2_q[k]) - NEAR_W'(cq_prior_t'(chan_new_r2_q[k]));
      near_size = near_difference[NEAR_W-1] ? near_negated : near_difference;
      sign_r2[k] = far ? total[SUM_W-1] : near_difference[NEAR_W-1];
      mag_r2[k] = (far || (near_size > NEAR_W'(MAG_MAX))) ? MAG_W'(MAG_MAX) : MAG_W'(near_size);
    end
  end

  // Write the channel term back in variable order on a first read. The write leaves from the
  // second stage, so that it starts at a register.
  always_comb begin
    for (int v = 0; v < CIRC; v++) begin
      chan_back_r2[v] = chan_new_r2_q[SHIFT_W'(v)-tag_r2_q.shift];
    end
    read_store_chan_write = '0;
    read_store_chan_write.valid = valid_r2_q && chan_write_r2_q;
    read_store_chan_write.bank = tag_r2_q.var_bank;
    read_store_chan_write.col_block = tag_r2_q.col_block;
    read_store_chan_write.chan = chan_back_r2;
  end

  // Decide the finish with the last entry in the first stage. The layer finishes with that entry
  // only when no earlier finish waits and no fold is owed to its check round. The hold is looked
  // at a cycle ahead of the syndrome read, so that a fold written in the cycle the hold falls is
  // read back.
  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_fold_side
    assign fold_hold[side] = SLOT_SPAN'(commit_read_fold_hold[side]);
  end

  assign defer_r2 = valid_r2_q && tag_r2_q.last && !finish_r2_q;
  assign finish_waiting = pending_not_empty || defer_r2;
  assign finish_r1 = tag_r1_q.last && !finish_waiting &&
      !fold_hold[tag_r1_q.check_bank.side][tag_r1_q.check_bank.slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_r2_q <= 1'b0;
      finish_r3_q <= 1'b0;
    end else begin
      if (valid_r1_q) begin
        finish_r2_q <= finish_r1;
      end
      if (valid_r2_q) begin
        finish_r3_q <= finish_r2_q;
      end
    end
  end

  // Queue the layers whose finish waits, in layer order
  cq_fifo_ctrl #(
      .DEPTH(FINISH_DEPTH)
  ) u_pending_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (1'b0),
      .push        (defer_r2),
      .pop         (launch),
      .write_enable(pending_write),
      .write_addr  (pending_write_addr),
      .read_addr   (pending_read_addr),
      .not_empty   (pending_not_empty),
      .full        (pending_full),
      .free        (pending_free),
      .level       (pending_level)
  );

  assign unused_pending = ^{pending_full, pending_free, pending_level};
  assign pending_head = pending_q[pending_read_addr];
  assign launch = pending_not_empty &&
      !fold_hold[pending_head.check_bank.side][pending_head.check_bank.slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (pending_write) begin
      pending_q[pending_write_addr].valid <= 1'b1;
      pending_q[pending_write_addr].acc <= tag_r2_q.acc;
      pending_q[pending_write_addr].retiring <= tag_r2_q.retiring;
      pending_q[pending_write_addr].live_count <= tag_r2_q.live_count;
      pending_q[pending_write_addr].check_bank <= tag_r2_q.check_bank;
      pending_q[pending_write_addr].row <= tag_r2_q.row;
    end
  end

  // Read the syndrome of a waiting layer in the cycle after its hold is seen clear, and finish it
  // in the next
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_q <= '0;
      finish_q <= '0;
    end else begin
      launch_q <= launch ? pending_head : '0;
      finish_q <= launch_q;
    end
  end

  always_ff @(posedge clk) begin
    if (launch_q.valid) begin
      finish_syndrome_q <= store_read_syn_data;
    end
  end

  // Read the syndrome with the finishing entry or for a waiting layer. The two never meet, because
  // a layer finishes with its last entry only while no finish waits.
  always_comb begin
    read_store_syn_req = '0;
    if (valid_r2_q && tag_r2_q.last && finish_r2_q) begin
      read_store_syn_req.valid = 1'b1;
      read_store_syn_req.bank  = tag_r2_q.check_bank;
      read_store_syn_req.row   = tag_r2_q.row;
    end else begin
      read_store_syn_req.valid = launch_q.valid;
      read_store_syn_req.bank  = launch_q.check_bank;
      read_store_syn_req.row   = launch_q.row;
    end
  end

  // Store the edge and note its slot for write-back
  assign read_edge_write = valid_r2_q;
  assign read_edge_addr  = tag_r2_q.edge_slot;
  assign read_edge_v2c   = v2c_r2;

  always_comb begin
    read_edge_side = '0;
    read_edge_side.entry = tag_r2_q.entry;
    read_edge_side.var_bank = tag_r2_q.var_bank;
    read_edge_side.col_block = tag_r2_q.col_block;
    read_edge_side.shift = tag_r2_q.shift;

    read_writeback_slot = '0;
    read_writeback_slot.valid = valid_r2_q;
    read_writeback_slot.acc = tag_r2_q.acc;
    read_writeback_slot.rank = tag_r2_q.rank;
    read_writeback_slot.edge_slot = tag_r2_q.edge_slot;
  end

  // Register the check-node update, because the magnitude forming and the minimum compare did not
  // fit in one cycle. The layer notice to write-back moves with it, so that write-back never reads
  // an accumulator before the layer's last update has landed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r3_q <= 1'b0;
      tag_r3_q   <= '0;
    end else begin
      valid_r3_q <= valid_r2_q;
      if (valid_r2_q) begin
        tag_r3_q <= tag_r2_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_r2_q) begin
      mag_r3_q <= mag_r2;
      sign_r3_q <= sign_r2;
      syndrome_r3_q <= store_read_syn_data;
    end
  end

  // Feed the check node and write-back from the third stage
  always_comb begin
    read_check_update = '0;
    read_check_update.valid = valid_r3_q;
    read_check_update.acc = tag_r3_q.acc;
    read_check_update.first = tag_r3_q.first;
    read_check_update.finish = tag_r3_q.last && finish_r3_q;
    read_check_update.entry = tag_r3_q.entry;
    read_check_update.mag = mag_r3_q;
    read_check_update.sign = sign_r3_q;
    read_check_update.syndrome = syndrome_r3_q;

    read_check_finish = '0;
    read_check_finish.valid = finish_q.valid;
    read_check_finish.acc = finish_q.acc;
    read_check_finish.syndrome = finish_syndrome_q;

    ready_r3 = '0;
    ready_r3.valid = valid_r3_q && tag_r3_q.last && finish_r3_q;
    ready_r3.acc = tag_r3_q.acc;
    ready_r3.retiring = tag_r3_q.retiring;
    ready_r3.live_count = tag_r3_q.live_count;
    ready_r3.check_bank = tag_r3_q.check_bank;
    ready_r3.row = tag_r3_q.row;
  end

  // Tell write-back that a layer is finished, from the third stage or from a waiting finish
  assign read_writeback_ready = ready_r3.valid ? ready_r3 : finish_q;

  // Leave the third stage and the finish out of the issue barrier, because they make no store
  // access. A layer on the oldest check round is held by its message write instead. A waiting
  // finish holds the barrier, so that no layer of a slot finishes after the shift that ends it.
  assign read_top_busy = valid_r1_q || valid_r2_q || pending_not_empty || launch_q.valid;

endmodule
