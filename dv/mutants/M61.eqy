# Mutant M61 against the unmutated processor read stages without soft priors
#
# A processor built without soft priors selects its FRESH channel term from the prior alone, so
# the constant soft prior word of that build reaches no output, whatever its value.

[gold]
read_slang gold/cq_pkg.sv gold/cq_proc_pkg.sv gold/cq_fifo_ctrl.sv gold/cq_proc_read.sv --top cq_proc_read -G SOFT_PRIORS=0
prep -top cq_proc_read

[gate]
read_slang rtl/cq_pkg.sv rtl/cq_proc_pkg.sv rtl/cq_fifo_ctrl.sv rtl/cq_proc_read.sv --top cq_proc_read -G SOFT_PRIORS=0
prep -top cq_proc_read

[match *]
gold-nomatch *soft_prior_r1_q
gate-nomatch *soft_prior_r1_q

[strategy sat]
use sat
depth 1
