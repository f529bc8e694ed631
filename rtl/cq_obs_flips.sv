// Observable row products

module cq_obs_flips
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                frame_flips_clear,
    input logic                                frame_flips_start,
    input logic [NUM_SIDES-1:0][DATA_VARS-1:0] frame_flips_faults,

    output cq_obs_row_req_t                 obs_cfg_row_req,
    input  logic            [DATA_VARS-1:0] cfg_obs_row,

    output logic                              flips_frame_done,
    output logic [NUM_SIDES-1:0][NUM_OBS-1:0] flips_frame_flips
);

  localparam int unsigned OBS_W = $clog2(NUM_OBS);
  localparam int unsigned ROW_INDEX_W = OBS_W + 1;

  // Row tag is {side, observable}
  logic                                           running_q;
  logic                                           request_active_q;
  logic            [ROW_INDEX_W-1:0]              request_index_q;
  cq_obs_row_req_t                                request_q;
  logic                                           data_valid_q;
  logic            [ROW_INDEX_W-1:0]              data_tag_q;
  logic                                           row_valid_q;
  logic            [ROW_INDEX_W-1:0]              row_tag_q;
  logic            [  DATA_VARS-1:0]              row_q;
  logic            [  NUM_SIDES-1:0][NUM_OBS-1:0] flips_q;
  logic                                           row_side;
  logic                                           product;

  // Request one row per cycle, X rows first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      request_active_q <= 1'b0;
      request_index_q <= '0;
      request_q <= '0;
    end else if (frame_flips_clear) begin
      running_q <= 1'b0;
      request_active_q <= 1'b0;
      request_q.valid <= 1'b0;
    end else begin
      if (frame_flips_start) begin
        running_q <= 1'b1;
      end else if (flips_frame_done) begin
        running_q <= 1'b0;
      end
      if (frame_flips_start) begin
        request_active_q <= 1'b1;
        request_index_q  <= '0;
      end else if (request_active_q) begin
        request_index_q <= request_index_q + 1'b1;
        if (request_index_q == ROW_INDEX_W'(2 * NUM_OBS - 1)) begin
          request_active_q <= 1'b0;
        end
      end
      request_q.valid <= request_active_q;
      request_q.side  <= request_index_q[OBS_W];
      request_q.index <= request_index_q[OBS_W-1:0];
    end
  end

  assign obs_cfg_row_req = request_q;

  // Register the returned row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_q <= 1'b0;
      row_valid_q  <= 1'b0;
    end else if (frame_flips_clear) begin
      data_valid_q <= 1'b0;
      row_valid_q  <= 1'b0;
    end else begin
      data_valid_q <= request_q.valid;
      row_valid_q  <= data_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    data_tag_q <= {request_q.side, request_q.index};
    if (data_valid_q) begin
      row_tag_q <= data_tag_q;
      row_q <= cfg_obs_row;
    end
  end

  // Reduce the row against the data faults of its side
  assign row_side = row_tag_q[OBS_W];
  assign product  = ^(row_q & frame_flips_faults[row_side]);

  always_ff @(posedge clk) begin
    if (frame_flips_start) begin
      flips_q <= '0;
    end else if (row_valid_q) begin
      flips_q[row_side][row_tag_q[OBS_W-1:0]] <= product;
    end
  end

  assign flips_frame_flips = flips_q;
  assign flips_frame_done = running_q && !frame_flips_start && !request_active_q &&
      !request_q.valid && !data_valid_q && !row_valid_q;

endmodule
