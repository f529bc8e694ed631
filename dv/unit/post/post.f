// Post-processor unit testbench

-F ../../../rtl/cq_rtl.f
-F ../../../rtl/cq_checkers.f
tb_post_pkg.sv
tb_post.sv
