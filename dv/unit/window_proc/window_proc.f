// Window processor unit testbench

-F ../../../rtl/cq_rtl.f
-F ../../../rtl/cq_checkers.f
tb_window_proc_pkg.sv
tb_window_proc.sv
