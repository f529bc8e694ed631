// AXI write master checker

module cq_axi_master_checker
  import cq_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input cq_ring_ctrl_t                    regs_dma_ring,
    input logic          [    AXI_ID_W-1:0] m_axi_awid,
    input logic          [  AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic          [             7:0] m_axi_awlen,
    input logic          [             2:0] m_axi_awsize,
    input logic          [             1:0] m_axi_awburst,
    input logic          [             3:0] m_axi_awcache,
    input logic          [             2:0] m_axi_awprot,
    input logic                             m_axi_awvalid,
    input logic                             m_axi_awready,
    input logic          [  AXI_DATA_W-1:0] m_axi_wdata,
    input logic          [AXI_DATA_W/8-1:0] m_axi_wstrb,
    input logic                             m_axi_wlast,
    input logic                             m_axi_wvalid,
    input logic                             m_axi_wready,
    input logic          [    AXI_ID_W-1:0] m_axi_bid,
    input logic          [             1:0] m_axi_bresp,
    input logic                             m_axi_bvalid,
    input logic                             m_axi_bready
);

  localparam int unsigned PAGE_W = $clog2(PAGE_BYTES);
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned BURST_BEATS = BURST_RECORDS * RECORD_BEATS;
  localparam int unsigned FLIGHT_W = $clog2(DMA_MAX_BURSTS + 2);
  localparam int unsigned OWED_W = $clog2((DMA_MAX_BURSTS + 1) * BURST_BEATS + 1);
  localparam int unsigned QUEUE_SLOTS = 8;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_SLOTS);
  localparam int unsigned RECORD_SHIFT = $clog2(RECORD_BYTES);
  localparam int unsigned SPAN_W = AXI_ADDR_W + 1;

  logic                aw_fire;
  logic                aw_new;
  logic                address_waiting_q;
  logic                w_fire;
  logic                b_fire;
  logic [FLIGHT_W-1:0] in_flight_q;
  logic [  OWED_W-1:0] beats_owed_q;
  logic [         7:0] beat_index_q;
  logic [         7:0] length_queue_q    [QUEUE_SLOTS];
  logic [ QUEUE_W-1:0] queue_write_q;
  logic [ QUEUE_W-1:0] queue_read_q;
  logic [   QUEUE_W:0] queue_level_q;
  logic [         7:0] current_length;
  logic                last_expected;
  logic [    PAGE_W:0] burst_end_in_page;
  logic [  SPAN_W-1:0] ring_base_address;
  logic [  SPAN_W-1:0] ring_offset;
  logic [  SPAN_W-1:0] burst_end_record;
  logic [  SPAN_W-1:0] ring_records;
  logic [         4:0] burst_records;
  logic                unused_inputs;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign aw_new = m_axi_awvalid && !address_waiting_q;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign unused_inputs = ^{m_axi_bid, m_axi_bresp, regs_dma_ring.head, regs_dma_ring.restart,
                           regs_dma_ring.error_clear};

  // Place the presented burst in the page and in the ring
  assign burst_records = 5'((m_axi_awlen + 8'd1) >> 2);
  assign burst_end_in_page = {1'b0, m_axi_awaddr[PAGE_W-1:0]} +
      ((PAGE_W + 1)'(m_axi_awlen) + (PAGE_W + 1)'(1)) * (PAGE_W + 1)'(BEAT_BYTES);
  assign ring_base_address = SPAN_W'({regs_dma_ring.base, 5'd0});
  assign ring_offset = SPAN_W'(m_axi_awaddr) - ring_base_address;
  assign burst_end_record = (ring_offset >> RECORD_SHIFT) + SPAN_W'(burst_records);
  assign ring_records = SPAN_W'(1) << regs_dma_ring.size;

  // Track bursts in flight and the W beats owed. A burst owes its beats from the cycle that
  // its address is presented, because the beats need not wait for awready.
  assign current_length = (queue_level_q == '0) ? m_axi_awlen : length_queue_q[queue_read_q];
  assign last_expected = (beat_index_q == current_length);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_q <= '0;
      address_waiting_q <= 1'b0;
      beats_owed_q <= '0;
      beat_index_q <= '0;
      queue_write_q <= '0;
      queue_read_q <= '0;
      queue_level_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + FLIGHT_W'(aw_fire) - FLIGHT_W'(b_fire);
      address_waiting_q <= m_axi_awvalid && !m_axi_awready;
      beats_owed_q <= beats_owed_q + (aw_new ? OWED_W'(m_axi_awlen) + OWED_W'(1) : '0) -
          OWED_W'(w_fire);
      if (aw_new) begin
        length_queue_q[queue_write_q] <= m_axi_awlen;
        queue_write_q <= queue_write_q + QUEUE_W'(1);
      end
      if (w_fire) begin
        beat_index_q <= last_expected ? '0 : beat_index_q + 8'd1;
        if (last_expected) begin
          queue_read_q <= queue_read_q + QUEUE_W'(1);
        end
      end
      queue_level_q <= queue_level_q + (QUEUE_W + 1)'(aw_new) -
          (QUEUE_W + 1)'(w_fire && last_expected);
    end
  end

  // Check the ports in reset once a reset edge has cleared the flops. The flag starts at zero
  // in simulation, before any reset, so it carries an initial value on purpose.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end
  end

  assert_idle_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen_q |->
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready)
  else $error("axi master: awvalid, wvalid or bready high in reset");

  assert_bready_out_of_reset :
  assert property (@(posedge clk) rst_n && reset_seen_q |-> m_axi_bready)
  else $error("axi master: bready low out of reset");

  // Check the fixed burst attributes
  assert_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> (m_axi_awlen[1:0] == 2'b11) && (m_axi_awlen < 8'(BURST_BEATS)))
  else $error("axi master: awlen %0d is not 4n-1 for 1 to 4 records", m_axi_awlen);

  assert_burst_attributes :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> (m_axi_awsize == 3'($clog2(
      BEAT_BYTES
  ))) && (m_axi_awburst == AXI_BURST_INCR) && (m_axi_awid == DMA_AWID) &&
      (m_axi_awcache == DMA_AWCACHE) && (m_axi_awprot == DMA_AWPROT))
  else $error("axi master: wrong awsize, awburst, awid, awcache or awprot");

  assert_full_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> (&m_axi_wstrb))
  else $error("axi master: wstrb not all ones");

  // Check the burst against the 4 KiB page and the ring
  assert_no_page_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> burst_end_in_page <= (PAGE_W + 1)'(PAGE_BYTES))
  else $error("axi master: burst at %h crosses a 4 KiB boundary", m_axi_awaddr);

  assert_ring_size_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> (regs_dma_ring.size >= RING_SIZE_W'(RING_SIZE_MIN)) &&
      (regs_dma_ring.size <= RING_SIZE_W'(RING_SIZE_MAX)))
  else $error("axi master: burst issued with ring size %0d", regs_dma_ring.size);

  assert_inside_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> (SPAN_W'(m_axi_awaddr) >= ring_base_address) &&
      (ring_offset[RECORD_SHIFT-1:0] == '0) && (burst_end_record <= ring_records))
  else $error("axi master: burst at %h leaves the ring or is not record aligned", m_axi_awaddr);

  // Check the bursts in flight and the beats owed
  assert_bursts_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight_q <= FLIGHT_W'(DMA_MAX_BURSTS))
  else $error("axi master: more than %0d bursts in flight", DMA_MAX_BURSTS);

  assert_response_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> (in_flight_q != '0))
  else $error("axi master: write response accepted with no burst in flight");

  assert_beat_owed :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> (beats_owed_q != '0) || aw_new)
  else $error("axi master: W beat with no presented address owing it");

  assert_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> (m_axi_wlast == last_expected))
  else
    $error(
        "axi master: wlast %0b on beat %0d of a burst of %0d",
        m_axi_wlast,
        beat_index_q,
        current_length + 8'd1
    );

  // Check that every valid holds its payload until ready
  assert_address_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache,
       m_axi_awprot}
  ))
  else $error("axi master: address dropped or changed before awready");

  assert_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("axi master: W beat dropped or changed before wready");

endmodule
