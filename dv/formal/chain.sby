[tasks]
safety
flush_local
flush
clear
post_path

[options]
safety: mode prove
flush_local: mode prove
flush: mode prove
clear: mode prove
safety: depth 2
flush_local: depth 3
flush: depth 2
clear: depth 2
post_path: mode bmc
post_path: depth 40

[engines]
safety: smtbmc bitwuzla
flush_local: smtbmc bitwuzla
flush: smtbmc bitwuzla
clear: smtbmc bitwuzla
post_path: abc bmc3

[script]
safety: read_slang -DFORMAL -DCQ_FORMAL_POST_OFF --top cq_formal_chain --blackboxed-module cq_ingest --blackboxed-module cq_regs --blackboxed-module cq_cfg_tables --blackboxed-module cq_store --blackboxed-module cq_window_proc --blackboxed-module cq_result_dma --blackboxed-module cq_prior --blackboxed-module cq_post -F rtl/cq_rtl_reduced.f rtl/checkers/cq_chain_props_checker.sv rtl/checkers/cq_binds_props.sv cq_formal_stream.sv cq_formal_chain.sv
post_path: read_slang -DFORMAL -DCQ_FORMAL_LATENCY -DCQ_FORMAL_POST_PATH --top cq_formal_chain --blackboxed-module cq_ingest --blackboxed-module cq_regs --blackboxed-module cq_cfg_tables --blackboxed-module cq_store --blackboxed-module cq_window_proc --blackboxed-module cq_result_dma --blackboxed-module cq_prior --blackboxed-module cq_post -F rtl/cq_rtl_reduced.f rtl/checkers/cq_chain_props_checker.sv rtl/checkers/cq_binds_props.sv cq_formal_stream.sv cq_formal_chain.sv
flush_local: read_slang -DFORMAL -DCQ_FORMAL_POST_OFF -DCQ_FORMAL_FAIR -DCQ_FORMAL_LATENCY -DCQ_FORMAL_HELPERS_ASSUMED -DCQ_FORMAL_LOCAL_ONLY --top cq_formal_chain --blackboxed-module cq_ingest --blackboxed-module cq_regs --blackboxed-module cq_cfg_tables --blackboxed-module cq_store --blackboxed-module cq_window_proc --blackboxed-module cq_result_dma --blackboxed-module cq_prior --blackboxed-module cq_post -F rtl/cq_rtl_reduced.f rtl/checkers/cq_chain_props_checker.sv rtl/checkers/cq_binds_props.sv cq_formal_stream.sv cq_formal_chain.sv
flush: read_slang -DFORMAL -DCQ_FORMAL_POST_OFF -DCQ_FORMAL_FAIR -DCQ_FORMAL_LATENCY -DCQ_FORMAL_HELPERS_ASSUMED -DCQ_FORMAL_LOCAL_ASSUMED --top cq_formal_chain --blackboxed-module cq_ingest --blackboxed-module cq_regs --blackboxed-module cq_cfg_tables --blackboxed-module cq_store --blackboxed-module cq_window_proc --blackboxed-module cq_result_dma --blackboxed-module cq_prior --blackboxed-module cq_post -F rtl/cq_rtl_reduced.f rtl/checkers/cq_chain_props_checker.sv rtl/checkers/cq_binds_props.sv cq_formal_stream.sv cq_formal_chain.sv
clear: read_slang -DFORMAL -DCQ_FORMAL_LATENCY -DCQ_FORMAL_CLEAR --top cq_formal_chain --blackboxed-module cq_ingest --blackboxed-module cq_regs --blackboxed-module cq_cfg_tables --blackboxed-module cq_store --blackboxed-module cq_window_proc --blackboxed-module cq_result_dma --blackboxed-module cq_prior --blackboxed-module cq_post -F rtl/cq_rtl_reduced.f rtl/checkers/cq_chain_props_checker.sv rtl/checkers/cq_binds_props.sv cq_formal_stream.sv cq_formal_chain.sv
cutpoint -blackbox
hierarchy -top cq_formal_chain
safety: chformal -assert -remove c:*.a_flush_bound c:*.a_clear_bound
flush_local: chformal -assert -remove c:*.a_*
flush: chformal -assert -remove c:*.a_commit_order c:*.a_ff_order c:*.a_record_order c:*.a_end_record c:*.a_pending_bounded c:*.a_window_flags c:*.a_window_isolated c:*.a_abort_cleared c:*.a_fold_isolated c:*.a_syn_isolated c:*.a_capture_isolated c:*.a_empty_behind_end c:*.a_clear_bound c:*.a_clear_empties c:*.a_clear_no_stale c:*.a_fold_hold_live c:*.a_fold_owed_covers c:*.a_fold_owed_bound c:*.a_capture_drained c:*.a_retired_blocked
clear: chformal -assert -remove c:*.a_* c:*.a_clear_bound %d
clear: chformal -assert -remove c:h_*
post_path: chformal -assert -remove c:h_* c:*.a_*
prep -top cq_formal_chain
tee -q -o assertions.list select -list t:$check r:FLAVOR=assert %i

[files]
rtl ../../rtl
cq_formal_top.svh
cq_formal_stream.sv
cq_formal_chain.sv
