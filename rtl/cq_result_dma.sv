// Result DMA

module cq_result_dma
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  cq_ring_ctrl_t  regs_dma_ring,
    output cq_dma_status_t dma_regs_status,

    input  cq_clear_t seq_dma_clear,
    output logic      dma_seq_busy,

    input  logic       obs_dma_record_valid,
    output logic       dma_obs_record_ready,
    input  cq_record_t obs_dma_record,
    input  logic       obs_dma_record_last,

    output logic [    AXI_ID_W-1:0] m_axi_awid,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic [             3:0] m_axi_awcache,
    output logic [             2:0] m_axi_awprot,
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    input  logic [    AXI_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready
);

  localparam int unsigned BUFFER_SLOT_W = $clog2(DMA_BUFFER_RECORDS);
  localparam int unsigned BEAT_W = $clog2(RECORD_BEATS);
  localparam int unsigned READ_W = BUFFER_SLOT_W + BEAT_W;
  localparam int unsigned OCCUPANCY_W = $clog2(DMA_BUFFER_RECORDS + 1);
  localparam int unsigned BURST_INDEX_W = $clog2(DMA_MAX_BURSTS);
  localparam int unsigned BURST_COUNT_W = $clog2(DMA_MAX_BURSTS + 1);
  localparam int unsigned BURST_SIZE_W = $clog2(BURST_RECORDS + 1);
  localparam int unsigned BURST_BEAT_W = $clog2(BURST_RECORDS * RECORD_BEATS);
  localparam int unsigned PENDING_W = $clog2(DMA_MAX_BURSTS * BURST_RECORDS + 1);
  localparam int unsigned PAGE_INDEX_W = $clog2(PAGE_BYTES / RECORD_BYTES);
  localparam int unsigned RECORD_LSB = $clog2(RECORD_BYTES);
  localparam int unsigned RECORD_ADDR_W = AXI_ADDR_W - RECORD_LSB;
  localparam int unsigned SETTLE_CYCLES = 2;

  typedef enum logic [1:0] {
    RING_RUN   = 2'd0,
    RING_ERROR = 2'd1,
    RING_DRAIN = 2'd2
  } cq_ring_state_e;

  // Error and restart state
  cq_ring_state_e state_q;
  logic discard_q;
  logic [1:0] settle_q;

  // Record buffer
  logic [BUFFER_SLOT_W-1:0] write_slot_q;
  logic [BUFFER_SLOT_W-1:0] bind_slot_q;
  logic [READ_W-1:0] read_beat_q;
  logic [OCCUPANCY_W-1:0] occupancy_q;
  logic [OCCUPANCY_W-1:0] unbound_q;
  logic newest_last_q;
  logic [RECORD_W-1:0] buffer_rdata;

  // Ring pointers and burst limits
  logic [RING_INDEX_W-1:0] issue_index_q;
  logic [RING_INDEX_W-1:0] tail_q;
  logic [RECORD_ADDR_W-1:0] next_record_addr_q;
  logic [BURST_SIZE_W-1:0] limit_q;
  logic [RING_INDEX_W-1:0] ring_mask;

  // Address channel
  logic aw_valid_q;
  logic [AXI_ADDR_W-1:0] aw_addr_q;
  logic [7:0] aw_len_q;

  // Issued bursts, from address presented to response seen. Beats start with the address and
  // do not wait for awready, because an AXI4 slave may hold awready until it sees wvalid.
  logic [DMA_MAX_BURSTS-1:0][BURST_SIZE_W-1:0] burst_records_q;
  logic [BURST_INDEX_W-1:0] burst_push_q;
  logic [BURST_INDEX_W-1:0] burst_write_q;
  logic [BURST_INDEX_W-1:0] burst_response_q;
  logic [BURST_COUNT_W-1:0] bursts_q;
  logic [BURST_COUNT_W-1:0] write_bursts_q;
  logic [PENDING_W-1:0] records_pending_q;

  // Data channel
  logic w_valid_q;
  logic w_last_q;
  logic [AXI_DATA_W-1:0] w_data_q;
  logic [BURST_BEAT_W-1:0] burst_beat_q;

  // Response channel
  logic b_seen_q;
  logic b_error_q;

  // Status
  logic [DMA_COUNT_W-1:0] records_written_q;
  logic [DMA_COUNT_W-1:0] records_dropped_q;

  // Per-cycle decisions
  logic record_take;
  logic record_store;
  logic record_drop;
  logic discard;
  logic issue;
  logic issue_full;
  logic [BURST_SIZE_W-1:0] issue_records;
  logic aw_taken;
  logic w_load;
  logic w_burst_last;
  logic record_freed;
  logic [BURST_SIZE_W-1:0] write_records;
  logic [BURST_BEAT_W-1:0] write_last_beat;
  logic [BURST_SIZE_W-1:0] response_records;
  logic response_seen;
  logic response_ok;
  logic response_written;
  logic response_fail;
  logic drain_done;
  logic [BURST_SIZE_W-1:0] limit_next;
  logic [DMA_COUNT_W-1:0] dropped_next;
  logic unused_bid;

  assign unused_bid = ^m_axi_bid;

  // Saturate a record count at one burst
  function automatic logic [BURST_SIZE_W-1:0] clip_burst(input logic [RING_INDEX_W-1:0] count);
    return (count >= RING_INDEX_W'(BURST_RECORDS)) ? BURST_SIZE_W'(BURST_RECORDS) :
        count[BURST_SIZE_W-1:0];
  endfunction

  // Saturate one more than a record count at one burst, without an adder
  function automatic logic [BURST_SIZE_W-1:0] clip_burst_above(
      input logic [RING_INDEX_W-1:0] count);
    return (count >= RING_INDEX_W'(BURST_RECORDS - 1)) ? BURST_SIZE_W'(BURST_RECORDS) :
        count[BURST_SIZE_W-1:0] + 1'b1;
  endfunction

  // Take records, dropping them in the error state and refusing them during a clear
  assign dma_obs_record_ready = rst_n && !seq_dma_clear.active && !seq_dma_clear.flush &&
      ((state_q == RING_ERROR) || (occupancy_q != OCCUPANCY_W'(DMA_BUFFER_RECORDS)));
  assign record_take = obs_dma_record_valid && dma_obs_record_ready;
  assign record_store = record_take && (state_q != RING_ERROR);
  assign record_drop = record_take && (state_q == RING_ERROR);

  // Discard unbound records after an error and at the soft clear's flush
  assign discard = discard_q || seq_dma_clear.flush;

  // Decode the ring size into an index mask
  always_comb begin
    ring_mask = '0;
    for (int unsigned bit_index = 0; bit_index < RING_INDEX_W; bit_index++) begin
      if (RING_SIZE_W'(bit_index) < regs_dma_ring.size) begin
        ring_mask[bit_index] = 1'b1;
      end
    end
  end

  // Register the next burst address and the burst limit a cycle apart
  always_comb begin
    logic [PAGE_INDEX_W-1:0] page_left_minus_one;
    logic [RING_INDEX_W-1:0] ring_left_minus_one;
    logic [RING_INDEX_W-1:0] free_room;
    logic [BURST_SIZE_W-1:0] page_limit;
    logic [BURST_SIZE_W-1:0] ring_limit;
    logic [BURST_SIZE_W-1:0] free_limit;
    page_left_minus_one = ~next_record_addr_q[PAGE_INDEX_W-1:0];
    ring_left_minus_one = ~issue_index_q & ring_mask;
    free_room = (regs_dma_ring.head + ~issue_index_q) & ring_mask;
    page_limit = clip_burst_above(RING_INDEX_W'(page_left_minus_one));
    ring_limit = clip_burst_above(ring_left_minus_one);
    free_limit = clip_burst(free_room);
    limit_next = page_limit;
    if (ring_limit < limit_next) begin
      limit_next = ring_limit;
    end
    if (free_limit < limit_next) begin
      limit_next = free_limit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_record_addr_q <= '0;
      limit_q <= '0;
    end else begin
      next_record_addr_q <= regs_dma_ring.base + RECORD_ADDR_W'(issue_index_q);
      limit_q <= limit_next;
    end
  end

  // Decide a burst from registered state only
  assign issue_full = unbound_q >= OCCUPANCY_W'(limit_q);
  assign issue_records = issue_full ? limit_q : unbound_q[BURST_SIZE_W-1:0];
  assign issue = (state_q == RING_RUN) && !response_fail && !seq_dma_clear.active &&
      (settle_q == '0) && !aw_valid_q && (bursts_q != BURST_COUNT_W'(DMA_MAX_BURSTS)) &&
      (limit_q != '0) && (unbound_q != '0) && (issue_full || newest_last_q);

  // Hold the address until accepted
  assign aw_taken = aw_valid_q && m_axi_awready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= '0;
      aw_len_q   <= '0;
    end else if (issue) begin
      aw_valid_q <= 1'b1;
      aw_addr_q  <= {next_record_addr_q, RECORD_LSB'(0)};
      aw_len_q   <= 8'({issue_records, BEAT_W'(0)} - 1);
    end else if (aw_taken) begin
      aw_valid_q <= 1'b0;
    end
  end

  // Read the responses one cycle after their handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_seen_q  <= 1'b0;
      b_error_q <= 1'b0;
    end else begin
      b_seen_q  <= m_axi_bvalid && m_axi_bready;
      b_error_q <= (m_axi_bresp != AXI_RESP_OKAY);
    end
  end

  // Ignore a response that no burst owes
  assign response_seen = b_seen_q && (bursts_q != '0);
  assign response_ok = response_seen && !b_error_q;
  assign response_fail = response_seen && b_error_q;
  assign response_written = response_ok && (state_q == RING_RUN);
  assign response_records = burst_records_q[burst_response_q];

  // Track issued bursts
  assign write_records = burst_records_q[burst_write_q];
  assign write_last_beat = {
    (BURST_BEAT_W - BEAT_W)'(write_records - 1'b1), BEAT_W'(RECORD_BEATS - 1)
  };
  assign w_burst_last = (burst_beat_q == write_last_beat);
  assign w_load = (write_bursts_q != '0) && (!w_valid_q || m_axi_wready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_records_q <= '0;
      burst_push_q <= '0;
      burst_write_q <= '0;
      burst_response_q <= '0;
      bursts_q <= '0;
      write_bursts_q <= '0;
      records_pending_q <= '0;
    end else begin
      if (issue) begin
        burst_records_q[burst_push_q] <= issue_records;
        burst_push_q <= burst_push_q + 1'b1;
      end
      if (w_load && w_burst_last) begin
        burst_write_q <= burst_write_q + 1'b1;
      end
      if (response_seen) begin
        burst_response_q <= burst_response_q + 1'b1;
      end
      if (issue != response_seen) begin
        bursts_q <= issue ? bursts_q + 1'b1 : bursts_q - 1'b1;
      end
      if (issue != (w_load && w_burst_last)) begin
        write_bursts_q <= issue ? write_bursts_q + 1'b1 : write_bursts_q - 1'b1;
      end
      if (issue || response_seen) begin
        records_pending_q <= records_pending_q +
            (issue ? PENDING_W'(issue_records) : '0) -
            (response_seen ? PENDING_W'(response_records) : '0);
      end
    end
  end

  // Send beats from the buffer, one a cycle while the slave takes them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_last_q <= 1'b0;
      burst_beat_q <= '0;
      read_beat_q <= '0;
    end else if (w_load) begin
      w_valid_q <= 1'b1;
      w_last_q <= w_burst_last;
      burst_beat_q <= w_burst_last ? '0 : burst_beat_q + 1'b1;
      read_beat_q <= read_beat_q + 1'b1;
    end else if (m_axi_wready) begin
      w_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      w_data_q <= buffer_rdata[AXI_DATA_W*read_beat_q[BEAT_W-1:0]+:AXI_DATA_W];
    end
  end

  assign record_freed = w_load && (read_beat_q[BEAT_W-1:0] == BEAT_W'(RECORD_BEATS - 1));

  // Store records
  cq_ram_1r1w #(
      .WIDTH(RECORD_W),
      .DEPTH(DMA_BUFFER_RECORDS)
  ) u_buffer (
      .clk  (clk),
      .we   (record_store),
      .waddr(write_slot_q),
      .wdata(obs_dma_record),
      .raddr(read_beat_q[READ_W-1:BEAT_W]),
      .rdata(buffer_rdata)
  );

  // Move the buffer pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_slot_q <= '0;
      bind_slot_q <= '0;
      occupancy_q <= '0;
      unbound_q <= '0;
      newest_last_q <= 1'b0;
    end else begin
      if (discard) begin
        write_slot_q <= bind_slot_q;
      end else if (record_store) begin
        write_slot_q <= write_slot_q + 1'b1;
      end
      if (issue) begin
        bind_slot_q <= bind_slot_q + BUFFER_SLOT_W'(issue_records);
      end
      if (record_store || record_freed || discard) begin
        occupancy_q <= occupancy_q + OCCUPANCY_W'(record_store) - OCCUPANCY_W'(record_freed) -
            (discard ? unbound_q : '0);
      end
      if (discard) begin
        unbound_q <= '0;
      end else if (record_store || issue) begin
        unbound_q <= unbound_q + OCCUPANCY_W'(record_store) -
            (issue ? OCCUPANCY_W'(issue_records) : '0);
      end
      if (record_store) begin
        newest_last_q <= obs_dma_record_last;
      end
    end
  end

  // Step the error state
  assign drain_done = (state_q == RING_DRAIN) && (bursts_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= RING_RUN;
      discard_q <= 1'b0;
    end else begin
      discard_q <= response_fail;
      if (response_fail) begin
        state_q <= RING_ERROR;
      end else if ((state_q == RING_ERROR) && regs_dma_ring.error_clear) begin
        state_q <= RING_DRAIN;
      end else if (drain_done) begin
        state_q <= RING_RUN;
      end
    end
  end

  // Wait for the limit pipeline after any pointer or ring change
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (issue || drain_done || regs_dma_ring.restart) begin
      settle_q <= 2'(SETTLE_CYCLES);
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  // Advance the issue pointer and the tail
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_index_q <= '0;
      tail_q <= '0;
    end else begin
      if (regs_dma_ring.restart) begin
        issue_index_q <= '0;
      end else if (drain_done) begin
        issue_index_q <= tail_q;
      end else if (issue) begin
        issue_index_q <= (issue_index_q + RING_INDEX_W'(issue_records)) & ring_mask;
      end
      if (regs_dma_ring.restart) begin
        tail_q <= '0;
      end else if (response_written) begin
        tail_q <= (tail_q + RING_INDEX_W'(response_records)) & ring_mask;
      end
    end
  end

  // Count written and dropped records
  always_comb begin
    dropped_next = DMA_COUNT_W'(record_drop);
    if (response_fail && (state_q == RING_RUN)) begin
      dropped_next = dropped_next + DMA_COUNT_W'(records_pending_q);
    end
    if (discard_q) begin
      dropped_next = dropped_next + DMA_COUNT_W'(unbound_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_written_q <= '0;
      records_dropped_q <= '0;
    end else begin
      records_written_q <= response_written ? DMA_COUNT_W'(response_records) : '0;
      records_dropped_q <= dropped_next;
    end
  end

  // Report to the registers and the sequencer
  assign dma_regs_status.tail = tail_q;
  assign dma_regs_status.idle = (occupancy_q == '0) && (bursts_q == '0);
  assign dma_regs_status.response_error = response_fail;
  assign dma_regs_status.records_written = records_written_q;
  assign dma_regs_status.records_dropped = records_dropped_q;
  assign dma_seq_busy = (bursts_q != '0);

  // Drive the write master
  assign m_axi_awid = DMA_AWID;
  assign m_axi_awaddr = aw_addr_q;
  assign m_axi_awlen = aw_len_q;
  assign m_axi_awsize = 3'($clog2(AXI_DATA_W / 8));
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = DMA_AWCACHE;
  assign m_axi_awprot = DMA_AWPROT;
  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_wdata = w_data_q;
  assign m_axi_wstrb = '1;
  assign m_axi_wlast = w_last_q;
  assign m_axi_wvalid = w_valid_q;
  assign m_axi_bready = rst_n;

endmodule
