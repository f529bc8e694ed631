// Simulator waivers for the testbench and the reference model

`verilator_config

// Class code mixes table fields, counters and cycle times of different widths on purpose, and
// every such operation widens or narrows by the language rules
lint_off -rule WIDTHEXPAND -file "*dv/tb/*.svh"
lint_off -rule WIDTHTRUNC -file "*dv/tb/*.svh"

// The environment names a variable after a C++ word, which the simulator renames by itself
lint_off -rule SYMRSVDWORD -file "*dv/tb/*.svh"

// The result DMA unit model computes ring positions in 64 bits from 32-bit settings
lint_off -rule WIDTHEXPAND -file "*dv/unit/result_dma/*_pkg.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/result_dma/*_pkg.sv"

// The write-back stage computes the side-table read address and uses the read data in one
// combinational block, which the simulator schedules as a loop although no bit depends on
// itself. The warning concerns simulation speed only.
lint_off -rule UNOPTFLAT -file "*rtl/cq_proc_writeback.sv" -match "*u_writeback.slot_next*"

// The post-processor check clears a table of every variable's H0 column at once, a fill of
// 19,200 bits that the simulator counts as a replication past its limit
lint_off -rule WIDTHCONCAT -file "*dv/tb/cq_post_check_pkg.sv"
