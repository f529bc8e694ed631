// Lint waivers for the RTL

`verilator_config

// Reset synchronizer: the first stage feeds the second stage's data pin while the
// synchronized output is an asynchronous reset elsewhere, which is its purpose
lint_off -rule SYNCASYNCNET -file "*/cq_reset_sync.sv"

// Packages hold the register map and shared widths, and each build uses only part of them
lint_off -rule UNUSEDPARAM -file "*/cq_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/cq_proc_pkg.sv"
