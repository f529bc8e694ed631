[tasks]
reads
scoreboard
writes

[options]
reads: mode prove
reads: depth 3
scoreboard: mode prove
scoreboard: depth 2
writes: mode bmc
writes: depth 20

[engines]
reads: smtbmc bitwuzla
scoreboard: smtbmc bitwuzla
writes: abc bmc3

[script]
read_slang -DFORMAL --top cq_formal_proc --blackboxed-module cq_ingest --blackboxed-module cq_regs --blackboxed-module cq_cfg_tables --blackboxed-module cq_result_dma --blackboxed-module cq_obs_frame --blackboxed-module cq_store_bank --blackboxed-module cq_store_syndrome --blackboxed-module cq_prior --blackboxed-module cq_proc_check --blackboxed-module cq_post -F rtl/cq_rtl_reduced.f rtl/checkers/cq_boundary_props_checker.sv rtl/checkers/cq_binds_boundary.sv cq_formal_stream.sv cq_formal_proc.sv
cutpoint -blackbox
hierarchy -top cq_formal_proc
reads: chformal -assert -remove c:*.a_row_isolated c:*.a_finish_not_held c:*.a_read_not_pending c:*.a_pending_agrees c:*.a_write_after_read c:*.a_write_isolated c:*.a_row_write_isolated c:*.a_committed_untouched c:*.a_capture_complete c:*.a_fold_isolated c:*.a_write_after_capture c:*.a_z_bank_held c:w_blocks_held c:w_stages_held c:w_layers_held c:w_choice_held c:w_finish_held
scoreboard: chformal -assert -assert2assume c:h_window_formed c:h_stream_agrees c:h_match_agrees c:h_phase_agrees c:h_found_live c:h_queue_live c:h_choice_live c:h_tags_live
scoreboard: chformal -assert -remove c:*.a_read_isolated c:*.a_write_isolated c:*.a_row_write_isolated c:*.a_committed_untouched c:*.a_capture_complete c:*.a_fold_isolated c:*.a_write_after_capture c:*.a_z_bank_held
writes: chformal -assert -remove c:*.a_read_isolated c:*.a_row_isolated c:*.a_read_not_pending c:*.a_pending_agrees c:*.a_write_after_read c:*.a_committed_untouched c:*.a_capture_complete c:*.a_fold_isolated c:*.a_finish_not_held c:h_window_formed c:h_stream_agrees c:h_match_agrees c:h_phase_agrees c:h_found_live c:h_queue_live c:h_choice_live c:h_tags_live c:w_blocks_held c:w_stages_held c:w_layers_held c:w_choice_held c:w_finish_held
prep -top cq_formal_proc
tee -q -o assertions.list select -list t:$check r:FLAVOR=assert %i

[files]
rtl ../../rtl
cq_formal_top.svh
cq_formal_stream.sv
cq_formal_proc.sv
