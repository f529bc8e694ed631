// Post-processor unit testbench, reduced build

-F ../../../rtl/cq_rtl_reduced.f
-F ../../../rtl/cq_checkers.f
tb_post_pkg.sv
tb_post.sv
