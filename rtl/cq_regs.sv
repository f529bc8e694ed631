// Register block

module cq_regs
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register port
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb,
    // verilator lint_off UNUSEDSIGNAL
    // Protection attributes do not change any access, so they are not decoded
    input  logic [             2:0] apb_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pready,
    output logic                    apb_pslverr,

    output cq_ctrl_t regs_core_ctrl,

    // Table space
    output cq_table_req_t  regs_cfg_req,
    input  cq_table_rsp_t  cfg_regs_rsp,
    output logic           regs_cfg_swap_req,
    input  cq_cfg_status_t cfg_regs_status,

    // Events and status
    input cq_event_t               ingest_regs_event,
    input cq_event_t               obs_regs_event,
    input logic                    seq_regs_window_empty,
    input logic                    seq_regs_slot_done,
    input logic      [TIMER_W-1:0] seq_regs_slot_cycles,
    input cq_clear_t               seq_regs_clear,

    // Record ring
    output cq_ring_ctrl_t  regs_dma_ring,
    input  cq_dma_status_t dma_regs_status,

    output logic irq
);

  localparam int unsigned STRB_W = APB_DATA_W / 8;
  localparam int unsigned NUM_COUNTERS = 13;
  localparam int unsigned EVENT_COUNTERS = NUM_COUNTERS - 1;
  localparam int unsigned MAX_SLOT_COUNTER = 10;
  localparam int unsigned COUNTER_INDEX_W = 4;
  localparam int unsigned HALF_W = APB_DATA_W / 2;
  localparam int unsigned IRQ_W = 2;
  localparam int unsigned IRQ_ERROR = 0;
  localparam int unsigned IRQ_RECORD = 1;
  localparam int unsigned FEATURE_COUPLING_W = 4;

  // Build options shown in FEATURES
  localparam logic [APB_DATA_W-1:0] FEATURES_VALUE = (APB_DATA_W'(1) << FEATURE_SOFT) |
      (APB_DATA_W'(COUPLING > COUPLING_MEM2) << FEATURE_MEM3) | (APB_DATA_W'(1) << FEATURE_POST) |
      (APB_DATA_W'(FEATURE_COUPLING_W'(COUPLING)) << FEATURE_COUPLING_LSB);

  typedef enum logic [3:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CTRL,
    SEL_STATUS,
    SEL_TABLE,
    SEL_ERR_STATUS,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_RING_BASE_LO,
    SEL_RING_BASE_HI,
    SEL_RING_SIZE,
    SEL_RING_HEAD,
    SEL_RING_TAIL,
    SEL_FEATURES,
    SEL_COUNTER
  } cq_reg_sel_e;

  // Captured access
  logic access_captured_q;
  logic access_decoded_q;
  cq_reg_sel_e access_sel_q;
  logic access_error_q;
  logic [APB_DATA_W-1:0] access_rdata_q;
  logic access_rmw_q;
  logic access_write_q;
  logic [APB_ADDR_W-1:0] access_addr_q;
  logic [APB_DATA_W-1:0] access_wdata_q;
  logic [STRB_W-1:0] access_strb_q;
  logic table_write_phase_q;
  logic table_active_q;
  logic [APB_DATA_W-1:0] table_merge_q;

  // Decode of the current address
  cq_reg_sel_e decode_sel;
  logic decode_error;
  logic [APB_DATA_W-1:0] decode_rdata;

  // Registers
  logic ctrl_enable_q;
  logic ctrl_fault_record_enable_q;
  logic ctrl_swap_req_q;
  logic ctrl_soft_clear_q;
  logic [ERR_W-1:0] err_status_q;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [AXI_ADDR_W-1:5] ring_base_q;
  logic [RING_SIZE_W-1:0] ring_size_q;
  logic [RING_INDEX_W-1:0] ring_head_q;
  logic [NUM_COUNTERS-1:0][APB_DATA_W-1:0] counter_value;
  logic [APB_DATA_W-1:0] max_slot_q;

  // Access control
  logic access_phase;
  logic capture;
  logic decode;
  logic table_done;
  logic local_write;
  logic ring_setting;
  logic ring_refused;
  logic clear_busy;
  logic [APB_DATA_W-1:0] strobe_mask;
  logic [APB_DATA_W-1:0] status_value;
  logic [ERR_W-1:0] err_set;
  logic [EVENT_COUNTERS-1:0][DMA_COUNT_W-1:0] counter_increment;
  cq_event_t ingest_event_q;
  cq_event_t obs_event_q;
  logic slot_done_q;
  logic unused_clear_flush;
  logic [TIMER_W-1:0] slot_cycles_q;

  function automatic logic address_is(input logic [APB_ADDR_W-1:2] word);
    return access_addr_q[APB_ADDR_W-1:2] == word;
  endfunction

  assign access_phase = apb_psel && apb_penable;

  // Capture once per transfer, in the setup phase or, after a reset, in the access phase
  assign capture = apb_psel && !access_captured_q;
  assign decode = access_captured_q && !access_decoded_q;

  for (genvar lane = 0; lane < STRB_W; lane++) begin : g_strobe
    assign strobe_mask[8*lane+:8] = {8{access_strb_q[lane]}};
  end

  // Decode the address
  always_comb begin
    decode_sel = SEL_NONE;
    unique casez (access_addr_q[APB_ADDR_W-1:2])
      REG_ID[APB_ADDR_W-1:2]: decode_sel = SEL_ID;
      REG_CTRL[APB_ADDR_W-1:2]: decode_sel = SEL_CTRL;
      REG_STATUS[APB_ADDR_W-1:2]: decode_sel = SEL_STATUS;
      REG_CODE_DIM[APB_ADDR_W-1:2], REG_NORM[APB_ADDR_W-1:2], REG_PRIOR_CLASS[APB_ADDR_W-1:2],
      REG_PRIOR_X[APB_ADDR_W-1:2], REG_PRIOR_Z[APB_ADDR_W-1:2],
      REG_STRENGTH_LO[APB_ADDR_W-1:2], REG_STRENGTH_HI[APB_ADDR_W-1:2],
      REG_POST_CFG[APB_ADDR_W-1:2]:
      decode_sel = SEL_TABLE;
      REG_ERR_STATUS[APB_ADDR_W-1:2]: decode_sel = SEL_ERR_STATUS;
      REG_IRQ_STATUS[APB_ADDR_W-1:2]: decode_sel = SEL_IRQ_STATUS;
      REG_IRQ_ENABLE[APB_ADDR_W-1:2]: decode_sel = SEL_IRQ_ENABLE;
      REG_RING_BASE_LO[APB_ADDR_W-1:2]: decode_sel = SEL_RING_BASE_LO;
      REG_RING_BASE_HI[APB_ADDR_W-1:2]: decode_sel = SEL_RING_BASE_HI;
      REG_RING_SIZE[APB_ADDR_W-1:2]: decode_sel = SEL_RING_SIZE;
      REG_RING_HEAD[APB_ADDR_W-1:2]: decode_sel = SEL_RING_HEAD;
      REG_RING_TAIL[APB_ADDR_W-1:2]: decode_sel = SEL_RING_TAIL;
      REG_FEATURES[APB_ADDR_W-1:2]: decode_sel = SEL_FEATURES;
      14'b0000_0000_10????: begin
        if (access_addr_q[2+:COUNTER_INDEX_W] < COUNTER_INDEX_W'(NUM_COUNTERS)) begin
          decode_sel = SEL_COUNTER;
        end
      end
      14'b0000_01??_????_??, 14'b0000_1???_????_??: decode_sel = SEL_TABLE;
      default: decode_sel = SEL_NONE;
    endcase
  end

  // Refuse unmapped addresses and ring sizes outside the limits
  assign decode_error = (decode_sel == SEL_NONE) ||
      (access_write_q && (decode_sel == SEL_RING_SIZE) && access_strb_q[0] &&
       ((access_wdata_q[RING_SIZE_W-1:0] > RING_SIZE_W'(RING_SIZE_MAX)) ||
        (access_wdata_q[RING_SIZE_W-1:0] < RING_SIZE_W'(RING_SIZE_MIN))));

  // Show a requested check or clear as busy from the cycle after the write
  assign unused_clear_flush = seq_regs_clear.flush;
  assign clear_busy = seq_regs_clear.active || ctrl_soft_clear_q;

  assign status_value = {
    24'd0,
    cfg_regs_status.active_post,
    cfg_regs_status.shadow_memory3,
    cfg_regs_status.active_memory3,
    dma_regs_status.idle,
    cfg_regs_status.check_busy || ctrl_swap_req_q,
    clear_busy,
    seq_regs_window_empty,
    cfg_regs_status.swap_pending
  };

  // Select the read value as an AND-OR over address matches, in parallel with the decode
  always_comb begin
    logic [APB_DATA_W-1:0] counter_read;
    counter_read = '0;
    for (int unsigned index = 0; index < NUM_COUNTERS; index++) begin
      if (access_addr_q[2+:COUNTER_INDEX_W] == COUNTER_INDEX_W'(index)) begin
        counter_read = counter_value[index];
      end
    end
    decode_rdata = '0;
    if (address_is(REG_ID[APB_ADDR_W-1:2])) begin
      decode_rdata = decode_rdata | CQ_ID_VALUE;
    end
    if (address_is(REG_CTRL[APB_ADDR_W-1:2])) begin
      decode_rdata = decode_rdata | {30'd0, ctrl_fault_record_enable_q, ctrl_enable_q};
    end
    if (address_is(REG_STATUS[APB_ADDR_W-1:2])) begin
      decode_rdata = decode_rdata | status_value;
    end
    if (address_is(REG_ERR_STATUS[APB_ADDR_W-1:2])) begin
      decode_rdata = decode_rdata | APB_DATA_W'(err_status_q);
    end
    if (address_is(REG_IRQ_STATUS[APB_ADDR_W-1:2])) begin
      decode_rdata = decode_rdata | APB_DATA_W'(irq_status_q);
    end
    if (address_is(REG_IRQ_ENABLE[APB_ADDR_W-1:2])) begin
      decode_rdata = decode_rdata | APB_DATA_W'(irq_enable_q);
    end
    if (address_is(REG_RING_BASE_LO[APB_ADDR_W-1:2])) begin
      decode_rdata = decode_rdata | {ring_base_q[31:5], 5'd0};
    end
    if (address_is(REG_RING_BASE_HI[APB_ADDR_W-1:2])) begin
      decode_rdata = decode_rdata | APB_DATA_W'(ring_base_q[AXI_ADDR_W-1:32]);
    end
    if (address_is(REG_RING_SIZE[APB_ADDR_W-1:2])) begin
      decode_rdata = decode_rdata | APB_DATA_W'(ring_size_q);
    end
    if (address_is(REG_RING_HEAD[APB_ADDR_W-1:2])) begin
      decode_rdata = decode_rdata | APB_DATA_W'(ring_head_q);
    end
    if (address_is(REG_RING_TAIL[APB_ADDR_W-1:2])) begin
      decode_rdata = decode_rdata | APB_DATA_W'(dma_regs_status.tail);
    end
    if (address_is(REG_FEATURES[APB_ADDR_W-1:2])) begin
      decode_rdata = decode_rdata | FEATURES_VALUE;
    end
    if (access_addr_q[APB_ADDR_W-1:2+COUNTER_INDEX_W] ==
        REG_COUNTER_BASE[APB_ADDR_W-1:2+COUNTER_INDEX_W]) begin
      decode_rdata = decode_rdata | counter_read;
    end
  end

  // Capture the transfer, then decode it in the first access cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_captured_q <= 1'b0;
      access_rmw_q <= 1'b0;
      access_write_q <= 1'b0;
      access_addr_q <= '0;
      access_wdata_q <= '0;
      access_strb_q <= '0;
    end else if (capture) begin
      access_captured_q <= 1'b1;
      access_rmw_q <= apb_pwrite && (apb_pstrb != '1);
      access_write_q <= apb_pwrite;
      access_addr_q <= apb_paddr;
      access_wdata_q <= apb_pwdata;
      access_strb_q <= apb_pstrb;
    end else if (apb_pready) begin
      access_captured_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_decoded_q <= 1'b0;
      access_sel_q <= SEL_NONE;
      access_error_q <= 1'b0;
      access_rdata_q <= '0;
      table_active_q <= 1'b0;
    end else if (decode) begin
      access_decoded_q <= 1'b1;
      access_sel_q <= decode_sel;
      access_error_q <= decode_error;
      access_rdata_q <= decode_rdata;
      table_active_q <= (decode_sel == SEL_TABLE);
    end else if (apb_pready) begin
      access_decoded_q <= 1'b0;
      table_active_q   <= 1'b0;
    end
  end

  // Forward table accesses, merging partial writes over a read
  assign regs_cfg_req.valid = table_active_q;
  assign regs_cfg_req.write = access_write_q && (!access_rmw_q || table_write_phase_q);
  assign regs_cfg_req.addr = access_addr_q;
  assign regs_cfg_req.wdata = table_write_phase_q ? table_merge_q : access_wdata_q;

  assign table_done = cfg_regs_rsp.ready &&
      (!access_rmw_q || table_write_phase_q || cfg_regs_rsp.error);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_write_phase_q <= 1'b0;
    end else if (regs_cfg_req.valid && cfg_regs_rsp.ready) begin
      table_write_phase_q <= access_rmw_q && !table_write_phase_q && !cfg_regs_rsp.error;
    end
  end

  always_ff @(posedge clk) begin
    if (regs_cfg_req.valid && cfg_regs_rsp.ready && !table_write_phase_q) begin
      table_merge_q <= (cfg_regs_rsp.rdata & ~strobe_mask) | (access_wdata_q & strobe_mask);
    end
  end

  // Refuse ring settings in the completing cycle unless the ring is idle in that cycle
  assign ring_setting = (access_sel_q == SEL_RING_BASE_LO) ||
      (access_sel_q == SEL_RING_BASE_HI) || (access_sel_q == SEL_RING_SIZE);
  assign ring_refused = access_write_q && ring_setting && !dma_regs_status.idle;

  // Complete the transfer
  assign apb_pready = access_phase && access_decoded_q &&
      ((access_sel_q != SEL_TABLE) || table_done);
  assign apb_pslverr = apb_pready &&
      ((access_sel_q == SEL_TABLE) ? cfg_regs_rsp.error : (access_error_q || ring_refused));
  assign apb_prdata = (access_sel_q == SEL_TABLE) ? cfg_regs_rsp.rdata : access_rdata_q;

  assign local_write = apb_pready && access_write_q && (access_sel_q != SEL_TABLE) &&
      !access_error_q && !ring_refused;

  // Update control and ring registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable_q <= 1'b0;
      ctrl_fault_record_enable_q <= 1'b0;
      ctrl_swap_req_q <= 1'b0;
      ctrl_soft_clear_q <= 1'b0;
      irq_enable_q <= '0;
      ring_base_q <= '0;
      ring_size_q <= '0;
      ring_head_q <= '0;
    end else begin
      ctrl_swap_req_q <= local_write && (access_sel_q == SEL_CTRL) && access_strb_q[0] &&
          access_wdata_q[2];
      ctrl_soft_clear_q <= local_write && (access_sel_q == SEL_CTRL) && access_strb_q[0] &&
          access_wdata_q[3] && !clear_busy;
      if (local_write && access_strb_q[0]) begin
        unique case (access_sel_q)
          SEL_CTRL: begin
            ctrl_enable_q <= access_wdata_q[0];
            ctrl_fault_record_enable_q <= access_wdata_q[1];
          end
          SEL_IRQ_ENABLE: irq_enable_q <= access_wdata_q[IRQ_W-1:0];
          SEL_RING_BASE_HI: ring_base_q[AXI_ADDR_W-1:32] <= access_wdata_q[AXI_ADDR_W-33:0];
          SEL_RING_SIZE: ring_size_q <= access_wdata_q[RING_SIZE_W-1:0];
          default: ;
        endcase
      end
      if (local_write && (access_sel_q == SEL_RING_BASE_LO)) begin
        ring_base_q[31:5] <= (ring_base_q[31:5] & ~strobe_mask[31:5]) |
            (access_wdata_q[31:5] & strobe_mask[31:5]);
      end
      if (local_write && (access_sel_q == SEL_RING_HEAD)) begin
        ring_head_q <= (ring_head_q & ~strobe_mask[RING_INDEX_W-1:0]) |
            (access_wdata_q[RING_INDEX_W-1:0] & strobe_mask[RING_INDEX_W-1:0]);
      end
    end
  end

  assign regs_core_ctrl.enable = ctrl_enable_q;
  assign regs_core_ctrl.fault_record_enable = ctrl_fault_record_enable_q;
  assign regs_core_ctrl.soft_clear = ctrl_soft_clear_q;
  assign regs_cfg_swap_req = ctrl_swap_req_q;

  // Drive the ring settings and their pulses
  assign regs_dma_ring.base = ring_base_q;
  assign regs_dma_ring.size = ring_size_q;
  assign regs_dma_ring.head = ring_head_q;
  assign regs_dma_ring.restart = local_write && ring_setting;
  assign regs_dma_ring.error_clear = local_write && access_strb_q[0] &&
      (access_sel_q == SEL_ERR_STATUS) && access_wdata_q[ERR_DMA_RESPONSE] &&
      !err_set[ERR_DMA_RESPONSE];

  // Register events ahead of the counters and status bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_event_q <= '0;
      obs_event_q <= '0;
      slot_done_q <= 1'b0;
      slot_cycles_q <= '0;
    end else begin
      ingest_event_q <= ingest_regs_event;
      obs_event_q <= obs_regs_event;
      slot_done_q <= seq_regs_slot_done;
      slot_cycles_q <= seq_regs_slot_cycles;
    end
  end

  // Collect error events; a new event wins over a clear in the same cycle. The DMA's status
  // comes from its own flops, so it is not registered again and its error pulse meets the
  // error clear in the cycle that the DMA acts on both.
  always_comb begin
    err_set = ingest_event_q.error | obs_event_q.error;
    err_set[ERR_TABLE_REFUSED] = err_set[ERR_TABLE_REFUSED] || cfg_regs_status.refused;
    err_set[ERR_DMA_RESPONSE] = err_set[ERR_DMA_RESPONSE] || dma_regs_status.response_error;
    err_set[ERR_RECORDS_DROPPED] = err_set[ERR_RECORDS_DROPPED] ||
        (dma_regs_status.records_dropped != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_status_q <= '0;
      irq_status_q <= '0;
    end else begin
      if (local_write && access_strb_q[0] && (access_sel_q == SEL_ERR_STATUS)) begin
        err_status_q <= (err_status_q & ~access_wdata_q[ERR_W-1:0]) | err_set;
      end else begin
        err_status_q <= err_status_q | err_set;
      end
      if (local_write && access_strb_q[0] && (access_sel_q == SEL_IRQ_STATUS)) begin
        irq_status_q <= irq_status_q & ~access_wdata_q[IRQ_W-1:0];
      end
      if (|err_set) begin
        irq_status_q[IRQ_ERROR] <= 1'b1;
      end
      if (dma_regs_status.records_written != '0) begin
        irq_status_q[IRQ_RECORD] <= 1'b1;
      end
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // Gather counter increments from every source
  function automatic logic [DMA_COUNT_W-1:0] both(input logic ingest_bit, input logic obs_bit);
    return DMA_COUNT_W'(ingest_bit) + DMA_COUNT_W'(obs_bit);
  endfunction

  function automatic logic [DMA_COUNT_W-1:0] sides(input logic [NUM_SIDES-1:0] ingest_bits,
                                                   input logic [NUM_SIDES-1:0] obs_bits);
    return DMA_COUNT_W'($countones(ingest_bits)) + DMA_COUNT_W'($countones(obs_bits));
  endfunction

  always_comb begin
    counter_increment[0] = both(ingest_event_q.round_accepted, obs_event_q.round_accepted);
    counter_increment[1] = both(ingest_event_q.round_committed, obs_event_q.round_committed);
    counter_increment[2] = both(ingest_event_q.experiment_ended, obs_event_q.experiment_ended);
    counter_increment[3] = both(ingest_event_q.experiment_aborted, obs_event_q.experiment_aborted);
    counter_increment[4] = both(ingest_event_q.error[ERR_GAP], obs_event_q.error[ERR_GAP]);
    counter_increment[5] = both(ingest_event_q.error[ERR_SHORT], obs_event_q.error[ERR_SHORT]);
    counter_increment[6] = both(ingest_event_q.error[ERR_LONG], obs_event_q.error[ERR_LONG]);
    counter_increment[7] =
        both(ingest_event_q.error[ERR_DROPPED_ROUND], obs_event_q.error[ERR_DROPPED_ROUND]);
    counter_increment[8] = dma_regs_status.records_written;
    counter_increment[9] = dma_regs_status.records_dropped;

    // Counters 11 and 12 sit past the largest slot time
    counter_increment[10] =
        sides(ingest_event_q.side_post_processed, obs_event_q.side_post_processed);
    counter_increment[11] = sides(ingest_event_q.side_unsolved, obs_event_q.side_unsolved);
  end

  // Count events in two halves with a registered carry, saturating at the top
  for (genvar index = 0; index < EVENT_COUNTERS; index++) begin : g_counter
    localparam int unsigned COUNTER = (index < MAX_SLOT_COUNTER) ? index : index + 1;

    logic [HALF_W-1:0] low_q;
    logic [HALF_W-1:0] high_q;
    logic [HALF_W-1:0] high_next_q;
    logic carry_q;
    logic [HALF_W:0] low_sum;
    logic high_full;

    assign low_sum   = {1'b0, low_q} + (HALF_W + 1)'(counter_increment[index]);
    assign high_full = &high_q;

    // An increment is at most 17 (a DMA error), so low carries arrive at least 2^16 / 17
    // cycles apart and a pending carry never meets a new one
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        low_q <= '0;
        high_q <= '0;
        high_next_q <= HALF_W'(1);
        carry_q <= 1'b0;
      end else begin
        if (counter_increment[index] != '0) begin
          low_q <= (high_full && low_sum[HALF_W]) ? '1 : low_sum[HALF_W-1:0];
        end
        carry_q <= !high_full && low_sum[HALF_W];
        if (carry_q) begin
          high_q <= high_next_q;
          high_next_q <= high_next_q + HALF_W'(1);
        end
      end
    end

    // Read the pending carry through a mux, because an adder here would sit behind the address
    assign counter_value[COUNTER] = {carry_q ? high_next_q : high_q, low_q};
  end

  // Track the longest slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_slot_q <= '0;
    end else if (slot_done_q && (APB_DATA_W'(slot_cycles_q) > max_slot_q)) begin
      max_slot_q <= APB_DATA_W'(slot_cycles_q);
    end
  end

  assign counter_value[MAX_SLOT_COUNTER] = max_slot_q;

endmodule
