// Top-level testbench on the reduced build, paths relative to this file
-F ../../rtl/cq_rtl_reduced.f
-F ../../rtl/cq_checkers.f
-F ../model/model.f
+incdir+.
cq_axis_if.sv
cq_apb_if.sv
cq_ff_if.sv
cq_axi_if.sv
cq_probe_if.sv
cq_tb_port_checker.sv
cq_cover.sv
cq_tb_pkg.sv
cq_tb.sv
