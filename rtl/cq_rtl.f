// Decoder RTL, shipped build

// Packages
cq_pkg.sv
cq_proc_pkg.sv

// Wrappers and primitives
cq_reset_sync.sv
cq_ram_size_check.sv
cq_fifo.sv
cq_fifo_ctrl.sv
cq_ram_1r1w.sv
cq_ram_1r1w_reg.sv
cq_ram_1r2w.sv

// Front end
cq_ingest.sv
cq_cfg_slot_pkg.sv
cq_cfg_slot_memory3.sv
cq_cfg_slot_check.sv
cq_cfg_tables.sv
cq_regs.sv
cq_prior.sv
cq_bin_buffer.sv

// Store
cq_store_bank.sv
cq_store_scoreboard.sv
cq_store_state.sv
cq_store_syndrome.sv
cq_store.sv

// Window processor
cq_proc_issue.sv
cq_proc_read.sv
cq_proc_check.sv
cq_proc_walk.sv
cq_proc_writeback.sv
cq_window_proc.sv

// Chain, commit and observables
cq_seq_phase.sv
cq_chain_seq.sv
cq_post_basis.sv
cq_post_engine.sv
cq_post.sv
cq_commit_walk.sv
cq_commit.sv
cq_obs_flips.sv
cq_obs_frame.sv

// Result DMA
cq_result_dma.sv

// Top
cq_top.sv
