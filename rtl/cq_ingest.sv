// Syndrome stream ingest

module cq_ingest
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Syndrome stream
    input  logic [AXIS_W-1:0] s_axis_tdata,
    input  logic              s_axis_tvalid,
    output logic              s_axis_tready,
    input  logic              s_axis_tlast,

    input cq_clear_t seq_ingest_clear,

    // Round FIFO head
    output logic            ingest_seq_head_valid,
    output cq_round_entry_t ingest_seq_head,
    input  logic            seq_ingest_pop,

    // Bins of the entry popped in the previous cycle
    output cq_round_bins_t ingest_bin_bins,

    output cq_event_t ingest_regs_event
);

  localparam int unsigned QUEUE_LEVEL_W = $clog2(ROUND_FIFO_DEPTH + 1);
  localparam int unsigned BEAT_W = $clog2(BEATS_PER_SOFT_ROUND);
  localparam int unsigned ENTRY_BITS = $bits(cq_round_entry_t);
  localparam int unsigned QUEUE_ADDR_W = $clog2(ROUND_FIFO_DEPTH);
  localparam logic [BEAT_W-1:0] HARD_LAST_BEAT = BEAT_W'(BEATS_PER_ROUND - 1);
  localparam logic [BEAT_W-1:0] SOFT_LAST_BEAT = BEAT_W'(BEATS_PER_SOFT_ROUND - 1);

  // Stream framing state
  logic [BEAT_W-1:0] beat_index_q;
  logic last_index_q;
  logic skip_to_last_q;
  logic round_live_q;
  logic round_soft_q;
  logic [SEQ_W-1:0] round_seq_q;
  logic round_first_q;
  logic round_final_q;
  logic [AXIS_W-HEADER_W-1:0] beat0_syn_q;
  logic [AXIS_W-1:0] beat1_q;
  logic [AXIS_W-1:0] beat2_q;
  cq_round_bins_t bins_q;

  // Experiment state
  logic experiment_open_q;
  logic [EXP_W-1:0] experiment_q;
  logic [EXP_W-1:0] experiment_next_q;
  logic [SEQ_W-1:0] last_seq_q;
  logic [SEQ_W-1:0] expected_seq_q;
  logic [NUM_SIDES-1:0][CHECKS-1:0] prev_syn_q;

  // Clear, staging and events
  logic clear_active;
  logic clear_flush;
  logic [1:0] stage_count_q;
  cq_round_entry_t [1:0] stage_entry_q;
  logic [1:0] stage_kept;
  logic [1:0] stage_produced;
  cq_round_entry_t stage_first;
  cq_event_t event_q;

  // Round FIFO
  logic round_fifo_push;
  cq_round_entry_t round_fifo_push_entry;
  logic round_fifo_pop;
  logic [ENTRY_BITS-1:0] round_fifo_head;
  logic round_fifo_not_empty;
  logic round_fifo_full;
  logic [QUEUE_LEVEL_W-1:0] round_fifo_free;
  logic [QUEUE_LEVEL_W-1:0] round_fifo_level;
  logic unused_level;
  logic round_queue_write;
  logic [QUEUE_ADDR_W-1:0] round_queue_write_addr;
  logic [QUEUE_ADDR_W-1:0] round_queue_read_addr;
  logic [QUEUE_ADDR_W-1:0] round_queue_read_copy_q;
  logic [QUEUE_ADDR_W-1:0] round_queue_read_copy_step;

  // Beat decode
  logic beat_valid_q;
  logic [AXIS_W-1:0] beat_data_q;
  logic beat_last_q;
  logic beat_accept;
  logic header_beat;
  logic round_end;
  logic round_short;
  logic round_long;
  logic skip_end;
  logic next_soft;
  logic next_last_index;
  logic [SOFT_BIN_BEATS-1:0] bin_beat_load;
  // verilator lint_off UNUSEDSIGNAL
  // Reserved header bits are not checked
  cq_round_header_t beat_header;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // The reduced build carries fewer syndrome bits than three beats hold
  logic [ROUND_PAYLOAD_W-HEADER_W-1:0] round_payload;
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_SIDES-1:0][CHECKS-1:0] round_syn;

  // Round decisions
  logic header_gap;
  logic header_dropped;
  logic header_early_first;
  logic round_live;
  logic [EXP_W-1:0] round_experiment;
  logic [SEQ_W-1:0] round_last_good_seq;
  logic round_good;
  logic round_length_abort;

  // Produced entries
  logic entry_a_valid;
  cq_round_entry_t entry_a;
  logic entry_b_valid;
  cq_round_entry_t entry_b;

  // Accept beats only out of reset and outside a clear, with room for a marker and a round
  // beyond the entries staged in front of the FIFO and the two a registered beat may add
  assign clear_active = seq_ingest_clear.active;
  assign clear_flush = seq_ingest_clear.flush;
  assign s_axis_tready = rst_n && !clear_active &&
      ({1'b0, round_fifo_free} >= (QUEUE_LEVEL_W + 1)'(stage_count_q) +
       (QUEUE_LEVEL_W + 1)'({beat_valid_q, 1'b0}) + (QUEUE_LEVEL_W + 1)'(2));

  // Register the beat at the port, so that no port path reaches the round logic
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= s_axis_tvalid && s_axis_tready;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axis_tvalid && s_axis_tready) begin
      beat_data_q <= s_axis_tdata;
      beat_last_q <= s_axis_tlast;
    end
  end

  assign beat_accept = beat_valid_q && !clear_active;
  assign header_beat = beat_accept && !skip_to_last_q && (beat_index_q == '0);
  assign round_end = beat_accept && !skip_to_last_q && (beat_last_q || last_index_q);
  assign round_short = round_end && beat_last_q && !last_index_q;
  assign round_long = round_end && !beat_last_q;
  assign skip_end = beat_accept && skip_to_last_q && beat_last_q;

  // Assemble header and payload. The header fields come from the registers. A hard round
  // ends on its third beat, which is still on the beat register, and a soft round ends on its
  // last bin beat, so its third beat comes from beat2_q.
  assign beat_header = cq_round_header_t'(beat_data_q[HEADER_W-1:0]);
  assign round_payload = {round_soft_q ? beat2_q : beat_data_q, beat1_q, beat0_syn_q};
  assign round_syn = round_payload[NUM_SIDES*CHECKS-1:0];

  // Check the header against the open experiment
  assign header_early_first = header_beat && beat_header.first_round && experiment_open_q;
  assign header_gap = header_beat && !beat_header.first_round && experiment_open_q &&
      (beat_header.seq != expected_seq_q);
  assign header_dropped = header_beat && !beat_header.first_round && !experiment_open_q;

  // Track the round being assembled
  always_comb begin
    round_live = round_live_q;
    round_experiment = experiment_q;
    round_last_good_seq = last_seq_q;
    if (header_beat) begin
      round_live = beat_header.first_round || (experiment_open_q && !header_gap);
      if (beat_header.first_round) begin
        round_experiment = experiment_next_q;
        round_last_good_seq = '0;
      end
    end
  end

  assign round_length_abort = round_end && round_live && (round_short || round_long);
  assign round_good = round_end && round_live && !round_short && !round_long;

  // Form the header-time marker
  always_comb begin
    entry_a = '0;
    entry_a.abort_marker = 1'b1;
    entry_a.experiment = experiment_q;
    entry_a.seq = last_seq_q;
    entry_a.cause = header_gap ? CAUSE_GAP : CAUSE_EARLY_FIRST;
  end
  assign entry_a_valid = header_early_first || header_gap;

  // Form the end-of-round entry
  always_comb begin
    entry_b = '0;
    entry_b.experiment = round_experiment;
    if (round_good) begin
      entry_b.cause = CAUSE_NONE;
      entry_b.first_round = round_first_q;
      entry_b.final_round = round_final_q;
      entry_b.soft_round = round_soft_q;
      entry_b.seq = round_seq_q;
      entry_b.events = round_first_q ? round_syn : (round_syn ^ prev_syn_q);
    end else begin
      entry_b.abort_marker = 1'b1;
      entry_b.cause = round_short ? CAUSE_SHORT : CAUSE_LONG;
      entry_b.seq = round_last_good_seq;
    end
  end
  assign entry_b_valid = round_good || round_length_abort;

  // Stage produced entries in registers, because the FIFO write enable fans out widely
  assign round_fifo_push = (stage_count_q != '0) && !round_fifo_full && !clear_active;
  assign round_fifo_push_entry = stage_entry_q[0];
  assign stage_kept = stage_count_q - 2'(round_fifo_push);
  assign stage_produced = 2'(entry_a_valid) + 2'(entry_b_valid);
  assign stage_first = entry_a_valid ? entry_a : entry_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_count_q <= '0;
    end else if (clear_flush) begin
      stage_count_q <= '0;
    end else begin
      stage_count_q <= stage_kept + stage_produced;
    end
  end

  // Shift the staged entries with the push as the last select, because the push settles late
  // from the FIFO level and the clear, and fans out to every staged bit
  always_ff @(posedge clk) begin
    if (round_fifo_push) begin
      stage_entry_q[0] <= (stage_count_q == 2'd1) ? stage_first : stage_entry_q[1];
      stage_entry_q[1] <= (stage_count_q == 2'd1) ? entry_b : stage_first;
    end else begin
      stage_entry_q[0] <= (stage_count_q == '0) ? stage_first : stage_entry_q[0];
      stage_entry_q[1] <= (stage_count_q == '0) ? entry_b : stage_first;
    end
  end

  // Mark the coming beat as the last of its round's length, which the first beat sets
  assign next_soft = header_beat ? beat_header.soft_round : round_soft_q;
  assign next_last_index = next_soft ? (beat_index_q == SOFT_LAST_BEAT - BEAT_W'(1)) :
      (beat_index_q == HARD_LAST_BEAT - BEAT_W'(1));

  // Advance beat framing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q   <= '0;
      last_index_q   <= 1'b0;
      skip_to_last_q <= 1'b0;
      round_live_q   <= 1'b0;
      round_soft_q   <= 1'b0;
    end else if (clear_flush) begin
      beat_index_q   <= '0;
      last_index_q   <= 1'b0;
      skip_to_last_q <= 1'b0;
      round_live_q   <= 1'b0;
    end else if (beat_accept) begin
      if (skip_to_last_q) begin
        skip_to_last_q <= !skip_end;
      end else if (round_end) begin
        beat_index_q   <= '0;
        last_index_q   <= 1'b0;
        skip_to_last_q <= round_long;
        round_live_q   <= 1'b0;
      end else begin
        beat_index_q <= beat_index_q + BEAT_W'(1);
        last_index_q <= next_last_index;
        round_live_q <= round_live;
        round_soft_q <= next_soft;
      end
    end
  end

  // Capture the first two beats
  always_ff @(posedge clk) begin
    if (header_beat) begin
      round_seq_q   <= beat_header.seq;
      round_first_q <= beat_header.first_round;
      round_final_q <= beat_header.final_round;
      beat0_syn_q   <= beat_data_q[AXIS_W-1:HEADER_W];
    end
    if (beat_accept && !skip_to_last_q && (beat_index_q == BEAT_W'(1))) begin
      beat1_q <= beat_data_q;
    end
    if (beat_accept && !skip_to_last_q && (beat_index_q == BEAT_W'(2))) begin
      beat2_q <= beat_data_q;
    end
  end

  // Load the bins of each bin beat. A hard round never reaches a bin beat, and the bins of a
  // soft round stay until its entry is pushed, because the next bin beat comes at least four
  // decoded beats after that round's end.
  for (genvar beat = 0; beat < SOFT_BIN_BEATS; beat++) begin : g_bin_beat
    assign bin_beat_load[beat] = beat_accept && !skip_to_last_q &&
        (beat_index_q == BEAT_W'(BEATS_PER_ROUND + beat));
  end

  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_bin_side
    for (genvar var_index = 0; var_index < MEAS_VARS; var_index++) begin : g_bin
      localparam int unsigned PAYLOAD_BIT = side * SOFT_SIDE_BITS + var_index * SOFT_NIBBLE_W;

      always_ff @(posedge clk) begin
        if (bin_beat_load[PAYLOAD_BIT/AXIS_W]) begin
          bins_q[side][var_index] <= beat_data_q[PAYLOAD_BIT%AXIS_W+:SOFT_BIN_W];
        end
      end
    end
  end

  // Open and close experiments
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      experiment_open_q <= 1'b0;
      experiment_q <= '1;
      experiment_next_q <= '0;
      last_seq_q <= '0;
      expected_seq_q <= '0;
    end else if (clear_flush) begin
      experiment_open_q <= 1'b0;
    end else begin
      if (header_beat) begin
        experiment_open_q <= beat_header.first_round || (experiment_open_q && !header_gap);
      end
      if (round_length_abort || (round_good && round_final_q)) begin
        experiment_open_q <= 1'b0;
      end
      if (header_beat && beat_header.first_round) begin
        experiment_q <= experiment_next_q;
        experiment_next_q <= experiment_next_q + EXP_W'(1);
        last_seq_q <= '0;
      end
      if (round_good) begin
        last_seq_q <= round_seq_q;
        expected_seq_q <= round_seq_q + SEQ_W'(1);
      end
    end
  end

  // Keep the last good syndromes
  always_ff @(posedge clk) begin
    if (round_good) begin
      prev_syn_q <= round_syn;
    end
  end

  assign round_fifo_pop = seq_ingest_pop;

  // Round queue: one pointer set for the entries and their bins
  cq_fifo_ctrl #(
      .DEPTH(ROUND_FIFO_DEPTH)
  ) u_round_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear_flush),
      .push        (round_fifo_push),
      .pop         (round_fifo_pop),
      .write_enable(round_queue_write),
      .write_addr  (round_queue_write_addr),
      .read_addr   (round_queue_read_addr),
      .not_empty   (round_fifo_not_empty),
      .full        (round_fifo_full),
      .free        (round_fifo_free),
      .level       (round_fifo_level)
  );

  cq_ram_1r1w #(
      .WIDTH(ENTRY_BITS),
      .DEPTH(ROUND_FIFO_DEPTH)
  ) u_round_ram (
      .clk  (clk),
      .we   (round_queue_write),
      .waddr(round_queue_write_addr),
      .wdata(round_fifo_push_entry),
      .raddr(round_queue_read_addr),
      .rdata(round_fifo_head)
  );

  // Step a copy of the read pointer for the bin array. The register file macros' address pins
  // load the pointer heavily, and the round queue's head select runs from it into the
  // sequencer. The copy steps on its own value so that synthesis keeps it apart.
  assign round_queue_read_copy_step =
      (round_queue_read_copy_q == QUEUE_ADDR_W'(ROUND_FIFO_DEPTH - 1)) ? '0 :
      round_queue_read_copy_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_queue_read_copy_q <= '0;
    end else if (round_fifo_pop && round_fifo_not_empty) begin
      round_queue_read_copy_q <= round_queue_read_copy_step;
    end
  end

  // Read the head's bins whenever there is a head, so that the pop, which is decided late in
  // the cycle, never reaches the RAM pins. The word read in a pop cycle is the popped entry's.
  cq_ram_1r1w_reg #(
      .WIDTH(ROUND_BINS_W),
      .DEPTH(ROUND_FIFO_DEPTH)
  ) u_bin_ram (
      .clk  (clk),
      .we   (round_queue_write),
      .waddr(round_queue_write_addr),
      .wdata(bins_q),
      .re   (round_fifo_not_empty),
      .raddr(round_queue_read_copy_q),
      .rdata(ingest_bin_bins)
  );

  assign unused_level = ^round_fifo_level;

  assign ingest_seq_head_valid = round_fifo_not_empty && !clear_active;
  assign ingest_seq_head = cq_round_entry_t'(round_fifo_head);

  // Register the counted events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q <= '0;
      event_q.round_accepted <= round_good;
      event_q.error[ERR_GAP] <= header_gap;
      event_q.error[ERR_SHORT] <= round_length_abort && round_short;
      event_q.error[ERR_LONG] <= round_length_abort && round_long;
      event_q.error[ERR_EARLY_FIRST] <= header_early_first;
      event_q.error[ERR_DROPPED_ROUND] <= header_dropped;
    end
  end

  assign ingest_regs_event = event_q;

endmodule
