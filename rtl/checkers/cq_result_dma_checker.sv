// Result DMA assertions

module cq_result_dma_checker
  import cq_pkg::*;
#(
    localparam int unsigned BUFFER_SLOT_W = $clog2(DMA_BUFFER_RECORDS),
    localparam int unsigned READ_W = BUFFER_SLOT_W + $clog2(RECORD_BEATS),
    localparam int unsigned OCCUPANCY_W = $clog2(DMA_BUFFER_RECORDS + 1),
    localparam int unsigned BURST_INDEX_W = $clog2(DMA_MAX_BURSTS),
    localparam int unsigned BURST_COUNT_W = $clog2(DMA_MAX_BURSTS + 1),
    localparam int unsigned BURST_SIZE_W = $clog2(BURST_RECORDS + 1),
    localparam int unsigned PENDING_W = $clog2(DMA_MAX_BURSTS * BURST_RECORDS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input cq_ring_ctrl_t                   regs_dma_ring,
    input cq_dma_status_t                  dma_regs_status,
    input cq_clear_t                       seq_dma_clear,
    input logic                            dma_seq_busy,
    input logic                            obs_dma_record_valid,
    input logic                            dma_obs_record_ready,
    input logic           [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic           [           7:0] m_axi_awlen,
    input logic                            m_axi_awvalid,
    input logic                            m_axi_awready,
    input logic           [AXI_DATA_W-1:0] m_axi_wdata,
    input logic                            m_axi_wlast,
    input logic                            m_axi_wvalid,
    input logic                            m_axi_wready,
    input logic                            m_axi_bvalid,
    input logic                            m_axi_bready,

    // Internal state
    input logic [               1:0]                   state_q,
    input logic                                        discard_q,
    input logic [               1:0]                   settle_q,
    input logic [ BUFFER_SLOT_W-1:0]                   write_slot_q,
    input logic [ BUFFER_SLOT_W-1:0]                   bind_slot_q,
    input logic [        READ_W-1:0]                   read_beat_q,
    input logic [   OCCUPANCY_W-1:0]                   occupancy_q,
    input logic [   OCCUPANCY_W-1:0]                   unbound_q,
    input logic [  RING_INDEX_W-1:0]                   issue_index_q,
    input logic [  RING_INDEX_W-1:0]                   tail_q,
    input logic [  RING_INDEX_W-1:0]                   ring_mask,
    input logic [  BURST_SIZE_W-1:0]                   limit_q,
    input logic [DMA_MAX_BURSTS-1:0][BURST_SIZE_W-1:0] burst_records_q,
    input logic [ BURST_INDEX_W-1:0]                   burst_push_q,
    input logic [ BURST_INDEX_W-1:0]                   burst_response_q,
    input logic [ BURST_COUNT_W-1:0]                   bursts_q,
    input logic [ BURST_COUNT_W-1:0]                   write_bursts_q,
    input logic [     PENDING_W-1:0]                   records_pending_q,
    input logic                                        issue,
    input logic [  BURST_SIZE_W-1:0]                   issue_records,
    input logic                                        response_fail
);

  localparam logic [1:0] StateRun = 2'd0;
  localparam logic [1:0] StateError = 2'd1;
  localparam logic [1:0] StateDrain = 2'd2;

  // Check only once a first reset has cleared the design. The flag starts at zero in
  // simulation, before any reset, so it carries an initial value on purpose.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic checking;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen_q;

  // Count handshakes on the three channels
  int unsigned aw_count_q;
  int unsigned wlast_count_q;
  int unsigned b_count_q;
  int unsigned pending_sum;
  logic [BUFFER_SLOT_W-1:0] read_slot;
  logic [BUFFER_SLOT_W-1:0] bound;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count_q <= 0;
      wlast_count_q <= 0;
      b_count_q <= 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        aw_count_q <= aw_count_q + 1;
      end
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) begin
        wlast_count_q <= wlast_count_q + 1;
      end
      if (m_axi_bvalid && m_axi_bready) begin
        b_count_q <= b_count_q + 1;
      end
    end
  end

  // Sum the records of the bursts in flight
  always_comb begin
    logic [BURST_INDEX_W-1:0] entry;
    pending_sum = 0;
    for (int unsigned index = 0; index < DMA_MAX_BURSTS; index++) begin
      entry = burst_response_q + BURST_INDEX_W'(index);
      if (index < int'(bursts_q)) begin
        pending_sum += int'(burst_records_q[entry]);
      end
    end
  end

  assign read_slot = read_beat_q[READ_W-1:READ_W-BUFFER_SLOT_W];
  assign bound = BUFFER_SLOT_W'(occupancy_q - unbound_q);

  // Check the bus handshakes
  assert_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen_q |->
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !dma_obs_record_ready)
  else $error("DMA port open in reset");

  assert_aw_held :
  assert property (@(posedge clk) disable iff (!checking)
      m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ))
  else $error("write address dropped or changed before awready");

  assert_w_held :
  assert property (@(posedge clk) disable iff (!checking)
      m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ))
  else $error("write beat dropped or changed before wready");

  assert_aw_shape :
  assert property (@(posedge clk) disable iff (!checking) m_axi_awvalid |->
      (m_axi_awaddr[4:0] == '0) && (m_axi_awlen[1:0] == 2'b11) && (m_axi_awlen < 8'd16) &&
      ({1'b0, m_axi_awaddr[11:0]} + {2'b00, m_axi_awlen, 3'b000} + 13'd8 <= 13'd4096))
  else
    $error(
        "burst of %0d beats at %h is not whole records inside one page",
        m_axi_awlen + 1,
        m_axi_awaddr
    );

  assert_w_after_issue :
  assert property (@(posedge clk) disable iff (!checking)
      m_axi_wvalid |-> aw_count_q + int'(m_axi_awvalid) > wlast_count_q)
  else $error("write beat before its address is issued");

  assert_in_flight_limit :
  assert property (@(posedge clk) disable iff (!checking) aw_count_q - b_count_q <= DMA_MAX_BURSTS)
  else $error("more than %0d bursts in flight", DMA_MAX_BURSTS);

  // Slave side: a response follows its burst's address handshake and last beat
  assert_response_after_data :
  assert property (@(posedge clk) disable iff (!checking)
      m_axi_bvalid |-> wlast_count_q > b_count_q && aw_count_q > b_count_q)
  else $error("write response before the burst's address and last beat");

  // Check buffer occupancy and pointers
  assert_occupancy_range :
  assert property (@(posedge clk) disable iff (!checking)
      occupancy_q <= OCCUPANCY_W'(DMA_BUFFER_RECORDS) && unbound_q <= occupancy_q)
  else $error("buffer holds %0d records, %0d unbound", occupancy_q, unbound_q);

  assert_write_pointer :
  assert property (@(posedge clk) disable iff (!checking)
      BUFFER_SLOT_W'(write_slot_q - read_slot) == BUFFER_SLOT_W'(occupancy_q))
  else $error("write pointer does not match the occupancy");

  assert_bind_pointer :
  assert property (@(posedge clk) disable iff (!checking)
      BUFFER_SLOT_W'(bind_slot_q - read_slot) == bound)
  else $error("bind pointer does not match the unbound count");

  assert_bound_in_flight :
  assert property (@(posedge clk) disable iff (!checking)
      PENDING_W'(occupancy_q - unbound_q) <= records_pending_q)
  else $error("bound records in the buffer without a burst");

  assert_room_respected :
  assert property (@(posedge clk) disable iff (!checking)
      occupancy_q == OCCUPANCY_W'(DMA_BUFFER_RECORDS) && state_q != StateError |->
      !dma_obs_record_ready)
  else $error("record taken into a full buffer");

  // Check the bursts in flight
  assert_burst_count :
  assert property (@(posedge clk) disable iff (!checking)
      bursts_q <= BURST_COUNT_W'(DMA_MAX_BURSTS) && write_bursts_q <= bursts_q &&
      BURST_INDEX_W'(burst_push_q - burst_response_q) == BURST_INDEX_W'(bursts_q))
  else $error("burst queue pointers do not match its count");

  assert_pending_records :
  assert property (@(posedge clk) disable iff (!checking) int'(records_pending_q) == pending_sum)
  else $error("records in flight %0d, bursts hold %0d", records_pending_q, pending_sum);

  assert_busy_level :
  assert property (@(posedge clk) disable iff (!checking) dma_seq_busy == (bursts_q != '0))
  else $error("busy level does not follow the bursts in flight");

  assert_address_owned :
  assert property (@(posedge clk) disable iff (!checking) m_axi_awvalid |-> bursts_q != '0)
  else $error("address presented with no burst counted");

  // Check the burst decision
  assert_issue_allowed :
  assert property (@(posedge clk) disable iff (!checking) issue |->
      state_q == StateRun && !seq_dma_clear.active && settle_q == '0 &&
      issue_records != '0 && issue_records <= limit_q && OCCUPANCY_W'(issue_records) <= unbound_q)
  else $error("burst of %0d records issued outside its limits", issue_records);

  assert_issue_settles :
  assert property (@(posedge clk) disable iff (!checking) issue |=> !issue ##1 !issue)
  else $error("burst issued before the limits settled");

  assert_ring_accounting :
  assert property (@(posedge clk) disable iff (!checking) state_q == StateRun |->
      ((issue_index_q - tail_q) & ring_mask) == (RING_INDEX_W'(records_pending_q) & ring_mask))
  else $error("issue pointer and tail differ by other than the records in flight");

  assert_pointers_in_ring :
  assert property (@(posedge clk) disable iff (!checking)
      ((issue_index_q & ~ring_mask) == '0 && (tail_q & ~ring_mask) == '0) ||
      (regs_dma_ring.size == '0))
  else $error("ring pointer outside the ring");

  // Check error and restart state
  assert_state_legal :
  assert property (@(posedge clk) disable iff (!checking)
      state_q == StateRun || state_q == StateError || state_q == StateDrain)
  else $error("illegal ring state");

  assert_error_entered :
  assert property (@(posedge clk) disable iff (!checking)
      response_fail |=> state_q == StateError && discard_q)
  else $error("failed response did not enter the error state");

  assert_tail_frozen :
  assert property (@(posedge clk) disable iff (!checking)
      state_q != StateRun && !regs_dma_ring.restart |=> $stable(
      tail_q
  ))
  else $error("tail moved in the error state");

  assert_discard_empties :
  assert property (@(posedge clk) disable iff (!checking)
      discard_q || seq_dma_clear.flush |=> unbound_q == '0)
  else $error("unbound records kept after a discard");

  assert_drain_waits :
  assert property (@(posedge clk) disable iff (!checking) $past(
      state_q
  ) == StateDrain && state_q == StateRun |-> $past(
      bursts_q
  ) == '0)
  else $error("issuing resumed while bursts of the error were owed");

  assert_restart_idle :
  assert property (@(posedge clk) disable iff (!checking)
      regs_dma_ring.restart |-> dma_regs_status.idle)
  else $error("ring restarted while not idle");

  assert_flush_in_clear :
  assert property (@(posedge clk) disable iff (!checking)
      seq_dma_clear.flush |-> seq_dma_clear.active)
  else $error("flush outside a soft clear");

  assert_counts :
  assert property (@(posedge clk) disable iff (!checking)
      dma_regs_status.records_written <= DMA_COUNT_W'(BURST_RECORDS) &&
      dma_regs_status.records_dropped <=
      DMA_COUNT_W'(DMA_MAX_BURSTS * BURST_RECORDS + 1))
  else $error("record counts out of range");

  assert_no_record_in_clear :
  assert property (@(posedge clk) disable iff (!checking)
      seq_dma_clear.active |-> !dma_obs_record_ready)
  else $error("record taken during a soft clear");

  // Fields that no check reads
  logic unused_ports;
  assign unused_ports = ^{obs_dma_record_valid, regs_dma_ring.base, regs_dma_ring.head,
                          regs_dma_ring.error_clear, dma_regs_status.tail,
                          dma_regs_status.response_error, read_beat_q[READ_W-BUFFER_SLOT_W-1:0]};

endmodule
