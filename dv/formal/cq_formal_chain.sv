// Chain proof harness

module cq_formal_chain
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [AXIS_W-1:0] s_axis_tdata,
    input logic              s_axis_tvalid,
    input logic              s_axis_tlast,

    input logic                    apb_psel,
    input logic                    apb_penable,
    input logic                    apb_pwrite,
    input logic [  APB_ADDR_W-1:0] apb_paddr,
    input logic [  APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_DATA_W/8-1:0] apb_pstrb,
    input logic [             2:0] apb_pprot,

    input logic                m_axi_awready,
    input logic                m_axi_wready,
    input logic [AXI_ID_W-1:0] m_axi_bid,
    input logic [         1:0] m_axi_bresp,
    input logic                m_axi_bvalid,

    input logic ff_ready
);

  // Processor latency bounds assumed by the flush and clear proofs, as wait counts
  localparam int unsigned ISSUE_MAX = PROC_ISSUE_LIMIT - 1;
  localparam int unsigned DRAIN_MAX = PROC_DRAIN_LIMIT - 1;
  localparam int unsigned LATENCY_W = 8;
  localparam int unsigned EXPECT_COUNT_W = 4;

  `include "cq_formal_top.svh"

`ifdef CQ_FORMAL_LATENCY
  // A bank with the post-processor on may hold a phase until its correction folds land, so its
  // issue wait grows by POST_D_LIMIT, as the processor checker allows
  logic [LATENCY_W-1:0] issue_max;

  assign issue_max = u_top.cfg_core_active.post.enable ? LATENCY_W'(ISSUE_MAX + POST_D_LIMIT) :
      LATENCY_W'(ISSUE_MAX);
`endif

  // Ingest head: a round queue that holds its head until popped, emptied by a clear
  logic                        head_valid_q;
  logic                        pop_q;
  logic                        stream_open_q;
  logic            [EXP_W-1:0] stream_experiment_q;
  logic            [EXP_W-1:0] stream_next_q;
  logic            [SEQ_W-1:0] stream_seq_q;
  logic                        stream_cleared_q;
  logic                        clear_active_q;
  cq_round_entry_t             head;

  assign head = u_top.ingest_seq_head;

  cq_formal_stream #(
      .CLEARS(1'b1)
  ) u_stream (
      .clk                (clk),
      .started            (started_q),
      .rst_n_sync         (u_top.rst_n_sync),
      .head_valid         (u_top.ingest_seq_head_valid),
      .head               (head),
      .pop                (u_top.seq_ingest_pop),
      .clear              (u_top.seq_core_clear),
      .head_valid_q       (head_valid_q),
      .pop_q              (pop_q),
      .stream_open_q      (stream_open_q),
      .stream_experiment_q(stream_experiment_q),
      .stream_next_q      (stream_next_q),
      .stream_seq_q       (stream_seq_q),
      .stream_cleared_q   (stream_cleared_q),
      .clear_active_q     (clear_active_q)
  );

  // Registers: a soft clear is a one-cycle pulse out of reset, never while a clear is active
  always_comb begin
    if (!started_q || !u_top.rst_n_sync || clear_active_q) begin
      assume (!u_top.regs_core_ctrl.soft_clear);
    end
`ifdef CQ_FORMAL_FAIR
    assume (!u_top.regs_core_ctrl.soft_clear);
    assume (u_top.regs_core_ctrl.enable);
