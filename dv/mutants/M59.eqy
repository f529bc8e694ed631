# Mutant M59 against the unmutated syndrome banks
#
# The fold flag of a row only lets the row take its fold mask, and the mask is zero unless an
# element aims at that row, so a flag that defaults to one XORs zero and changes nothing.

[gold]
read_slang gold/cq_pkg.sv gold/cq_store_syndrome.sv --top cq_store_syndrome
prep -top cq_store_syndrome

[gate]
read_slang rtl/cq_pkg.sv rtl/cq_store_syndrome.sv --top cq_store_syndrome
prep -top cq_store_syndrome

[match *]
gold-nomatch *fold_here
gold-nomatch *fold_mask
gate-nomatch *fold_here
gate-nomatch *fold_mask

[strategy sat]
use sat
depth 1
