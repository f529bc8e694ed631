// Bound checkers, simulation only

checkers/cq_ingest_checker.sv
checkers/cq_cfg_tables_checker.sv
checkers/cq_regs_checker.sv
checkers/cq_store_checker.sv
checkers/cq_bin_buffer_checker.sv
checkers/cq_window_proc_checker.sv
checkers/cq_chain_seq_checker.sv
checkers/cq_commit_checker.sv
checkers/cq_obs_frame_checker.sv
checkers/cq_result_dma_checker.sv
checkers/cq_fifo_checker.sv
checkers/cq_axi_master_checker.sv
checkers/cq_chain_props_checker.sv
checkers/cq_boundary_props_checker.sv
checkers/cq_post_checker.sv

// Binds
checkers/cq_binds_common.sv
checkers/cq_binds_frontend.sv
checkers/cq_binds_store.sv
checkers/cq_binds_proc.sv
checkers/cq_binds_chain.sv
checkers/cq_binds_dma.sv
checkers/cq_binds_axi.sv
checkers/cq_binds_props.sv
checkers/cq_binds_boundary.sv
checkers/cq_binds_post.sv
