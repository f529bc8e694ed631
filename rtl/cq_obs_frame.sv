// Observable and frame unit

module cq_obs_frame
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input cq_ctrl_t  regs_obs_ctrl,
    input cq_clear_t seq_obs_clear,

    input  logic       commit_obs_valid,
    output logic       obs_commit_ready,
    input  cq_commit_t commit_obs_data,

    output cq_obs_row_req_t                 obs_cfg_row_req,
    input  logic            [DATA_VARS-1:0] cfg_obs_row,

    output logic           ff_valid,
    input  logic           ff_ready,
    output cq_ff_payload_t ff_payload,

    output logic       obs_dma_record_valid,
    input  logic       dma_obs_record_ready,
    output cq_record_t obs_dma_record,
    output logic       obs_dma_record_last,

    output logic      obs_seq_ff_taken,
    output logic      obs_seq_records_taken,
    output logic      obs_seq_idle,
    output cq_event_t obs_regs_event
);

  localparam int unsigned COUNT_FIELD_W = 16;
  localparam int unsigned FF_LEVEL_W = $clog2(FF_DEPTH + 1);
  localparam int unsigned RECORD_LEVEL_W = $clog2(RECORD_QUEUE_DEPTH + 1);

  // Body field offsets, the same in every build
  localparam int unsigned BODY_W = RECORD_W - AXI_DATA_W;
  localparam int unsigned BODY_RESIDUAL_X = 0;
  localparam int unsigned BODY_RESIDUAL_Z = 80;
  localparam int unsigned BODY_FLIPS_X = 160;
  localparam int unsigned BODY_FLIPS_Z = 176;
  localparam int unsigned BODY_MEAS_X = 0;
  localparam int unsigned BODY_MEAS_Z = 80;
  localparam int unsigned BODY_FRAME_X = 0;
  localparam int unsigned BODY_FRAME_Z = 16;
  localparam int unsigned BODY_ROUNDS = 32;

  typedef enum logic [1:0] {
    OBS_IDLE  = 2'd0,
    OBS_FLIPS = 2'd1,
    OBS_FRAME = 2'd2,
    OBS_OUT   = 2'd3
  } cq_obs_state_e;

  // Record steps of one result
  typedef enum logic [2:0] {
    STEP_FIRST = 3'd0,
    STEP_FAULT_X = 3'd1,
    STEP_FAULT_Z = 3'd2,
    STEP_FAULT_MEAS = 3'd3,
    STEP_END = 3'd4
  } cq_record_step_e;

  localparam int unsigned STEPS = 5;

  cq_obs_state_e                                       state_q;
  cq_commit_t                                          result_q;
  logic                                                fault_enable_q;
  logic                                                accept;
  logic                                                flips_done;
  logic            [     NUM_SIDES-1:0][  NUM_OBS-1:0] flips;
  logic            [     NUM_SIDES-1:0][  NUM_OBS-1:0] flips_raw;
  logic            [     NUM_SIDES-1:0][DATA_VARS-1:0] data_faults;

  // Frame of the open experiment
  logic            [     NUM_SIDES-1:0][  NUM_OBS-1:0] frame_q;
  logic            [ COUNT_FIELD_W-1:0]                rounds_q;
  logic            [         EXP_W-1:0]                frame_experiment_q;
  logic                                                frame_open_q;
  logic            [     NUM_SIDES-1:0][  NUM_OBS-1:0] report_frame;
  logic            [ COUNT_FIELD_W-1:0]                report_rounds;
  logic            [     NUM_SIDES-1:0][  NUM_OBS-1:0] report_frame_q;
  logic            [ COUNT_FIELD_W-1:0]                report_rounds_q;
  logic                                                frame_matches;
  logic                                                frame_restart;

  // Output queues
  logic                                                ff_wanted;
  logic                                                ff_push;
  cq_ff_payload_t                                      ff_push_data;
  logic                                                ff_not_empty;
  logic                                                ff_full;
  logic            [    FF_LEVEL_W-1:0]                ff_free;
  logic            [    FF_LEVEL_W-1:0]                ff_level;
  logic                                                ff_pop;

  logic            [         STEPS-1:0]                plan_q;
  logic            [         STEPS-1:0]                plan_rest;
  cq_record_step_e                                     step;
  logic                                                record_wanted;
  logic                                                record_push;
  logic                                                record_push_last;
  cq_record_t                                          record_push_data;
  logic            [        BODY_W-1:0]                end_body;
  logic                                                record_not_empty;
  logic                                                record_full;
  logic            [RECORD_LEVEL_W-1:0]                record_free;
  logic            [RECORD_LEVEL_W-1:0]                record_level;
  logic                                                record_pop;
  logic                                                tag_head;
  logic                                                tag_not_empty;
  logic                                                tag_full;
  logic            [RECORD_LEVEL_W-1:0]                tag_free;
  logic            [RECORD_LEVEL_W-1:0]                tag_level;
  cq_event_t                                           event_q;
  logic                                                unused_queue;
  logic                                                unused_ctrl;
  logic                                                clear_active;
  logic                                                clear_flush;

  assign unused_queue = ^{ff_free, ff_level, record_free, record_level, tag_not_empty, tag_full,
                          tag_free, tag_level};
  assign unused_ctrl = regs_obs_ctrl.enable ^ regs_obs_ctrl.soft_clear;

  // Form nothing new during a soft clear and drop what is queued in its flush cycle
  assign clear_active = seq_obs_clear.active;
  assign clear_flush = seq_obs_clear.flush;

  // Take one commit result at a time
  assign obs_commit_ready = (state_q == OBS_IDLE) && !clear_active;
  assign obs_seq_idle = (state_q == OBS_IDLE);
  assign accept = commit_obs_valid && obs_commit_ready;

  always_ff @(posedge clk) begin
    if (accept) begin
      result_q <= commit_obs_data;
      fault_enable_q <= regs_obs_ctrl.fault_record_enable;
    end
  end

  always_comb begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      data_faults[side] = result_q.faults[side][DATA_VARS-1:0];
    end
  end

  // Observable flips
  cq_obs_flips u_obs_flips (
      .clk               (clk),
      .rst_n             (rst_n),
      .frame_flips_clear (clear_flush),
      .frame_flips_start (accept && commit_obs_data.round_valid),
      .frame_flips_faults(data_faults),
      .obs_cfg_row_req   (obs_cfg_row_req),
      .cfg_obs_row       (cfg_obs_row),
      .flips_frame_done  (flips_done),
      .flips_frame_flips (flips_raw)
  );

  assign flips = result_q.round_valid ? flips_raw : '0;

  // Step through a result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= OBS_IDLE;
    end else if (clear_flush) begin
      state_q <= OBS_IDLE;
    end else begin
      case (state_q)
        OBS_IDLE: begin
          if (accept) begin
            state_q <= commit_obs_data.round_valid ? OBS_FLIPS : OBS_FRAME;
          end
        end
        OBS_FLIPS: begin
          if (flips_done) begin
            state_q <= OBS_FRAME;
          end
        end
        OBS_FRAME: begin
          if (ff_push) begin
            state_q <= OBS_OUT;
          end
        end
        default: begin
          if (record_push_last) begin
            state_q <= OBS_IDLE;
          end
        end
      endcase
    end
  end

  // Update the frame in commit order
  assign frame_matches = frame_open_q && (frame_experiment_q == result_q.experiment);

  // Restart the frame at a first round, or when the open frame is another experiment's
  assign frame_restart = result_q.first_round || !frame_matches;

  always_comb begin
    if (result_q.round_valid) begin
      report_frame  = (frame_restart ? '0 : frame_q) ^ flips;
      report_rounds = frame_restart ? COUNT_FIELD_W'(1) : rounds_q + 1'b1;
    end else begin
      report_frame  = frame_matches ? frame_q : '0;
      report_rounds = frame_matches ? rounds_q : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= '0;
      rounds_q <= '0;
      frame_experiment_q <= '0;
      frame_open_q <= 1'b0;
    end else if (clear_flush) begin
      frame_q <= '0;
      rounds_q <= '0;
      frame_experiment_q <= '0;
      frame_open_q <= 1'b0;
    end else if (ff_push) begin
      if (result_q.round_valid) begin
        frame_q <= report_frame;
        rounds_q <= report_rounds;
        frame_experiment_q <= result_q.experiment;
        frame_open_q <= !result_q.final_round;
      end else if (frame_matches) begin
        frame_open_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ff_push) begin
      report_frame_q  <= report_frame;
      report_rounds_q <= report_rounds;
    end
  end

  // Feed-forward transfer
  always_comb begin
    ff_push_data.aborted = result_q.abort_marker;
    ff_push_data.final_round = result_q.round_valid && result_q.final_round;
    ff_push_data.frame = report_frame;
    ff_push_data.flips = flips;
    ff_push_data.seq = result_q.seq;
    ff_push_data.experiment = result_q.experiment;
  end

  assign ff_wanted = (state_q == OBS_FRAME);
  assign ff_push = ff_wanted && !ff_full && !clear_active;
  assign ff_pop = ff_valid && ff_ready;

  // Keep the presented transfer through a clear, because ff_valid may not fall before ff_ready
  cq_fifo #(
      .WIDTH           (FF_W),
      .DEPTH           (FF_DEPTH),
      .CLEAR_KEEPS_HEAD(1'b1)
  ) u_ff_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear_flush),
      .push     (ff_push),
      .push_data(ff_push_data),
      .pop      (ff_pop),
      .head     (ff_payload),
      .not_empty(ff_not_empty),
      .full     (ff_full),
      .free     (ff_free),
      .level    (ff_level)
  );

  assign ff_valid = ff_not_empty;

  // Plan the records of the result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_q <= '0;
    end else if (clear_flush) begin
      plan_q <= '0;
    end else if (ff_push) begin
      plan_q[STEP_FIRST] <= 1'b1;
      plan_q[STEP_FAULT_X] <= result_q.round_valid && fault_enable_q;
      plan_q[STEP_FAULT_Z] <= result_q.round_valid && fault_enable_q;
      plan_q[STEP_FAULT_MEAS] <= result_q.round_valid && fault_enable_q;
      plan_q[STEP_END] <= result_q.round_valid && result_q.final_round;
    end else if (record_push) begin
      plan_q <= plan_rest;
    end
  end

  always_comb begin
    step = STEP_END;
    for (int index = STEPS - 1; index >= 0; index--) begin
      if (plan_q[index]) begin
        step = cq_record_step_e'(index);
      end
    end
    plan_rest = plan_q;
    plan_rest[step] = 1'b0;
  end

  assign record_wanted = (state_q == OBS_OUT);
  assign record_push = record_wanted && !record_full && !clear_active;
  assign record_push_last = record_push && (plan_rest == '0);

  // Close an experiment with its frame and round count, in the end and error records alike
  always_comb begin
    end_body = '0;
    end_body[BODY_FRAME_X+:NUM_OBS] = report_frame_q[SIDE_X];
    end_body[BODY_FRAME_Z+:NUM_OBS] = report_frame_q[SIDE_Z];
    end_body[BODY_ROUNDS+:COUNT_FIELD_W] = report_rounds_q;
  end

  // Form the record of the current step
  always_comb begin
    record_push_data = '0;
    record_push_data.header.experiment = result_q.experiment;
    record_push_data.header.seq = result_q.seq;
    record_push_data.header.first_round = result_q.round_valid && result_q.first_round;
    record_push_data.header.final_round = result_q.round_valid && result_q.final_round;
    record_push_data.header.aborted = result_q.abort_marker;

    // Flag post-processing in the round and fault records only
    if (result_q.round_valid && (step != STEP_END)) begin
      record_push_data.header.post_processed = result_q.post_processed;
      record_push_data.header.unsolved = result_q.unsolved;
    end
    case (step)
      STEP_FIRST: begin
        if (result_q.round_valid) begin
          record_push_data.header.record_type = RECORD_ROUND;
          record_push_data.body[BODY_RESIDUAL_X+:CHECKS] = result_q.residual[SIDE_X];
          record_push_data.body[BODY_RESIDUAL_Z+:CHECKS] = result_q.residual[SIDE_Z];
          record_push_data.body[BODY_FLIPS_X+:NUM_OBS] = flips[SIDE_X];
          record_push_data.body[BODY_FLIPS_Z+:NUM_OBS] = flips[SIDE_Z];
        end else begin
          record_push_data.header.record_type = RECORD_ERROR;
          record_push_data.header.cause = result_q.cause;
          record_push_data.body = end_body;
        end
      end
      STEP_FAULT_X: begin
        record_push_data.header.record_type = RECORD_FAULT;
        record_push_data.header.part = 4'd0;
        record_push_data.body[0+:DATA_VARS] = data_faults[SIDE_X];
      end
      STEP_FAULT_Z: begin
        record_push_data.header.record_type = RECORD_FAULT;
        record_push_data.header.part = 4'd1;
        record_push_data.body[0+:DATA_VARS] = data_faults[SIDE_Z];
      end
      STEP_FAULT_MEAS: begin
        record_push_data.header.record_type = RECORD_FAULT;
        record_push_data.header.part = 4'd2;
        record_push_data.body[BODY_MEAS_X+:MEAS_VARS] = result_q.faults[SIDE_X][VARS-1:DATA_VARS];
        record_push_data.body[BODY_MEAS_Z+:MEAS_VARS] = result_q.faults[SIDE_Z][VARS-1:DATA_VARS];
      end
      default: begin
        record_push_data.header.record_type = RECORD_END;
        record_push_data.header.first_round = 1'b0;
        record_push_data.body = end_body;
      end
    endcase
  end

  // Record queue with a last-of-result tag beside it
  cq_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(RECORD_QUEUE_DEPTH)
  ) u_record_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear_flush),
      .push     (record_push),
      .push_data(record_push_data),
      .pop      (record_pop),
      .head     (obs_dma_record),
      .not_empty(record_not_empty),
      .full     (record_full),
      .free     (record_free),
      .level    (record_level)
  );

  cq_fifo #(
      .WIDTH(1),
      .DEPTH(RECORD_QUEUE_DEPTH)
  ) u_record_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear_flush),
      .push     (record_push),
      .push_data(record_push_last),
      .pop      (record_pop),
      .head     (tag_head),
      .not_empty(tag_not_empty),
      .full     (tag_full),
      .free     (tag_free),
      .level    (tag_level)
  );

  assign obs_dma_record_valid = record_not_empty && !clear_active;
  assign obs_dma_record_last = tag_head;
  assign record_pop = obs_dma_record_valid && dma_obs_record_ready;

  // Credit returns and events
  assign obs_seq_ff_taken = ff_pop;
  assign obs_seq_records_taken = record_pop && tag_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q <= '0;
      event_q.round_committed <= accept && commit_obs_data.round_valid;
      event_q.experiment_ended <= accept && commit_obs_data.round_valid &&
          commit_obs_data.final_round;
      event_q.experiment_aborted <= accept && commit_obs_data.abort_marker;
      if (accept && commit_obs_data.round_valid) begin
        event_q.side_post_processed <= commit_obs_data.post_processed;
        event_q.side_unsolved <= commit_obs_data.unsolved;
      end
    end
  end

  assign obs_regs_event = event_q;

endmodule
