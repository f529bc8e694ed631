[tasks]
bmc
safety_pdr
safety_ind
flush

[options]
mode prove
bmc: mode bmc
bmc: depth 60
safety_ind: depth 2
flush: depth 40

[engines]
safety_pdr: abc pdr
safety_ind: smtbmc bitwuzla
bmc: smtbmc yices
flush: abc pdr

[script]
safety_pdr: read_slang -DFORMAL --blackboxed-module cq_ingest --blackboxed-module cq_regs --blackboxed-module cq_cfg_tables --blackboxed-module cq_store --blackboxed-module cq_window_proc --blackboxed-module cq_result_dma --blackboxed-module cq_prior --top cq_formal_chain -F rtl/cq_rtl_reduced.f rtl/checkers/cq_chain_props_checker.sv rtl/checkers/cq_binds_props.sv cq_formal_chain.sv
safety_ind: read_slang -DFORMAL --blackboxed-module cq_ingest --blackboxed-module cq_regs --blackboxed-module cq_cfg_tables --blackboxed-module cq_store --blackboxed-module cq_window_proc --blackboxed-module cq_result_dma --blackboxed-module cq_prior --top cq_formal_chain -F rtl/cq_rtl_reduced.f rtl/checkers/cq_chain_props_checker.sv rtl/checkers/cq_binds_props.sv cq_formal_chain.sv
bmc: read_slang -DFORMAL --blackboxed-module cq_ingest --blackboxed-module cq_regs --blackboxed-module cq_cfg_tables --blackboxed-module cq_store --blackboxed-module cq_window_proc --blackboxed-module cq_result_dma --blackboxed-module cq_prior --top cq_formal_chain -F rtl/cq_rtl_reduced.f rtl/checkers/cq_chain_props_checker.sv rtl/checkers/cq_binds_props.sv cq_formal_chain.sv
flush: read_slang -DFORMAL -DCQ_FORMAL_FAIR --blackboxed-module cq_ingest --blackboxed-module cq_regs --blackboxed-module cq_cfg_tables --blackboxed-module cq_store --blackboxed-module cq_window_proc --blackboxed-module cq_result_dma --blackboxed-module cq_prior --top cq_formal_chain -F rtl/cq_rtl_reduced.f rtl/checkers/cq_chain_props_checker.sv rtl/checkers/cq_binds_props.sv cq_formal_chain.sv
cutpoint -blackbox
hierarchy -top cq_formal_chain
safety_pdr: chformal -assert -remove c:*.a_flush_bound
safety_ind: chformal -assert -remove c:*.a_flush_bound
bmc: chformal -assert -remove c:*.a_flush_bound
prep -top cq_formal_chain

[files]
rtl ../../rtl
cq_formal_chain.sv
