# Mutant M21 against the unmutated write-back stage

[gold]
read_slang gold/cq_pkg.sv gold/cq_proc_pkg.sv gold/cq_proc_writeback.sv --top cq_proc_writeback
prep -top cq_proc_writeback

[gate]
read_slang rtl/cq_pkg.sv rtl/cq_proc_pkg.sv rtl/cq_proc_writeback.sv --top cq_proc_writeback
prep -top cq_proc_writeback

[strategy sat]
use sat
depth 1
