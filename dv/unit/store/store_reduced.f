// Store unit testbench, reduced build

-F ../../../rtl/cq_rtl_reduced.f
-F ../../../rtl/cq_checkers.f
cq_store_if.sv
cq_store_model_pkg.sv
cq_store_tb_pkg.sv
tb_store.sv
