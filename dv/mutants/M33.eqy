# Mutant M33 against the unmutated register block

[gold]
read_slang gold/cq_pkg.sv gold/cq_regs.sv --top cq_regs
prep -top cq_regs

[gate]
read_slang rtl/cq_pkg.sv rtl/cq_regs.sv --top cq_regs
prep -top cq_regs

[strategy sat]
use sat
depth 1
