// Gate-level testbench of the reduced build, paths relative to this file
// The netlist and the cell models are added by the run, so only the package is taken from the RTL.
+define+CQ_REDUCED
../../rtl/cq_pkg.sv
-F ../tb/cq_tb_ports.f
cq_gate_reset_checker.sv
