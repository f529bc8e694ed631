// Reference model self-test, paths relative to this file
../../rtl/cq_pkg.sv
-F model.f
tb_model.sv
