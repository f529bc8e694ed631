// Top-level testbench checked at the block's ports only, paths relative to this file
+define+CQ_TB_PORT_LEVEL
-F cq_tb.f