`endif
  end

  // Shifts since reset, saturating, for the induction strengthening
  logic [3:0] shifts_q;

  always_ff @(posedge clk) begin
    if (!u_top.rst_n_sync) begin
      shifts_q <= '0;
    end else if (u_top.u_chain_seq.shift_fire && (shifts_q != '1)) begin
      shifts_q <= shifts_q + 1'b1;
    end
  end

  // Processors: one issued and one drained per started phase, drained after issued
  logic [NUM_PROC-1:0]                issue_owed_q;
  logic [NUM_PROC-1:0][          1:0] drain_owed_q;
  logic [NUM_PROC-1:0][LATENCY_W-1:0] issue_wait_q;
  logic [NUM_PROC-1:0][LATENCY_W-1:0] drain_wait_q;

  always_ff @(posedge clk) begin
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      if (!u_top.rst_n_sync) begin
        issue_owed_q[proc] <= 1'b0;
        drain_owed_q[proc] <= '0;
        issue_wait_q[proc] <= '0;
        drain_wait_q[proc] <= '0;
      end else begin
        if (u_top.seq_proc_ctrl.start) begin
          issue_owed_q[proc] <= 1'b1;
        end else if (u_top.proc_seq_status[proc].issued) begin
          issue_owed_q[proc] <= 1'b0;
        end
        drain_owed_q[proc] <= drain_owed_q[proc] + 2'(u_top.proc_seq_status[proc].issued) -
            2'(u_top.proc_seq_status[proc].drained);
        issue_wait_q[proc] <= issue_owed_q[proc] && !u_top.proc_seq_status[proc].issued ?
            issue_wait_q[proc] + 1'b1 : '0;
        drain_wait_q[proc] <= (drain_owed_q[proc] != '0) &&
            !u_top.proc_seq_status[proc].drained ? drain_wait_q[proc] + 1'b1 : '0;
      end
    end
  end

  always_comb begin
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      assume (!u_top.proc_seq_status[proc].issued || (issue_owed_q[proc] &&
                                                       !u_top.seq_proc_ctrl.start));
      assume (!u_top.proc_seq_status[proc].drained || (drain_owed_q[proc] != '0));
      assume (drain_owed_q[proc] != 2'd3);
`ifdef CQ_FORMAL_LATENCY
      assume (!issue_owed_q[proc] || u_top.proc_seq_status[proc].issued ||
              (issue_wait_q[proc] < issue_max));
      assume ((drain_owed_q[proc] == '0) || u_top.proc_seq_status[proc].drained ||
              (drain_wait_q[proc] < LATENCY_W'(DRAIN_MAX)));
`endif
    end
  end

`ifdef CQ_FORMAL_FAIR
  // Outputs taken at once, and no input behind the tracked final round
  always_comb begin
    assume (ff_ready);
    assume (u_top.dma_obs_record_ready);
    if (u_top.u_chain_props_checker.flush_track_q) begin
      assume (!u_top.ingest_seq_head_valid);
    end
  end
`endif

  // Induction strengthening: the design state agrees with the checker's tracking
  localparam int unsigned DESC_DEPTH = 4;
  localparam logic [2:0] ENGINE_IDLE = 3'd0;
  localparam logic [2:0] ENGINE_SYN = 3'd1;
  localparam logic [2:0] ENGINE_WALK = 3'd2;
  localparam logic [2:0] ENGINE_EMIT = 3'd3;
  localparam logic [2:0] ENGINE_RELEASE = 3'd4;
  localparam logic [ROW_W-1:0] ROW_LAST = ROW_W'(BLOCK_ROWS - 1);
  localparam logic [1:0] FRAME_IDLE = 2'd0;
  localparam logic [1:0] FRAME_OUT = 2'd3;

  typedef cq_seq_pos_t cq_track_pos_t;

  typedef struct packed {
    logic             round;
    logic [EXP_W-1:0] experiment;
    logic [SEQ_W-1:0] seq;
  } cq_track_slot_t;

  // Aliases into the design and the checker
  cq_track_pos_t  [        WINDOW-1:0] window;
  cq_track_pos_t  [        WINDOW-1:0] track;
  cq_track_pos_t  [               7:0] owed_results;
  cq_track_slot_t [        WINDOW-1:0] slot_tag;
  cq_retire_t     [    DESC_DEPTH-1:0] desc;
  logic           [EXPECT_COUNT_W-1:0] push_count;
  logic           [EXPECT_COUNT_W-1:0] commit_count;
  logic           [EXPECT_COUNT_W-1:0] record_count;
  logic           [EXPECT_COUNT_W-1:0] ff_count;
  logic           [        SLOT_W-1:0] next_slot;
  logic           [               2:0] engine;
  logic           [               1:0] desc_head;
  logic           [               2:0] desc_count;
  cq_retire_t                          head_desc;

  assign window = u_top.u_chain_seq.window_q;
  assign track = u_top.u_chain_props_checker.track_q;
  assign owed_results = u_top.u_chain_props_checker.expect_q;
  assign slot_tag = u_top.u_chain_props_checker.slot_tag_q;
  assign desc = u_top.u_commit.desc_q;
  assign push_count = u_top.u_chain_props_checker.push_count_q;
  assign commit_count = u_top.u_chain_props_checker.commit_count_q;
  assign record_count = u_top.u_chain_props_checker.record_count_q;
  assign ff_count = u_top.u_chain_props_checker.ff_count_q;
  assign next_slot = u_top.u_chain_props_checker.next_slot_q;
  assign engine = u_top.u_commit.state_q;
  assign desc_head = u_top.u_commit.head_q;
  assign desc_count = u_top.u_commit.count_q;
  assign head_desc = desc[desc_head];

  function automatic logic [SLOT_W-1:0] slot_after(input logic [SLOT_W-1:0] slot,
                                                   input int unsigned distance);
    return SLOT_W'((int'(slot) + distance) % WINDOW);
  endfunction

  function automatic cq_track_pos_t expect_at(input logic [EXPECT_COUNT_W-1:0] index);
    return owed_results[index[EXPECT_COUNT_W-2:0]];
  endfunction

  logic window_agrees;
  logic window_formed;
  logic stream_agrees;
  logic match_agrees;
  logic queue_agrees;
  logic queue_formed;
  logic [15:0] queue_terms;
  logic walk_agrees;
  logic owed_agrees;
  logic frame_agrees;
  logic credit_agrees;
  logic entries_sane;

  // Window, slot counter and flush state
  always_comb begin
    window_agrees = (u_top.u_chain_seq.next_slot_q == next_slot) &&
        (u_top.u_chain_seq.flushing_q == u_top.u_chain_props_checker.flushing_q) &&
        (window == track);
  end

  // Slots, slot tags and sequence numbers of the rounds in the window
  always_comb begin
    window_formed = 1'b1;
    if (shifts_q < 4'(WINDOW)) begin
      window_formed &= (next_slot == SLOT_W'(shifts_q));
    end
    for (int pos = 0; pos < WINDOW; pos++) begin
      if (4'(pos) >= shifts_q) begin
        window_formed &= (track[pos] == '0);
      end else begin
        window_formed &= (track[pos].slot == slot_after(next_slot, WINDOW - 1 - pos));
      end
      if (track[pos].occupied) begin
        window_formed &= (track[pos].slot == slot_after(next_slot, WINDOW - 1 - pos)) &&
            (slot_tag[track[pos].slot].round == !track[pos].abort_marker) &&
            (slot_tag[track[pos].slot].experiment == track[pos].experiment) &&
            (slot_tag[track[pos].slot].seq == track[pos].seq);
      end
      if (pos + 1 < WINDOW) begin
        if (track[pos].occupied && !track[pos].abort_marker && !track[pos].first_round) begin
          window_formed &= track[pos+1].occupied && !track[pos+1].abort_marker &&
              !track[pos+1].final_round &&
              (track[pos+1].experiment == track[pos].experiment) &&
              (track[pos+1].seq + 1'b1 == track[pos].seq) &&
              (track[pos+1].valid || !track[pos].valid);
        end
      end
    end
  end

  // Stream state follows the newest entry
  always_comb begin
    stream_agrees = (stream_next_q == stream_experiment_q + 1'b1);
    if (track[0].occupied && !track[0].abort_marker) begin
      stream_agrees &= (stream_experiment_q == track[0].experiment) &&
          (stream_seq_q == track[0].seq) && (stream_open_q == !track[0].final_round);
    end else if (track[0].occupied) begin
      stream_agrees &= !stream_open_q;
    end
    if (stream_cleared_q) begin
      stream_agrees &= !stream_open_q;
      for (int pos = 0; pos < WINDOW; pos++) begin
        stream_agrees &= !track[pos].occupied;
      end
    end
    if (stream_open_q) begin
      stream_agrees &= !u_top.u_chain_seq.flushing_q && track[0].occupied && !track[0].abort_marker && track[0].valid;
    end
    for (int pos = 0; pos < WINDOW; pos++) begin
      if (track[pos].occupied && ((stream_experiment_q - track[pos].experiment) > EXP_W'(pos))) begin
        stream_agrees = 1'b0;
      end
    end
  end

  // Marker comparison made a cycle early
  always_comb begin
    match_agrees = 1'b1;
    if (u_top.u_chain_seq.head_match_fresh_q && !u_top.seq_core_clear.active) begin
      match_agrees = u_top.ingest_seq_head_valid && head_valid_q && !pop_q;
      for (int pos = 0; pos < WINDOW; pos++) begin
        match_agrees &= (u_top.u_chain_seq.head_match_q[pos] ==
                         (window[pos].experiment == head.experiment));
      end
    end
    if (u_top.u_chain_seq.retire_push_q) begin
      match_agrees &= (u_top.u_chain_seq.u_seq_phase.stage_q == 1'b0);
    end
  end

  // Commit queue: its round and marker descriptors are the results still owed
  always_comb begin
    logic [EXPECT_COUNT_W-1:0] rank;
    logic emitted;
    cq_retire_t descriptor;
    cq_track_pos_t owed;
    emitted = (engine == ENGINE_RELEASE);
    owed = '0;
    rank = '0;
    queue_agrees = 1'b1;
    for (int i = 0; i < DESC_DEPTH; i++) begin
      descriptor = desc[2'(desc_head+2'(i))];
      if ((3'(i) < desc_count) && (descriptor.valid || descriptor.abort_marker) &&
          !((i == 0) && emitted)) begin
        owed = expect_at(commit_count + rank);
        queue_agrees &= (descriptor.experiment == owed.experiment) &&
            (descriptor.seq == owed.seq) && (descriptor.valid == owed.valid) &&
            (descriptor.abort_marker == owed.abort_marker) && (descriptor.cause == owed.cause) &&
            (descriptor.final_round == owed.final_round) && (descriptor.slot == owed.slot);
        rank = rank + 1'b1;
      end
    end
    if (u_top.u_chain_seq.retire_push_q && (track[WINDOW-1].valid || track[WINDOW-1].abort_marker)) begin
      queue_agrees &= (expect_at(commit_count + rank) == track[WINDOW-1]);
      rank = rank + 1'b1;
    end
    queue_agrees &= (commit_count + rank == push_count);
  end

  // Head descriptor's progress and live folds
  logic           [ NUM_SIDES-1:0] head_captured;
  logic           [ NUM_SIDES-1:0] head_walked_q;
  logic           [  COUPLING-1:0] head_live;
  logic                            memory3;

  assign memory3 = u_top.cfg_core_active.memory3;
  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_head_side
    assign head_captured[side] = u_top.u_commit.desc_captured_q[side][desc_head];
    assign head_walked_q[side] = u_top.u_commit.desc_walked_q[side][desc_head];
  end
  assign head_live = {head_desc.fold_live_3 && memory3, head_desc.fold_live_2, head_desc.fold_live_1};

  // Commit queue order, slots, drain flags and engine position
  always_comb begin
    cq_retire_t newest;
    logic [2:0] z_done;
    newest = desc[2'(u_top.u_commit.tail_q-1'b1)];
    z_done = '0;
    for (int i = 0; i < DESC_DEPTH; i++) begin
      if ((3'(i) < desc_count) && u_top.u_commit.desc_z_drained_q[2'(desc_head+2'(i))]) begin
        z_done = z_done + 1'b1;
      end
    end
    queue_terms = '1;
    queue_terms[0] = (desc_count <= 3'(DESC_DEPTH)) &&
        (2'(desc_head + 2'(desc_count)) == u_top.u_commit.tail_q) &&
        (u_top.u_commit.z_ptr_q == 2'(desc_head + 2'(z_done))) &&
        (u_top.u_commit.x_ptr_q == u_top.u_commit.z_ptr_q);
    for (int i = 0; i < DESC_DEPTH; i++) begin
      if (3'(i) < desc_count) begin
        if (int'(shifts_q) - int'(u_top.u_chain_seq.retire_push_q) - (int'(desc_count) - 1 - i) >=
            WINDOW) begin
          queue_terms[1] &=
              (slot_after(desc[2'(desc_head+2'(i))].slot, int'(desc_count) - 1 - i) ==
               (u_top.u_chain_seq.retire_push_q ? slot_after(next_slot, WINDOW - 1) : next_slot));
        end else begin
          queue_terms[1] &= (desc[2'(desc_head+2'(i))] == '0);
        end
        queue_terms[1] &= !(desc[2'(desc_head + 2'(i))].final_round &&
                            desc[2'(desc_head + 2'(i))].fold_live_1) &&
            (!desc[2'(desc_head + 2'(i))].fold_live_1 || desc[2'(desc_head + 2'(i))].valid) &&
            (!desc[2'(desc_head + 2'(i))].fold_live_2 || desc[2'(desc_head + 2'(i))].fold_live_1) &&
            (!desc[2'(desc_head + 2'(i))].fold_live_3 || desc[2'(desc_head + 2'(i))].fold_live_2);
      end
      if (3'(i) < desc_count) begin
        queue_terms[2] &= (u_top.u_commit.desc_z_drained_q[2'(desc_head + 2'(i))] == (3'(i) < z_done)) &&
            (u_top.u_commit.desc_x_drained_q[2'(desc_head + 2'(i))] == (3'(i) < z_done)) &&
            !(desc[2'(desc_head + 2'(i))].valid && desc[2'(desc_head + 2'(i))].abort_marker);
      end
    end
    queue_terms[12] &= (desc_count - z_done + 3'(u_top.u_chain_seq.retire_push_q) ==
                        3'(u_top.u_chain_seq.u_seq_phase.stage_q == 1'b0) +
                        3'(u_top.u_chain_seq.u_seq_phase.drain_wait_q[1] != '0) +
                        3'(u_top.u_chain_seq.u_seq_phase.seq_commit_drain_z_q));
    queue_terms[12] &= (u_top.u_chain_seq.u_seq_phase.seq_commit_drain_z_q ==
                        u_top.u_chain_seq.u_seq_phase.seq_commit_drain_x_q);
    for (int i = 0; i + 1 < DESC_DEPTH; i++) begin
      if ((3'(i + 1) < desc_count) && desc[2'(desc_head+2'(i))].valid) begin
        queue_terms[13] &= (i == 0) && (engine != ENGINE_IDLE) && (engine != ENGINE_SYN) &&
            (memory3 || head_captured[SIDE_Z] || (engine != ENGINE_WALK));
      end
    end
    for (int i = 0; i < DESC_DEPTH; i++) begin
      if ((3'(i) < desc_count) && !((i == 0) && head_desc.valid &&
            ((engine == ENGINE_WALK) || (engine == ENGINE_EMIT) || (engine == ENGINE_RELEASE)))) begin
        queue_terms[14] &= !u_top.u_commit.desc_captured_q[SIDE_Z][2'(desc_head + 2'(i))] &&
            !u_top.u_commit.desc_captured_q[SIDE_X][2'(desc_head + 2'(i))] &&
            !u_top.u_commit.desc_walked_q[SIDE_Z][2'(desc_head + 2'(i))] &&
            !u_top.u_commit.desc_walked_q[SIDE_X][2'(desc_head + 2'(i))];
      end
      if ((3'(i) < desc_count) && !((i == 0) && head_desc.valid && (engine != ENGINE_IDLE))) begin
        queue_terms[14] &= !u_top.u_commit.desc_copied_q[2'(desc_head + 2'(i))];
      end
    end
    if ((desc_count != '0) && head_desc.valid) begin
      queue_terms[14] &= (!head_captured[SIDE_Z] || u_top.u_commit.desc_z_drained_q[desc_head]) &&
          (!head_captured[SIDE_X] || (u_top.u_commit.desc_x_drained_q[desc_head] &&
                                      head_captured[SIDE_Z])) &&
          (!head_walked_q[SIDE_Z] || head_captured[SIDE_Z]) &&
          (!head_walked_q[SIDE_X] || head_captured[SIDE_X]) &&
          ((engine == ENGINE_WALK) || (engine == ENGINE_IDLE) || (engine == ENGINE_SYN) ||
           (head_walked_q == '1)) &&
          (((engine != ENGINE_IDLE) && (engine != ENGINE_SYN)) == u_top.u_commit.desc_copied_q[desc_head]);
    end
    if ((desc_count != '0) && !u_top.u_chain_seq.retire_push_q) begin
      queue_terms[3] &= (newest.slot == track[WINDOW-1].slot) && (newest.valid == track[WINDOW-1].valid) &&
          (newest.abort_marker == track[WINDOW-1].abort_marker) &&
          (newest.experiment == track[WINDOW-1].experiment) &&
          (newest.seq == track[WINDOW-1].seq) &&
          (newest.fold_live_1 == (track[WINDOW-2].valid && !track[WINDOW-2].first_round)) &&
          (newest.fold_live_2 == (track[WINDOW-3].valid && !track[WINDOW-3].first_round &&
                                  !track[WINDOW-2].first_round)) &&
          (newest.fold_live_3 == (track[WINDOW-4].valid && !track[WINDOW-4].first_round &&
                                  !track[WINDOW-3].first_round && !track[WINDOW-2].first_round));
    end
    queue_terms[5] &= (engine <= ENGINE_RELEASE);
    if (engine != ENGINE_IDLE) begin
      queue_terms[5] &= (desc_count != '0);
    end
    begin
      int unsigned jobs;
      jobs = 0;
      for (int i = 0; i < DESC_DEPTH; i++) begin
        if ((3'(i) < desc_count) && (desc[2'(desc_head + 2'(i))].valid ||
                                      desc[2'(desc_head + 2'(i))].abort_marker)) begin
          jobs += 1;
        end
      end
      queue_terms[4] &= (int'(u_top.u_commit.job_count_q) == jobs);
    end
    if (swap_q || u_top.seq_cfg_swap) begin
      queue_terms[4] &= (u_top.u_commit.job_count_q == '0) &&
          ((engine == ENGINE_IDLE) || (engine == ENGINE_RELEASE));
      for (int i = 0; i < DESC_DEPTH; i++) begin
        if (3'(i) < desc_count) begin
          queue_terms[4] &= !desc[2'(desc_head + 2'(i))].valid &&
              !desc[2'(desc_head + 2'(i))].abort_marker;
        end
      end
    end
    if ((engine == ENGINE_SYN) || (engine == ENGINE_WALK)) begin
      queue_terms[6] &= head_desc.valid && (u_top.u_commit.syn_slot_q == head_desc.slot) &&
          (u_top.u_commit.capture_bank_q.slot == head_desc.slot) &&
          (u_top.u_commit.capture_bank_q.side ==
           (head_captured[SIDE_Z] ? 1'(SIDE_X) : 1'(SIDE_Z)));
    end
    if ((engine == ENGINE_EMIT) || (engine == ENGINE_RELEASE)) begin
      queue_terms[7] &= (head_desc.valid || head_desc.abort_marker) || (engine == ENGINE_RELEASE);
    end
    if ((engine == ENGINE_EMIT) != u_top.u_commit.commit_obs_valid_q) begin
      queue_terms[15] = 1'b0;
    end
    if ((engine == ENGINE_SYN) || ((engine == ENGINE_WALK) && !head_captured[SIDE_Z] && !memory3) ||
        ((engine == ENGINE_IDLE) && (desc_count != '0) && head_desc.valid)) begin
      queue_terms[8] &= (desc_count == 3'd1);
    end
    if (head_desc.valid && (desc_count != '0) && (engine == ENGINE_WALK) && (head_live != '0) &&
        (head_walked_q != '1)) begin
      queue_terms[9] &= (int'(desc_count) + int'(u_top.u_chain_seq.retire_push_q) <= 2);
    end
    if (head_desc.valid && (desc_count != '0) && (engine != ENGINE_EMIT) &&
        (engine != ENGINE_RELEASE) && (head_walked_q != '1)) begin
      for (int k = 1; k <= COUPLING; k++) begin
        if (head_live[k-1]) begin
          queue_terms[9] &= slot_tag[slot_after(head_desc.slot, k)].round &&
              (slot_tag[slot_after(head_desc.slot, k)].experiment == head_desc.experiment) &&
              (slot_tag[slot_after(head_desc.slot, k)].seq == head_desc.seq + SEQ_W'(k));
        end
      end
      if ((engine == ENGINE_IDLE) || (engine == ENGINE_SYN)) begin
        queue_terms[11] &= slot_tag[head_desc.slot].round &&
            (slot_tag[head_desc.slot].experiment == head_desc.experiment) &&
            (slot_tag[head_desc.slot].seq == head_desc.seq);
      end
    end
    queue_formed = &queue_terms;
  end

  // Row walk belongs to the head descriptor. Each pipeline stage holds one row of one side, a
  // side's rows follow each other down the stages, and a side's rows are in the pipeline only
  // between its capture and the end of its walk.
  localparam int unsigned WALK_STAGES = 4;

  logic [WALK_STAGES-1:0]            stage_valid;
  logic [WALK_STAGES-1:0]            stage_side;
  logic [WALK_STAGES-1:0][ROW_W-1:0] stage_row;
  logic [WALK_STAGES-1:0]            stage_last;

  assign stage_valid = {u_top.u_commit.u_commit_walk.out_valid_q,
                        u_top.u_commit.u_commit_walk.rotate_valid_q,
                        u_top.u_commit.u_commit_walk.select_valid_q,
                        u_top.u_commit.u_commit_walk.issue_valid_q};
  assign stage_side = {u_top.u_commit.u_commit_walk.out_side_q,
                       u_top.u_commit.u_commit_walk.rotate_side_q,
                       u_top.u_commit.u_commit_walk.select_side_q,
                       u_top.u_commit.u_commit_walk.issue_side_q};
  assign stage_row = {u_top.u_commit.u_commit_walk.out_row_q,
                      u_top.u_commit.u_commit_walk.rotate_row_q,
                      u_top.u_commit.u_commit_walk.select_row_q,
                      u_top.u_commit.u_commit_walk.issue_row_q};
  assign stage_last = {u_top.u_commit.u_commit_walk.out_last_q,
                       u_top.u_commit.u_commit_walk.rotate_last_q,
                       u_top.u_commit.u_commit_walk.select_last_q,
                       u_top.u_commit.u_commit_walk.issue_row_q == ROW_LAST};

  // Walk age, from 1 in the cycle after the Z capture to the end of the X walk
  localparam int unsigned WALK_MAX = 2 * BLOCK_ROWS + 4;

  logic [7:0] walk_age_q;

  always_ff @(posedge clk) begin
    walk_age_q <= u_top.seq_core_clear.flush ? 8'd0 : u_top.u_commit.capture_z ? 8'd1 :
        ((engine == ENGINE_WALK) && !u_top.u_commit.walk_done[SIDE_X] && (walk_age_q != '0) &&
         (walk_age_q != '1)) ? walk_age_q + 1'b1 : '0;
  end

  always_comb begin
    logic [NUM_SIDES-1:0] walking;
    int unsigned age;
    int step;
    walking = '0;
    step = 0;
    walk_agrees = 1'b1;
    for (int stage = 0; stage < WALK_STAGES; stage++) begin
      if (stage_valid[stage]) begin
        walking[stage_side[stage]] = 1'b1;
        walk_agrees &= (stage_last[stage] == (stage_row[stage] == ROW_LAST)) &&
            (int'(stage_row[stage]) < BLOCK_ROWS);
        if (stage + 1 < WALK_STAGES) begin
          if (stage_row[stage] != '0) begin
            walk_agrees &= stage_valid[stage+1] && (stage_side[stage+1] == stage_side[stage]) &&
                (stage_row[stage+1] + 1'b1 == stage_row[stage]);
          end else if (stage_valid[stage+1]) begin
            walk_agrees &= (stage_side[stage+1] != stage_side[stage]) && stage_last[stage+1] &&
                (stage_side[stage] == 1'(SIDE_X));
          end
        end
        if (stage > 0) begin
          if (!stage_last[stage]) begin
            walk_agrees &= stage_valid[stage-1] && (stage_side[stage-1] == stage_side[stage]);
          end
        end
      end
    end
    for (int side = 0; side < NUM_SIDES; side++) begin
      if (walking[side] || u_top.u_commit.u_commit_walk.request_q[side]) begin
        walk_agrees &= (engine == ENGINE_WALK) && (desc_count != '0) && head_desc.valid &&
            head_captured[side] && !head_walked_q[side] &&
            !(walking[side] && u_top.u_commit.u_commit_walk.request_q[side]);
      end else if ((engine == ENGINE_WALK) && head_captured[side]) begin
        walk_agrees &= head_walked_q[side];
      end
    end
    if ((engine == ENGINE_WALK) && (head_captured != '0)) begin
      walk_agrees &= (u_top.u_commit.u_commit_walk.live_q == head_live);
      for (int k = 1; k <= COUPLING; k++) begin
        walk_agrees &= (u_top.u_commit.u_commit_walk.target_slot_q[k-1] ==
                        slot_after(head_desc.slot, k));
      end
    end
    if (u_top.u_commit.u_commit_walk.request_q[SIDE_X] && walking[SIDE_Z]) begin
      walk_agrees &= !stage_valid[0] || (stage_side[0] == 1'(SIDE_Z));
    end
    walk_agrees &= !u_top.u_commit.u_commit_walk.request_q[SIDE_Z];

    // Both captures come in consecutive cycles, and the X rows follow the Z rows through the
    // four stages without a gap
    age = int'(walk_age_q);
    walk_agrees &= ((walk_age_q != '0) == ((engine == ENGINE_WALK) && head_captured[SIDE_Z]));
    if (walk_age_q != '0) begin
      walk_agrees &= (age <= WALK_MAX - 1) && (head_captured[SIDE_X] == (age >= 2)) &&
          (u_top.u_commit.u_commit_walk.request_q == {1'b0, (age >= 2) && (age <= BLOCK_ROWS)}) &&
          (head_walked_q[SIDE_Z] == (age >= BLOCK_ROWS + 4)) && !head_walked_q[SIDE_X];
      for (int stage = 0; stage < WALK_STAGES; stage++) begin
        step = age - stage;
        walk_agrees &= (stage_valid[stage] == ((step >= 1) && (step <= 2 * BLOCK_ROWS)));
        if ((step >= 1) && (step <= 2 * BLOCK_ROWS)) begin
          walk_agrees &= (stage_side[stage] == ((step <= BLOCK_ROWS) ? 1'(SIDE_Z) : 1'(SIDE_X))) &&
              (int'(stage_row[stage]) == (step - 1) % BLOCK_ROWS);
        end
      end
    end else begin
      walk_agrees &= (stage_valid == '0) && (u_top.u_commit.u_commit_walk.request_q == '0);
    end
  end

  // Fold-owed bits: each belongs to the head descriptor, which has left the window, and holds
  // its live targets until the walk of that side ends
  always_comb begin
    logic [WINDOW-1:0] targets;
    targets = '0;
    for (int k = 1; k <= COUPLING; k++) begin
      if (head_live[k-1]) begin
        targets[slot_after(head_desc.slot, k)] = 1'b1;
      end
    end
    owed_agrees = 1'b1;
    for (int side = 0; side < NUM_SIDES; side++) begin
      if (u_top.u_commit.owed_q[side]) begin
        owed_agrees &= (desc_count >= 3'd2) && (u_top.u_commit.owed_desc_q[side] == desc_head) &&
            head_desc.valid && (engine == ENGINE_WALK) && !head_walked_q[side] &&
            (u_top.u_commit.owed_slots_q[side] == targets) && (targets != '0) &&
            u_top.u_chain_props_checker.owing_q &&
            (u_top.u_chain_props_checker.owing_slot_q == head_desc.slot) &&
            (u_top.u_chain_props_checker.owing_experiment_q == head_desc.experiment) &&
            (u_top.u_chain_props_checker.owing_seq_q == head_desc.seq);
      end
    end
    if (u_top.u_chain_props_checker.owing_q && (desc_count >= 3'd2) && head_desc.valid &&
        !u_top.u_chain_seq.retire_push_q) begin
      owed_agrees &= (u_top.u_chain_props_checker.owing_slot_q == head_desc.slot) &&
          (u_top.u_chain_props_checker.owing_experiment_q == head_desc.experiment) &&
          (u_top.u_chain_props_checker.owing_seq_q == head_desc.seq) &&
          (u_top.u_chain_props_checker.owing_live_q == {head_desc.fold_live_3,
                                                         head_desc.fold_live_2,
                                                         head_desc.fold_live_1}) &&
          (u_top.u_chain_props_checker.owing_captured_q == head_captured);
      for (int side = 0; side < NUM_SIDES; side++) begin
        owed_agrees &= u_top.u_commit.owed_q[side] ||
            ((engine != ENGINE_WALK) || head_walked_q[side]) || (targets == '0);
      end
    end
  end

  // Checker's notes of the phases and of the retired round against the sequencer and the queue
  logic owing_agrees;
  logic [5:0] owing_terms;

  always_comb begin
    logic phase_b;
    logic start_pending;
    logic head_owing;
    logic [NUM_SIDES-1:0] newest_captured;
    cq_retire_t newest;
    phase_b = u_top.u_chain_seq.u_seq_phase.stage_q;
    start_pending = u_top.u_chain_seq.u_seq_phase.phase_proc_start_q;
    newest = desc[2'(u_top.u_commit.tail_q - 1'b1)];
    for (int side = 0; side < NUM_SIDES; side++) begin
      newest_captured[side] = u_top.u_commit.desc_captured_q[side][2'(u_top.u_commit.tail_q - 1'b1)];
    end
    head_owing = u_top.u_chain_props_checker.owing_q && (desc_count != '0) && head_desc.valid &&
        (head_desc.slot == u_top.u_chain_props_checker.owing_slot_q) &&
        (head_desc.experiment == u_top.u_chain_props_checker.owing_experiment_q) &&
        (head_desc.seq == u_top.u_chain_props_checker.owing_seq_q);
    owing_terms = '1;

    // Phase starts and drains since the shift
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      owing_terms[0] &= (2'(u_top.u_chain_seq.u_seq_phase.drain_wait_q[0][proc]) +
                       2'(u_top.u_chain_seq.u_seq_phase.drain_wait_q[1][proc]) ==
                       u_top.u_chain_props_checker.drains_owed_q[proc] + 2'(start_pending)) &&
          (u_top.u_chain_props_checker.drains_owed_q[proc] ==
           2'(issue_owed_q[proc]) + drain_owed_q[proc]) &&
          (u_top.u_chain_seq.u_seq_phase.issue_wait_q[proc] == (issue_owed_q[proc] || start_pending)) &&
          (!start_pending ||
           u_top.u_chain_seq.u_seq_phase.drain_wait_q[u_top.u_chain_seq.u_seq_phase.phase_proc_phase_q][proc]) &&
          (!u_top.u_chain_seq.u_seq_phase.issue_wait_q[proc] ||
           u_top.u_chain_seq.u_seq_phase.drain_wait_q[phase_b][proc]) &&
          (!u_top.u_chain_seq.u_seq_phase.drain_wait_q[!phase_b][proc] ||
           u_top.u_chain_seq.u_seq_phase.drain_wait_q[phase_b][proc]) &&
          (u_top.u_chain_seq.u_seq_phase.phase_proc_phase_q == phase_b) &&
          (u_top.u_chain_props_checker.old_drains_owed_q[proc] ==
           (phase_b ? 2'd0 : 2'(u_top.u_chain_seq.u_seq_phase.drain_wait_q[1][proc])));
    end
    if (!phase_b) begin
      owing_terms[0] &= (u_top.u_chain_props_checker.starts_q + 2'(start_pending) == 2'd1) &&
          (!u_top.u_chain_seq.retire_push_q || start_pending);
    end else if (u_top.u_chain_props_checker.starts_q == '0) begin
      owing_terms[0] &= !start_pending && (desc_count == '0) && !u_top.u_chain_seq.retire_push_q &&
          (u_top.u_chain_seq.u_seq_phase.drain_wait_q == '0) &&
          (u_top.u_chain_seq.u_seq_phase.issue_wait_q == '0) &&
          !u_top.u_chain_props_checker.owing_q;
    end else begin
      owing_terms[0] &= (u_top.u_chain_props_checker.starts_q + 2'(start_pending) == 2'd2) &&
          !u_top.u_chain_seq.retire_push_q;
    end

    // Captures of the round at the oldest position
    if (!u_top.u_chain_seq.retire_push_q) begin
      if (desc_count != '0) begin
        owing_terms[1] &= (u_top.u_chain_props_checker.oldest_captured_q ==
                         (newest.valid ? newest_captured : '0));
      end else begin
        owing_terms[1] &= (u_top.u_chain_props_checker.oldest_captured_q ==
                         (track[WINDOW-1].valid ? '1 : '0));
      end
    end else begin
      owing_terms[1] &= (u_top.u_chain_props_checker.oldest_captured_q == '0);
    end

    // The round that left at the last shift is the descriptor before the newest, and once it
    // is gone its captures and walks are done
    begin
      logic [1:0] previous;
      logic present;
      previous = u_top.u_commit.tail_q - (u_top.u_chain_seq.retire_push_q ? 2'd1 : 2'd2);
      present = u_top.u_chain_seq.retire_push_q ? (desc_count >= 3'd1) : (desc_count >= 3'd2);
      if (present) begin
        owing_terms[2] &= (u_top.u_chain_props_checker.owing_q == desc[previous].valid);
        if (desc[previous].valid) begin
          owing_terms[2] &= (u_top.u_chain_props_checker.owing_slot_q == desc[previous].slot) &&
              (u_top.u_chain_props_checker.owing_experiment_q == desc[previous].experiment) &&
              (u_top.u_chain_props_checker.owing_seq_q == desc[previous].seq) &&
              (u_top.u_chain_props_checker.owing_live_q == {desc[previous].fold_live_3,
                                                             desc[previous].fold_live_2,
                                                             desc[previous].fold_live_1}) &&
              (u_top.u_chain_props_checker.owing_captured_q ==
               {u_top.u_commit.desc_captured_q[1][previous],
                u_top.u_commit.desc_captured_q[0][previous]});
        end
      end else if (u_top.u_chain_props_checker.owing_q) begin
        owing_terms[2] &= (u_top.u_chain_props_checker.owing_captured_q == '1) &&
            (u_top.u_commit.owed_q == '0);
      end
      if (u_top.u_chain_props_checker.owing_q) begin
        owing_terms[2] &= (memory3 || u_top.u_chain_props_checker.owing_captured_q[SIDE_Z]) &&
            (u_top.u_chain_props_checker.owing_index_q == EXPECT_COUNT_W'(push_count - 1'b1 -
             EXPECT_COUNT_W'(track[WINDOW-1].valid || track[WINDOW-1].abort_marker)));
      end
      owing_terms[2] &= !head_owing || present;
    end

    // A hold's age counts from its side's capture at the earliest
    for (int side = 0; side < NUM_SIDES; side++) begin
      if ((u_top.commit_proc_fold_hold[side] != '0) &&
          u_top.u_chain_props_checker.owing_captured_q[side]) begin
        owing_terms[3] &= (walk_age_q != '0) &&
            (int'(u_top.u_chain_props_checker.fold_owed_age_q[side]) + 1 +
             ((side == SIDE_X) ? 1 : 0) <= int'(walk_age_q));
      end else if (u_top.commit_proc_fold_hold[side] != '0) begin
        owing_terms[3] &= (u_top.u_chain_props_checker.fold_owed_age_q[side] == '0);
      end
    end
    owing_agrees = &owing_terms;
  end

  // Frame unit: the result in hand, then the feed-forward queue, oldest first
  always_comb begin
    cq_ff_payload_t queued;
    cq_track_pos_t owed;
    logic holding;
    logic [2:0] level;
    queued = '0;
    owed = '0;
    holding = (u_top.u_obs_frame.state_q != FRAME_IDLE) && (u_top.u_obs_frame.state_q != FRAME_OUT);
    level = u_top.u_obs_frame.u_ff_fifo.u_ctrl.level_q;
    frame_agrees = (level <= 3'(FF_DEPTH));
    for (int i = 0; i < FF_DEPTH; i++) begin
      if (3'(i) < level) begin
        queued = u_top.u_obs_frame.u_ff_fifo.u_ram.mem_q[2'(u_top.u_obs_frame.u_ff_fifo.u_ctrl.read_ptr_q + 2'(i))];
        owed = expect_at(ff_count + EXPECT_COUNT_W'(i));
        frame_agrees &= (queued.experiment == owed.experiment) && (queued.seq == owed.seq) &&
            (queued.aborted == owed.abort_marker) && (queued.final_round == owed.final_round);
      end
    end
    frame_agrees &= (2'(u_top.u_obs_frame.u_ff_fifo.u_ctrl.read_ptr_q + 2'(level)) ==
                     u_top.u_obs_frame.u_ff_fifo.u_ctrl.write_ptr_q);
    frame_agrees &= (ff_count + EXPECT_COUNT_W'(level) + EXPECT_COUNT_W'(holding) == commit_count);
    if (holding || (u_top.u_obs_frame.state_q == FRAME_OUT)) begin
      owed = expect_at(commit_count - 1'b1);
      frame_agrees &= (u_top.u_obs_frame.result_q.experiment == owed.experiment) &&
          (u_top.u_obs_frame.result_q.seq == owed.seq) &&
          (u_top.u_obs_frame.result_q.abort_marker == owed.abort_marker) &&
          (u_top.u_obs_frame.result_q.round_valid == owed.valid) &&
          (u_top.u_obs_frame.result_q.cause == owed.cause) &&
          (u_top.u_obs_frame.result_q.final_round == owed.final_round);
    end
    frame_agrees &= (record_count == commit_count -
                     EXPECT_COUNT_W'(holding || ((u_top.u_obs_frame.state_q == FRAME_OUT) &&
                                                 u_top.u_obs_frame.plan_q[0])));
    if (u_top.u_obs_frame.state_q != FRAME_OUT) begin
      frame_agrees &= (u_top.u_obs_frame.plan_q == '0);
    end else begin
      frame_agrees &= (u_top.u_obs_frame.plan_q != '0) &&
          (!u_top.u_obs_frame.plan_q[4] || (u_top.u_obs_frame.result_q.round_valid &&
                                           u_top.u_obs_frame.result_q.final_round));
    end
  end

  // Owed results and window positions are well formed
  always_comb begin
    logic [EXPECT_COUNT_W-1:0] oldest;
    cq_track_pos_t owed;
    owed = '0;
    oldest = ((push_count - ff_count) > (push_count - record_count)) ? ff_count : record_count;
    entries_sane = ((push_count - oldest) <= EXPECT_COUNT_W'(FF_DEPTH + 1)) &&
        ((push_count - commit_count) <= (push_count - oldest)) &&
        ((push_count - ff_count) <= EXPECT_COUNT_W'(FF_DEPTH));
    for (int i = 0; i < 8; i++) begin
      if (EXPECT_COUNT_W'(i) < push_count - oldest) begin
        owed = expect_at(oldest + EXPECT_COUNT_W'(i));
        entries_sane &= owed.occupied && (owed.valid != owed.abort_marker) &&
            (owed.abort_marker == (owed.cause != CAUSE_NONE)) &&
            (!owed.abort_marker || (!owed.final_round && !owed.first_round));
      end
    end
    for (int pos = 0; pos < WINDOW; pos++) begin
      if (track[pos].abort_marker) begin
        entries_sane &= track[pos].occupied && !track[pos].valid && !track[pos].first_round &&
            !track[pos].final_round && (track[pos].cause != CAUSE_NONE);
      end else begin
        entries_sane &= (track[pos].cause == CAUSE_NONE);
      end
      if (!track[pos].occupied) begin
        entries_sane &= !track[pos].valid && !track[pos].abort_marker &&
            !track[pos].first_round && !track[pos].final_round;
      end
    end
  end

  // Relate the counts since the last flush to the owed results
  logic clear_counts;

  always_comb begin
    int unsigned live;
    live = 0;
    for (int pos = 0; pos + 1 < WINDOW; pos++) begin
      if (track[pos].valid || track[pos].abort_marker) begin
        live += 1;
      end
    end
    clear_counts = 1'b1;
    if (stream_cleared_q) begin
      clear_counts = (u_top.u_chain_props_checker.entered_since_q == '0) &&
          (u_top.u_chain_props_checker.results_since_q == '0) &&
          (u_top.u_chain_props_checker.records_since_q == '0) &&
          (u_top.u_chain_props_checker.ff_since_q <=
           4'(u_top.u_chain_props_checker.clear_kept_q));
    end
    if (u_top.u_chain_props_checker.since_counting) begin
      clear_counts &= (4'(u_top.u_chain_props_checker.results_since_q -
                         u_top.u_chain_props_checker.records_since_q) ==
                      4'(commit_count - record_count)) &&
          (4'(u_top.u_chain_props_checker.results_since_q +
              4'(u_top.u_chain_props_checker.clear_kept_q) -
              u_top.u_chain_props_checker.ff_since_q) == 4'(commit_count - ff_count)) &&
          (u_top.u_chain_props_checker.results_since_q <=
           u_top.u_chain_props_checker.entered_since_q) &&
          (u_top.u_chain_props_checker.records_since_q <=
           u_top.u_chain_props_checker.results_since_q) &&
          (int'(u_top.u_chain_props_checker.ff_since_q) <=
           int'(u_top.u_chain_props_checker.results_since_q) +
           int'(u_top.u_chain_props_checker.clear_kept_q)) &&
          (int'(u_top.u_chain_props_checker.entered_since_q) -
           int'(u_top.u_chain_props_checker.results_since_q) >=
           int'(4'(push_count - commit_count)) + int'(live));
    end
  end

  // Feed-forward credits and reservations
  logic [EXPECT_COUNT_W-1:0] ff_owed;

  assign ff_owed = push_count - ff_count;
  assign credit_agrees = (32'(u_top.u_chain_seq.ff_credit_q) + 32'(ff_owed) == 32'(FF_DEPTH));

`ifdef CQ_FORMAL_FAIR
  // Flush proof: slot timing and the work left in the commit and frame units
  localparam int unsigned STAGE_A_LAST = ISSUE_MAX + 2;
  localparam int unsigned DRAINS_DONE = 2 * ISSUE_MAX + 3 * DRAIN_MAX + 6;
  localparam int unsigned OLD_DRAINED = DRAIN_MAX + 4;
  localparam int unsigned OLD_LIMIT = 200;
  localparam int unsigned WORK_LIMIT = 300;
  localparam int unsigned FRAME_ROUND = 20;
  localparam int unsigned FRAME_MARKER = 4;
  localparam int unsigned COST_TAIL = FRAME_ROUND + FRAME_ROUND + 2;
  localparam int unsigned COST_WALK = 1 + WALK_MAX + COST_TAIL;
  localparam int unsigned COST_ROUND = 2 + COST_WALK;
  localparam int unsigned COST_MARKER = FRAME_ROUND + FRAME_MARKER + 3;
  localparam int unsigned COST_EMPTY = 2;

  logic               tracking;
  logic        [15:0] timer;
  logic               stage_b;
  logic        [15:0] b_timer_q;
  logic        [ 7:0] frame_age_q;
  logic               frame_busy;
  int unsigned        frame_left;
  int unsigned        work_old;
  int unsigned        work_all;

  assign tracking = u_top.u_chain_props_checker.flush_track_q;
  assign timer = u_top.u_chain_seq.timer_q;
  assign stage_b = u_top.u_chain_seq.u_seq_phase.stage_q;
  assign frame_busy = (u_top.u_obs_frame.state_q != FRAME_IDLE);

  // Phase B start time, walk age and frame age
  always_ff @(posedge clk) begin
    if (u_top.u_chain_seq.u_seq_phase.start_b) begin
      b_timer_q <= timer;
    end
    frame_age_q <= u_top.u_obs_frame.accept ? 8'd1 :
        (frame_busy && (frame_age_q != '1)) ? frame_age_q + 1'b1 : '0;
  end

  // Work left, in cycles, for the frame unit and each descriptor
  always_comb begin
    int unsigned walk_left;
    cq_retire_t  descriptor;
    frame_left = !frame_busy ? 0 :
        (u_top.u_obs_frame.result_q.round_valid ? FRAME_ROUND : FRAME_MARKER) - int'(frame_age_q);
    walk_left = (walk_age_q != '0) ? WALK_MAX - int'(walk_age_q) : 0;
    work_old = frame_left;
    work_all = frame_left;
    for (int i = 0; i < DESC_DEPTH; i++) begin
      int unsigned cost;
      descriptor = desc[2'(desc_head+2'(i))];
      cost = 0;
      if (3'(i) < desc_count) begin
        if (descriptor.valid) begin
          cost = COST_ROUND;
        end else if (descriptor.abort_marker) begin
          cost = COST_MARKER;
        end else begin
          cost = COST_EMPTY;
        end
        if (i == 0) begin
          case (engine)
            ENGINE_SYN: cost = COST_WALK + 1;
            ENGINE_WALK: cost = head_captured[SIDE_Z] ? walk_left + COST_TAIL : COST_WALK;
            ENGINE_EMIT: cost = frame_left + 2 + (descriptor.valid ? FRAME_ROUND : FRAME_MARKER);
            ENGINE_RELEASE: cost = 1;
            default: ;
          endcase
        end
        work_all += cost;
        if (!((3'(i) + 1 == desc_count) && (timer >= 16'd2))) begin
          work_old += cost;
        end
      end
    end
  end

  // Local lemmas, proven on their own and then assumed by the timing proof
  logic local_queues;
  logic local_frame;
  logic local_walk;
  logic local_phases;
  logic local_records;

  always_comb begin
    local_queues = (u_top.u_obs_frame.u_ff_fifo.u_ctrl.level_q <= 3'd1) &&
        (u_top.u_obs_frame.u_record_fifo.u_ctrl.level_q <= 5'd1) &&
        (u_top.u_obs_frame.u_record_tag_fifo.u_ctrl.level_q == u_top.u_obs_frame.u_record_fifo.u_ctrl.level_q) &&
        (4'(u_top.u_obs_frame.u_record_tag_fifo.u_ctrl.read_ptr_q +
            4'(u_top.u_obs_frame.u_record_tag_fifo.u_ctrl.level_q)) ==
         u_top.u_obs_frame.u_record_tag_fifo.u_ctrl.write_ptr_q) &&
        (u_top.u_obs_frame.u_record_tag_fifo.u_ctrl.read_ptr_q ==
         u_top.u_obs_frame.u_record_fifo.u_ctrl.read_ptr_q);
    local_frame = !frame_busy || ((frame_age_q >= 8'd1) &&
        (int'(frame_age_q) < (u_top.u_obs_frame.result_q.round_valid ? FRAME_ROUND : FRAME_MARKER)));
    case (u_top.u_obs_frame.state_q)
      2'd1: begin
        local_frame &= u_top.u_obs_frame.result_q.round_valid && (frame_age_q <= 8'd12) &&
            u_top.u_obs_frame.u_obs_flips.running_q &&
            (u_top.u_obs_frame.u_obs_flips.request_active_q == (frame_age_q <= 8'd8)) &&
            (!u_top.u_obs_frame.u_obs_flips.request_active_q ||
             (8'(u_top.u_obs_frame.u_obs_flips.request_index_q) == frame_age_q - 8'd1)) &&
            (u_top.u_obs_frame.u_obs_flips.request_q.valid ==
             ((frame_age_q >= 8'd2) && (frame_age_q <= 8'd9))) &&
            (u_top.u_obs_frame.u_obs_flips.data_valid_q ==
             ((frame_age_q >= 8'd3) && (frame_age_q <= 8'd10))) &&
            (u_top.u_obs_frame.u_obs_flips.row_valid_q ==
             ((frame_age_q >= 8'd4) && (frame_age_q <= 8'd11)));
      end
      2'd2: begin
        local_frame &= (frame_age_q == (u_top.u_obs_frame.result_q.round_valid ? 8'd13 : 8'd1));
      end
      2'd3: begin
        local_frame &= (int'(frame_age_q) + $countones(u_top.u_obs_frame.plan_q) <= (
                        u_top.u_obs_frame.result_q.round_valid ? FRAME_ROUND - 1 : FRAME_MARKER - 1)
            ) && (u_top.u_obs_frame.result_q.round_valid || (u_top.u_obs_frame.plan_q[4:1] == '0));
      end
      default: ;
    endcase
    if (u_top.u_obs_frame.state_q != 2'd1) begin
      local_frame &= !u_top.u_obs_frame.u_obs_flips.running_q &&
          !u_top.u_obs_frame.u_obs_flips.request_active_q &&
          !u_top.u_obs_frame.u_obs_flips.request_q.valid &&
          !u_top.u_obs_frame.u_obs_flips.data_valid_q && !u_top.u_obs_frame.u_obs_flips.row_valid_q;
    end
    begin
      int unsigned jobs;
      jobs = 0;
      for (int i = 0; i < DESC_DEPTH; i++) begin
        if ((3'(i) < desc_count) && (desc[2'(desc_head + 2'(i))].valid ||
                                      desc[2'(desc_head + 2'(i))].abort_marker)) begin
          jobs += 1;
        end
      end
      local_walk = (int'(u_top.u_commit.job_count_q) == jobs) &&
          (!u_top.u_commit.u_commit_walk.issue_valid_q || !u_top.seq_cfg_swap);
    end
    local_phases = (u_top.u_chain_seq.u_seq_phase.phase_proc_phase_q ==
                    u_top.u_chain_seq.u_seq_phase.stage_q) &&
        (u_top.u_chain_seq.clear_state_q == 2'd0);
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      local_phases &= (3'(drain_owed_q[proc]) + 3'(u_top.u_chain_seq.u_seq_phase.issue_wait_q[proc]) ==
                       3'(u_top.u_chain_seq.u_seq_phase.drain_wait_q[0][proc]) +
                       3'(u_top.u_chain_seq.u_seq_phase.drain_wait_q[1][proc])) &&
          (u_top.u_chain_seq.u_seq_phase.issue_wait_q[proc] ==
           (issue_owed_q[proc] || u_top.seq_proc_ctrl.start)) &&
          (!u_top.u_chain_seq.u_seq_phase.issue_wait_q[proc] ||
           u_top.u_chain_seq.u_seq_phase.drain_wait_q[u_top.u_chain_seq.u_seq_phase.stage_q][proc]) &&
          (!u_top.u_chain_seq.u_seq_phase.drain_wait_q[!u_top.u_chain_seq.u_seq_phase.stage_q][proc] ||
           u_top.u_chain_seq.u_seq_phase.drain_wait_q[u_top.u_chain_seq.u_seq_phase.stage_q][proc]);
    end
    local_records = (32'(u_top.u_chain_seq.record_credit_q) + 32'(RECORDS_PER_ROUND) *
                     (32'(4'(push_count - commit_count)) + 32'(frame_busy) +
                      32'((u_top.u_obs_frame.u_record_fifo.u_ctrl.level_q != '0) &&
                          u_top.u_obs_frame.tag_head)) == 32'(RECORD_QUEUE_DEPTH));
  end

  always_comb begin
    if (u_top.u_chain_props_checker.checking) begin
`ifdef CQ_FORMAL_LOCAL_ASSUMED
      assume (local_queues && local_frame && local_walk && local_phases && local_records);
`else
      l_queues : assert (local_queues);
      l_frame : assert (local_frame);
      l_walk : assert (local_walk);
      l_phases : assert (local_phases);
      l_records : assert (local_records);
`endif
    end
  end

  // Slot timing while the final round is tracked
  logic flush_slot_timed;
  logic flush_last_timed;
  logic flush_age_timed;
  logic flush_phase_a;
  logic flush_phase_b;
  logic flush_work;
  logic flush_round_held;

  assign flush_slot_timed = !tracking || u_top.u_chain_props_checker.flush_pushed_q ||
      ((timer >= 16'd1) && (timer <= 16'(FLUSH_INTERVAL)));
  assign flush_last_timed = !tracking || !u_top.u_chain_props_checker.flush_pushed_q ||
      ((timer >= 16'd1) && (timer < 16'(FLUSH_INTERVAL)));
  assign flush_age_timed = !tracking ||
      (32'(u_top.u_chain_props_checker.flush_age_q) ==
       32'(u_top.u_chain_props_checker.flush_position_q) * FLUSH_INTERVAL + 32'(timer) - 1);

  always_comb begin
    flush_phase_a = 1'b1;
    flush_phase_b = 1'b1;
    if (tracking && !stage_b) begin
      flush_phase_a = (timer <= 16'(STAGE_A_LAST)) && ((timer == 16'd1) == u_top.seq_proc_ctrl.start);
      for (int proc = 0; proc < NUM_PROC; proc++) begin
        if ((timer >= 16'd2) && issue_owed_q[proc]) begin
          flush_phase_a &= (16'(issue_wait_q[proc]) == timer - 16'd2);
        end
        if (u_top.u_chain_seq.u_seq_phase.drain_wait_q[1][proc]) begin
          flush_phase_a &= (16'(drain_wait_q[proc]) + 16'd1 >= timer);
        end
      end
    end
    if (tracking && stage_b) begin
      flush_phase_b = (b_timer_q <= 16'(STAGE_A_LAST)) && (timer > b_timer_q) &&
          ((timer == b_timer_q + 16'd1) == u_top.seq_proc_ctrl.start);
      for (int proc = 0; proc < NUM_PROC; proc++) begin
        if ((timer >= b_timer_q + 16'd2) && issue_owed_q[proc]) begin
          flush_phase_b &= (16'(issue_wait_q[proc]) == timer - b_timer_q - 16'd2);
        end
        if (u_top.u_chain_seq.u_seq_phase.drain_wait_q[0][proc]) begin
          flush_phase_b &= (16'(drain_wait_q[proc]) + 16'(STAGE_A_LAST + 1) >= timer);
        end
        if (u_top.u_chain_seq.u_seq_phase.drain_wait_q[1][proc] &&
            !u_top.u_chain_seq.u_seq_phase.issue_wait_q[proc]) begin
          flush_phase_b &= (16'(drain_wait_q[proc]) + 16'(2 * STAGE_A_LAST + 1) >= timer);
        end
      end
      if (timer >= 16'(DRAINS_DONE)) begin
        flush_phase_b &= (u_top.u_chain_seq.u_seq_phase.drain_wait_q == '0) &&
            (u_top.u_chain_seq.u_seq_phase.issue_wait_q == '0) &&
            !u_top.u_chain_seq.u_seq_phase.seq_commit_drain_z_q;
      end
    end
  end

  always_comb begin
    flush_work = 1'b1;
    if (tracking) begin
      if (timer <= 16'(OLD_DRAINED)) begin
        flush_work = (work_old + OLD_DRAINED <= OLD_LIMIT);
      end else if (timer < 16'(DRAINS_DONE + 2)) begin
        flush_work = (work_old == 0) || (work_old + int'(timer) <= OLD_LIMIT);
      end else begin
        flush_work = (work_all == 0) || (work_all + int'(timer) <= WORK_LIMIT);
      end
    end
  end

  // The tracked round is in the window until its slot at the oldest position, then owed to
  // the commit unit until taken
  always_comb begin
    logic [EXPECT_COUNT_W-1:0] index;
    index = u_top.u_chain_props_checker.flush_index_q;
    flush_round_held = 1'b1;
    if (tracking) begin
      flush_round_held = u_top.u_chain_props_checker.flushing_q && !stream_open_q;
      if (!u_top.u_chain_props_checker.flush_pushed_q) begin
        flush_round_held &= (u_top.u_chain_props_checker.flush_position_q <= POS_W'(WINDOW - 2)) &&
            track[u_top.u_chain_props_checker.flush_position_q].valid &&
            track[u_top.u_chain_props_checker.flush_position_q].final_round;
      end else begin
        flush_round_held &= (u_top.u_chain_props_checker.flush_position_q == POS_W'(WINDOW - 1)) &&
            ((index - commit_count) < (push_count - commit_count)) &&
            ((work_all != 0) || u_top.u_chain_seq.retire_push_q);
      end
    end
  end

`ifndef CQ_FORMAL_LOCAL_ONLY
  always_comb begin
    if (u_top.u_chain_props_checker.checking) begin
      f_slot_timed : assert (flush_slot_timed);
      f_last_timed : assert (flush_last_timed);
      f_age_timed : assert (flush_age_timed);
      f_phase_a : assert (flush_phase_a);
      f_phase_b : assert (flush_phase_b);
      f_work : assert (flush_work);
      f_round_held : assert (flush_round_held);
    end
  end
`endif
`endif

`ifdef CQ_FORMAL_CLEAR
  // Clear proof: bound the wait by the latencies of the phases started before the request
  localparam logic [1:0] CLEAR_STOP = 2'd1;
  localparam logic [1:0] CLEAR_FLUSH = 2'd2;
  localparam logic [1:0] CLEAR_BUS = 2'd3;

  int          clear_left;
  logic        clear_owed;
  logic        clear_timed;
  logic        clear_phases;

  always_comb begin
    clear_left = 0;
    clear_owed = 1'b0;
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      int left;
      int drain_left;
      clear_owed |= issue_owed_q[proc] || (drain_owed_q[proc] != '0);
      drain_left = int'(DRAIN_MAX) - int'(drain_wait_q[proc]);
      left = 0;
      if (issue_owed_q[proc]) begin
        left = int'(issue_max) - int'(issue_wait_q[proc]);
        if ((drain_owed_q[proc] != '0) && (drain_left > left)) begin
          left = drain_left;
        end
        left = left + int'(DRAIN_MAX) + 1;
      end else if (drain_owed_q[proc] == 2'd2) begin
        left = drain_left + int'(DRAIN_MAX) + 1;
      end else if (drain_owed_q[proc] == 2'd1) begin
        left = drain_left;
      end
      if (left > clear_left) begin
        clear_left = left;
      end
    end
  end

  always_comb begin
    clear_phases = (u_top.u_chain_seq.u_seq_phase.phase_proc_phase_q ==
                    u_top.u_chain_seq.u_seq_phase.stage_q);
    for (int proc = 0; proc < NUM_PROC; proc++) begin
      clear_phases &= (3'(drain_owed_q[proc]) + 3'(u_top.u_chain_seq.u_seq_phase.issue_wait_q[proc]) ==
                       3'(u_top.u_chain_seq.u_seq_phase.drain_wait_q[0][proc]) +
                       3'(u_top.u_chain_seq.u_seq_phase.drain_wait_q[1][proc])) &&
          (u_top.u_chain_seq.u_seq_phase.issue_wait_q[proc] ==
           (issue_owed_q[proc] || u_top.seq_proc_ctrl.start)) &&
          (!u_top.u_chain_seq.u_seq_phase.issue_wait_q[proc] ||
           u_top.u_chain_seq.u_seq_phase.drain_wait_q[u_top.u_chain_seq.u_seq_phase.stage_q][proc]) &&
          (!u_top.u_chain_seq.u_seq_phase.drain_wait_q[!u_top.u_chain_seq.u_seq_phase.stage_q][proc] ||
           u_top.u_chain_seq.u_seq_phase.drain_wait_q[u_top.u_chain_seq.u_seq_phase.stage_q][proc]) &&
          (!issue_owed_q[proc] || (issue_wait_q[proc] <= issue_max)) &&
          ((drain_owed_q[proc] == '0) || (drain_wait_q[proc] <= LATENCY_W'(DRAIN_MAX)));
    end
  end

  always_comb begin
    case (u_top.u_chain_seq.clear_state_q)
      CLEAR_STOP: begin
        clear_timed = !u_top.seq_proc_ctrl.start && !u_top.u_chain_props_checker.clear_flushed_q &&
            (int'(u_top.u_chain_props_checker.clear_wait_q) + clear_left +
             (clear_owed ? 2 : 1) <= int'(CLEAR_FLUSH_LIMIT));
      end
      CLEAR_FLUSH: begin
        clear_timed = !u_top.seq_proc_ctrl.start && !u_top.u_chain_props_checker.clear_flushed_q &&
            (int'(u_top.u_chain_props_checker.clear_wait_q) <= int'(CLEAR_FLUSH_LIMIT));
      end
      CLEAR_BUS: clear_timed = u_top.u_chain_props_checker.clear_flushed_q;
      default: clear_timed = 1'b1;
    endcase
  end

  always_comb begin
    if (u_top.u_chain_props_checker.checking) begin
      c_phases : assert (clear_phases);
      c_timed : assert (clear_timed);
    end
  end
`endif

  // Post-processor state against the cut's job, and idle with the enable off
  logic post_agrees;

  always_comb begin
    post_agrees = 1'b1;
    for (int side = 0; side < NUM_SIDES; side++) begin
      post_agrees &= (u_top.u_commit.post_busy_q[side] == post_job_q[side]) &&
          (post_age_q[side] <= POST_AGE_W'(POST_RESULT_LIMIT)) &&
          (!u_top.u_commit.commit_post_job[side].valid || !post_job_q[side]);
    end
`ifdef CQ_FORMAL_POST_OFF
    post_agrees &= (u_top.u_commit.post_due_q == '0) && (u_top.u_commit.post_busy_q == '0) &&
        (u_top.u_commit.correction_due_q == '0) && (u_top.u_commit.correction_walking_q == '0) &&
        (u_top.u_commit.post_processed_q == '0) && (u_top.u_commit.unsolved_q == '0) &&
        (u_top.u_commit.u_commit_walk.correct_request_q == '0) &&
        !(u_top.u_commit.u_commit_walk.issue_valid_q && u_top.u_commit.u_commit_walk.issue_correct_q) &&
        !(u_top.u_commit.u_commit_walk.select_valid_q && u_top.u_commit.u_commit_walk.select_correct_q) &&
        !(u_top.u_commit.u_commit_walk.rotate_valid_q && u_top.u_commit.u_commit_walk.rotate_correct_q) &&
        !(u_top.u_commit.u_commit_walk.out_valid_q && u_top.u_commit.u_commit_walk.out_correct_q);
`endif
  end

`ifdef CQ_FORMAL_POST_PATH
  // Post-processor path: each processor's phase-A issue in the present slot, and the ages of
  // each side's correction-owed bit and release
  logic [NUM_PROC-1:0]                phase_b_open_q;
  logic [NUM_PROC-1:0]                phase_a_issued_q;
  logic [NUM_SIDES-1:0]               correction_owed_q;
  logic [NUM_SIDES-1:0][LATENCY_W-1:0] owed_age_q;
  logic [NUM_SIDES-1:0][LATENCY_W-1:0] release_age_q;
  logic                               job_idle;
  logic                               owed_bounded;
  logic                               correction_after_phase_a;

  always_ff @(posedge clk) begin
    if (!u_top.rst_n_sync || u_top.seq_core_clear.flush) begin
      phase_b_open_q <= '0;
      phase_a_issued_q <= '0;
      correction_owed_q <= '0;
      owed_age_q <= '0;
      release_age_q <= '0;
    end else begin
      for (int proc = 0; proc < NUM_PROC; proc++) begin
        if (u_top.seq_proc_ctrl.start) begin
          phase_b_open_q[proc] <= (u_top.seq_proc_ctrl.phase == PHASE_B);
          if (u_top.seq_proc_ctrl.phase == PHASE_A) begin
            phase_a_issued_q[proc] <= 1'b0;
          end
        end else if (u_top.proc_seq_status[proc].issued && !phase_b_open_q[proc]) begin
          phase_a_issued_q[proc] <= 1'b1;
        end
      end
      for (int side = 0; side < NUM_SIDES; side++) begin
        correction_owed_q[side] <= u_top.u_commit.correction_owed[side];
        owed_age_q[side] <= (u_top.u_commit.correction_owed[side] && correction_owed_q[side] &&
                             (owed_age_q[side] != '1)) ? owed_age_q[side] + 1'b1 : LATENCY_W'(1);
        release_age_q[side] <= (u_top.seq_commit_post_release[side] &&
                                (release_age_q[side] != '1)) ? release_age_q[side] + 1'b1 : '0;
      end
    end
  end

  // A released side's owed bit clears within POST_D_LIMIT of its shift or within the
  // correction walk after its release
  always_comb begin
    owed_bounded = 1'b1;
    for (int side = 0; side < NUM_SIDES; side++) begin
      if (u_top.u_commit.correction_owed[side] && u_top.seq_commit_post_release[side]) begin
        owed_bounded &= (int'(owed_age_q[side]) + 2 <= int'(POST_D_LIMIT)) ||
            (int'(release_age_q[side]) <= int'(POST_D_WALK_CYCLES) + 1);
      end
    end
  end

  // A correction fold of the round that left at the last shift lands in a row that a phase-A
  // layer of the present slot reads only after that processor has issued its phase A
  always_comb begin
    correction_after_phase_a = 1'b1;
    for (int k = 1; k <= COUPLING; k++) begin
      cq_bank_t target;
      target = u_top.commit_store_fold[k-1].bank;
      if (u_top.commit_store_fold[k-1].valid && u_top.u_commit.u_commit_walk.out_correct_q) begin
        if (u_top.u_chain_props_checker.owing_q &&
            (target.slot == slot_after(u_top.u_chain_props_checker.owing_slot_q, k))) begin
          for (int pos = 0; pos < WINDOW; pos++) begin
            if (track[pos].valid && (track[pos].slot == target.slot) &&
                (proc_side(pos / SPAN, PHASE_A) == target.side)) begin
              correction_after_phase_a &= phase_a_issued_q[pos/SPAN] &&
                  (u_top.u_chain_props_checker.starts_q != '0);
            end
          end
        end
      end
    end
  end

  // A job starts only on a side with no job open
  always_comb begin
    job_idle = 1'b1;
    for (int side = 0; side < NUM_SIDES; side++) begin
      job_idle &= !u_top.u_commit.commit_post_job[side].valid || !post_job_q[side];
    end
  end

  always_comb begin
    if (u_top.u_chain_props_checker.checking) begin
      p_job_idle : assert (job_idle);
      p_owed_bound : assert (owed_bounded);
      p_correction_after_phase_a : assert (correction_after_phase_a);
    end
  end
`endif

  always_comb begin
    if (u_top.u_chain_props_checker.checking) begin
`ifdef CQ_FORMAL_HELPERS_ASSUMED
      assume (window_agrees && window_formed && stream_agrees && match_agrees && queue_agrees &&
              queue_formed && walk_agrees && owed_agrees && owing_agrees && frame_agrees && credit_agrees &&
              entries_sane && clear_counts && post_agrees);
`else
      h_window_agrees : assert (window_agrees);
      h_window_formed : assert (window_formed);
      h_stream_agrees : assert (stream_agrees);
      h_match_agrees : assert (match_agrees);
      h_queue_agrees : assert (queue_agrees);
      h_queue_formed : assert (queue_formed);
      h_walk_agrees : assert (walk_agrees);
      h_owed_agrees : assert (owed_agrees);
      h_owing_agrees : assert (owing_agrees);
      h_frame_agrees : assert (frame_agrees);
      h_credit_agrees : assert (credit_agrees);
      h_entries_sane : assert (entries_sane);
      h_clear_counts : assert (clear_counts);
      h_post_agrees : assert (post_agrees);
`endif
    end
  end

endmodule
