// Top-level testbench without the RTL, paths relative to this file
-F ../model/model.f
-F ../models/macros.f
+incdir+.
cq_axis_if.sv
cq_apb_if.sv
cq_ff_if.sv
cq_axi_if.sv
cq_probe_if.sv
cq_tb_port_checker.sv
cq_post_check_pkg.sv
cq_cover.sv
cq_tb_pkg.sv
cq_tb.sv
