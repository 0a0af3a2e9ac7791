+define+TB_TOP_NO_QUEUE_TESTS
+define+TB_TOP_NO_PATH_TESTS
-f dv/top/tb_top.f
dv/top/tb_top_il.sv
