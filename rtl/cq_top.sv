// Collioure-QLDPC decoder top

module cq_top
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Syndrome stream
    input  logic [AXIS_W-1:0] s_axis_tdata,
    input  logic              s_axis_tvalid,
    output logic              s_axis_tready,
    input  logic              s_axis_tlast,

    // Register port
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb,
    input  logic [             2:0] apb_pprot,
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pready,
    output logic                    apb_pslverr,

    // Record write master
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
    output logic                    m_axi_bready,

    // Feed-forward port
    output logic           ff_valid,
    input  logic           ff_ready,
    output cq_ff_payload_t ff_payload,

    output logic irq
);

  logic rst_n_sync;

  cq_ctrl_t regs_core_ctrl;
  cq_event_t ingest_regs_event;
  cq_event_t obs_regs_event;
  logic seq_regs_window_empty;
  logic seq_regs_slot_done;
  logic [TIMER_W-1:0] seq_regs_slot_cycles;

  cq_table_req_t regs_cfg_req;
  cq_table_rsp_t cfg_regs_rsp;
  logic regs_cfg_swap_req;
  cq_cfg_status_t cfg_regs_status;
  logic cfg_seq_swap_pending;
  logic seq_cfg_swap;
  cq_cfg_active_t cfg_core_active;
  cq_obs_row_req_t obs_cfg_row_req;
  logic [DATA_VARS-1:0] cfg_obs_row;

  logic ingest_seq_head_valid;
  cq_round_entry_t ingest_seq_head;
  logic seq_ingest_pop;
  cq_round_bins_t ingest_bin_bins;

  cq_seq_proc_t seq_proc_ctrl;
  cq_proc_status_t [NUM_PROC-1:0] proc_seq_status;
  cq_store_shift_t seq_store_shift;
  logic seq_commit_retire_push;
  cq_retire_t seq_commit_retire;
  logic seq_commit_drain_z;
  logic seq_commit_drain_x;
  logic commit_seq_shift_ready;
  logic commit_seq_idle;
  logic obs_seq_ff_taken;
  logic obs_seq_records_taken;
  logic obs_seq_idle;

  logic [NUM_PROC-1:0][NUM_BANKS-1:0] proc_store_read_banks;
  cq_var_read_req_t [NUM_PROC-1:0] proc_store_var_req;
  logic [NUM_PROC-1:0] store_proc_var_ready;
  cq_var_read_data_t [NUM_PROC-1:0] store_proc_var_data;
  cq_prior_t [NUM_PROC-1:0] prior_proc_value;
  cq_chan_word_t bin_proc_prior;
  // verilator lint_off UNUSEDSIGNAL
  // The hit flag is for the checkers
  logic bin_proc_hit;
  // verilator lint_on UNUSEDSIGNAL
  cq_chan_write_t [NUM_PROC-1:0] proc_store_chan_write;
  cq_post_write_t [NUM_PROC-1:0] proc_store_post_write;
  cq_row_req_t [NUM_PROC-1:0] proc_store_cmsg_req;
  cq_cmsg_read_data_t [NUM_PROC-1:0] store_proc_cmsg_data;
  cq_cmsg_write_t [NUM_PROC-1:0] proc_store_cmsg_write;
  cq_row_req_t [NUM_PROC-1:0] proc_store_syn_req;
  logic [NUM_PROC-1:0][CIRC-1:0] store_proc_syn_data;
  logic [NUM_SIDES-1:0][WINDOW-1:0] commit_proc_fold_hold;
  logic [NUM_SIDES-1:0][WINDOW-1:0] commit_proc_post_hold;
  logic [NUM_SIDES-1:0] seq_commit_post_release;

  cq_bank_t commit_store_capture_bank;
  logic [VARS-1:0] store_commit_capture_faults;
  cq_side_levels_t store_commit_capture_levels;
  logic [SLOT_W-1:0] commit_store_syn_slot;
  logic [NUM_SIDES-1:0][CHECKS-1:0] store_commit_syn;
  cq_syn_folds_t commit_store_fold;
  logic [NUM_SIDES-1:0] commit_store_block_valid;
  logic [NUM_SIDES-1:0][SLOT_W-1:0] commit_store_block_slot;

  logic commit_obs_valid;
  logic obs_commit_ready;
  cq_commit_t commit_obs_data;

  logic obs_dma_record_valid;
  logic dma_obs_record_ready;
  cq_record_t obs_dma_record;
  logic obs_dma_record_last;

  cq_clear_t seq_core_clear;
  cq_ring_ctrl_t regs_dma_ring;
  cq_dma_status_t dma_regs_status;
  logic dma_seq_busy;

  // Reset release
  cq_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n_in  (rst_n),
      .rst_n_sync(rst_n_sync)
  );

  // Registers
  cq_regs u_regs (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .apb_psel             (apb_psel),
      .apb_penable          (apb_penable),
      .apb_pwrite           (apb_pwrite),
      .apb_paddr            (apb_paddr),
      .apb_pwdata           (apb_pwdata),
      .apb_pstrb            (apb_pstrb),
      .apb_pprot            (apb_pprot),
      .apb_prdata           (apb_prdata),
      .apb_pready           (apb_pready),
      .apb_pslverr          (apb_pslverr),
      .regs_core_ctrl       (regs_core_ctrl),
      .regs_cfg_req         (regs_cfg_req),
      .cfg_regs_rsp         (cfg_regs_rsp),
      .regs_cfg_swap_req    (regs_cfg_swap_req),
      .cfg_regs_status      (cfg_regs_status),
      .ingest_regs_event    (ingest_regs_event),
      .obs_regs_event       (obs_regs_event),
      .seq_regs_window_empty(seq_regs_window_empty),
      .seq_regs_slot_done   (seq_regs_slot_done),
      .seq_regs_slot_cycles (seq_regs_slot_cycles),
      .seq_regs_clear       (seq_core_clear),
      .regs_dma_ring        (regs_dma_ring),
      .dma_regs_status      (dma_regs_status),
      .irq                  (irq)
  );

  // Configuration tables
  cq_cfg_tables u_cfg_tables (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .regs_cfg_req        (regs_cfg_req),
      .cfg_regs_rsp        (cfg_regs_rsp),
      .regs_cfg_swap_req   (regs_cfg_swap_req),
      .cfg_regs_status     (cfg_regs_status),
      .cfg_seq_swap_pending(cfg_seq_swap_pending),
      .seq_cfg_swap        (seq_cfg_swap),
      .cfg_core_active     (cfg_core_active),
      .obs_cfg_row_req     (obs_cfg_row_req),
      .cfg_obs_row         (cfg_obs_row)
  );

  // Syndrome ingest
  cq_ingest u_ingest (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .s_axis_tdata         (s_axis_tdata),
      .s_axis_tvalid        (s_axis_tvalid),
      .s_axis_tready        (s_axis_tready),
      .s_axis_tlast         (s_axis_tlast),
      .seq_ingest_clear     (seq_core_clear),
      .ingest_seq_head_valid(ingest_seq_head_valid),
      .ingest_seq_head      (ingest_seq_head),
      .seq_ingest_pop       (seq_ingest_pop),
      .ingest_bin_bins      (ingest_bin_bins),
      .ingest_regs_event    (ingest_regs_event)
  );

  // Chain and termination sequencer
  cq_chain_seq u_chain_seq (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .regs_seq_ctrl          (regs_core_ctrl),
      .cfg_seq_memory3        (cfg_core_active.memory3),
      .ingest_seq_head_valid  (ingest_seq_head_valid),
      .ingest_seq_head        (ingest_seq_head),
      .seq_ingest_pop         (seq_ingest_pop),
      .cfg_seq_swap_pending   (cfg_seq_swap_pending),
      .seq_cfg_swap           (seq_cfg_swap),
      .seq_proc_ctrl          (seq_proc_ctrl),
      .proc_seq_status        (proc_seq_status),
      .seq_store_shift        (seq_store_shift),
      .seq_commit_retire_push (seq_commit_retire_push),
      .seq_commit_retire      (seq_commit_retire),
      .seq_commit_drain_z     (seq_commit_drain_z),
      .seq_commit_drain_x     (seq_commit_drain_x),
      .seq_commit_post_release(seq_commit_post_release),
      .commit_seq_shift_ready (commit_seq_shift_ready),
      .commit_seq_idle        (commit_seq_idle),
      .obs_seq_ff_taken       (obs_seq_ff_taken),
      .obs_seq_records_taken  (obs_seq_records_taken),
      .obs_seq_idle           (obs_seq_idle),
      .obs_seq_ff_valid       (ff_valid),
      .seq_core_clear         (seq_core_clear),
      .dma_seq_busy           (dma_seq_busy),
      .seq_regs_window_empty  (seq_regs_window_empty),
      .seq_regs_slot_done     (seq_regs_slot_done),
      .seq_regs_slot_cycles   (seq_regs_slot_cycles)
  );

  // Prior lookup
  cq_prior u_prior (
      .cfg_prior_active  (cfg_core_active),
      .proc_prior_var_req(proc_store_var_req),
      .prior_proc_value  (prior_proc_value)
  );

  // Soft bins of the newest rounds, read by processor 0
  cq_bin_buffer u_bin_buffer (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .cfg_bin_active  (cfg_core_active),
      .seq_bin_shift   (seq_store_shift),
      .seq_bin_clear   (seq_core_clear),
      .ingest_bin_bins (ingest_bin_bins),
      .proc_bin_var_req(proc_store_var_req[0]),
      .bin_proc_prior  (bin_proc_prior),
      .bin_proc_hit    (bin_proc_hit)
  );

  // Message and posterior store
  cq_store u_store (
      .clk                        (clk),
      .rst_n                      (rst_n_sync),
      .seq_store_clear            (seq_core_clear),
      .cfg_store_threshold        (cfg_core_active.post.threshold),
      .proc_store_read_banks      (proc_store_read_banks),
      .proc_store_var_req         (proc_store_var_req),
      .store_proc_var_ready       (store_proc_var_ready),
      .store_proc_var_data        (store_proc_var_data),
      .proc_store_chan_write      (proc_store_chan_write),
      .proc_store_post_write      (proc_store_post_write),
      .proc_store_cmsg_req        (proc_store_cmsg_req),
      .store_proc_cmsg_data       (store_proc_cmsg_data),
      .proc_store_cmsg_write      (proc_store_cmsg_write),
      .proc_store_syn_req         (proc_store_syn_req),
      .store_proc_syn_data        (store_proc_syn_data),
      .seq_store_shift            (seq_store_shift),
      .commit_store_capture_bank  (commit_store_capture_bank),
      .store_commit_capture_faults(store_commit_capture_faults),
      .store_commit_capture_levels(store_commit_capture_levels),
      .commit_store_syn_slot      (commit_store_syn_slot),
      .store_commit_syn           (store_commit_syn),
      .commit_store_fold          (commit_store_fold),
      .commit_store_block_valid   (commit_store_block_valid),
      .commit_store_block_slot    (commit_store_block_slot)
  );

  // Window processors
  for (genvar proc = 0; proc < NUM_PROC; proc++) begin : g_proc
    cq_window_proc #(
        .PROC_INDEX(proc)
    ) u_window_proc (
        .clk                  (clk),
        .rst_n                (rst_n_sync),
        .cfg_proc_active      (cfg_core_active),
        .seq_proc_ctrl        (seq_proc_ctrl),
        .proc_seq_status      (proc_seq_status[proc]),
        .commit_proc_fold_hold(commit_proc_fold_hold),
        .commit_proc_post_hold(commit_proc_post_hold),
        .proc_store_read_banks(proc_store_read_banks[proc]),
        .proc_store_var_req   (proc_store_var_req[proc]),
        .store_proc_var_ready (store_proc_var_ready[proc]),
        .store_proc_var_data  (store_proc_var_data[proc]),
        .prior_proc_value     (prior_proc_value[proc]),
        .bin_proc_prior       ((proc == 0) ? bin_proc_prior : '0),
        .proc_store_chan_write(proc_store_chan_write[proc]),
        .proc_store_post_write(proc_store_post_write[proc]),
        .proc_store_cmsg_req  (proc_store_cmsg_req[proc]),
        .store_proc_cmsg_data (store_proc_cmsg_data[proc]),
        .proc_store_cmsg_write(proc_store_cmsg_write[proc]),
        .proc_store_syn_req   (proc_store_syn_req[proc]),
        .store_proc_syn_data  (store_proc_syn_data[proc])
    );
  end

  // Commit and residual
  cq_commit u_commit (
      .clk                        (clk),
      .rst_n                      (rst_n_sync),
      .cfg_commit_active          (cfg_core_active),
      .seq_commit_clear           (seq_core_clear),
      .seq_commit_retire_push     (seq_commit_retire_push),
      .seq_commit_retire          (seq_commit_retire),
      .seq_commit_drain_z         (seq_commit_drain_z),
      .seq_commit_drain_x         (seq_commit_drain_x),
      .commit_seq_shift_ready     (commit_seq_shift_ready),
      .commit_seq_idle            (commit_seq_idle),
      .seq_commit_post_release    (seq_commit_post_release),
      .commit_proc_fold_hold      (commit_proc_fold_hold),
      .commit_proc_post_hold      (commit_proc_post_hold),
      .commit_store_capture_bank  (commit_store_capture_bank),
      .store_commit_capture_faults(store_commit_capture_faults),
      .store_commit_capture_levels(store_commit_capture_levels),
      .commit_store_syn_slot      (commit_store_syn_slot),
      .store_commit_syn           (store_commit_syn),
      .commit_store_fold          (commit_store_fold),
      .commit_store_block_valid   (commit_store_block_valid),
      .commit_store_block_slot    (commit_store_block_slot),
      .commit_obs_valid           (commit_obs_valid),
      .obs_commit_ready           (obs_commit_ready),
      .commit_obs_data            (commit_obs_data)
  );

  // Observables, frames and records
  cq_obs_frame u_obs_frame (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .regs_obs_ctrl        (regs_core_ctrl),
      .seq_obs_clear        (seq_core_clear),
      .commit_obs_valid     (commit_obs_valid),
      .obs_commit_ready     (obs_commit_ready),
      .commit_obs_data      (commit_obs_data),
      .obs_cfg_row_req      (obs_cfg_row_req),
      .cfg_obs_row          (cfg_obs_row),
      .ff_valid             (ff_valid),
      .ff_ready             (ff_ready),
      .ff_payload           (ff_payload),
      .obs_dma_record_valid (obs_dma_record_valid),
      .dma_obs_record_ready (dma_obs_record_ready),
      .obs_dma_record       (obs_dma_record),
      .obs_dma_record_last  (obs_dma_record_last),
      .obs_seq_ff_taken     (obs_seq_ff_taken),
      .obs_seq_records_taken(obs_seq_records_taken),
      .obs_seq_idle         (obs_seq_idle),
      .obs_regs_event       (obs_regs_event)
  );

  // Result DMA
  cq_result_dma u_result_dma (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .regs_dma_ring       (regs_dma_ring),
      .dma_regs_status     (dma_regs_status),
      .seq_dma_clear       (seq_core_clear),
      .dma_seq_busy        (dma_seq_busy),
      .obs_dma_record_valid(obs_dma_record_valid),
      .dma_obs_record_ready(dma_obs_record_ready),
      .obs_dma_record      (obs_dma_record),
      .obs_dma_record_last (obs_dma_record_last),
      .m_axi_awid          (m_axi_awid),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_awlen         (m_axi_awlen),
      .m_axi_awsize        (m_axi_awsize),
      .m_axi_awburst       (m_axi_awburst),
      .m_axi_awcache       (m_axi_awcache),
      .m_axi_awprot        (m_axi_awprot),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awready       (m_axi_awready),
      .m_axi_wdata         (m_axi_wdata),
      .m_axi_wstrb         (m_axi_wstrb),
      .m_axi_wlast         (m_axi_wlast),
      .m_axi_wvalid        (m_axi_wvalid),
      .m_axi_wready        (m_axi_wready),
      .m_axi_bid           (m_axi_bid),
      .m_axi_bresp         (m_axi_bresp),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready)
  );

endmodule
