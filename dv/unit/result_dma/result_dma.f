// Result DMA unit testbench

-F ../../../rtl/cq_rtl.f
-F ../../../rtl/cq_checkers.f
cq_result_dma_if.sv
cq_result_dma_model_pkg.sv
cq_result_dma_tb_pkg.sv
tb_result_dma.sv
