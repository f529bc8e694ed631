# Mutant M30 against the unmutated window processor
#
# The submodules are the same files on both sides, so they are kept as black boxes and only
# the processor's own logic is compared.

[gold]
read_slang gold/cq_pkg.sv gold/cq_proc_pkg.sv gold/cq_fifo_ctrl.sv gold/cq_ram_size_check.sv gold/cq_ram_1r1w.sv gold/cq_proc_walk.sv gold/cq_proc_issue.sv gold/cq_proc_read.sv gold/cq_proc_check.sv gold/cq_proc_writeback.sv gold/cq_window_proc.sv --top cq_window_proc --blackboxed-module cq_ram_1r1w --blackboxed-module cq_proc_walk --blackboxed-module cq_proc_issue --blackboxed-module cq_proc_read --blackboxed-module cq_proc_check --blackboxed-module cq_proc_writeback
prep -top cq_window_proc

[gate]
read_slang rtl/cq_pkg.sv rtl/cq_proc_pkg.sv rtl/cq_fifo_ctrl.sv rtl/cq_ram_size_check.sv rtl/cq_ram_1r1w.sv rtl/cq_proc_walk.sv rtl/cq_proc_issue.sv rtl/cq_proc_read.sv rtl/cq_proc_check.sv rtl/cq_proc_writeback.sv rtl/cq_window_proc.sv --top cq_window_proc --blackboxed-module cq_ram_1r1w --blackboxed-module cq_proc_walk --blackboxed-module cq_proc_issue --blackboxed-module cq_proc_read --blackboxed-module cq_proc_check --blackboxed-module cq_proc_writeback
prep -top cq_window_proc

[strategy sat]
use sat
depth 1
