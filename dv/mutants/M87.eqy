# Mutant M87 against the unmutated register block
#
# Both builds set COUPLING to 3, above COUPLING_MEM2, so the memory-3 bit of FEATURES is one
# whether the build test reads > or >=.

[gold]
read_slang gold/cq_pkg.sv gold/cq_regs.sv --top cq_regs
prep -top cq_regs

[gate]
read_slang rtl/cq_pkg.sv rtl/cq_regs.sv --top cq_regs
prep -top cq_regs

[strategy sat]
use sat
depth 1
