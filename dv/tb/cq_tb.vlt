// Simulator waivers for the testbench and the reference model

`verilator_config

// Class code mixes table fields, counters and cycle times of different widths on purpose, and
// every such operation widens or narrows by the language rules
lint_off -rule WIDTHEXPAND -file "*dv/tb/*.svh"
lint_off -rule WIDTHTRUNC -file "*dv/tb/*.svh"
