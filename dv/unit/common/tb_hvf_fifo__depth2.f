+define+TB_DEPTH=2
+define+TB_AFULL_LEVEL=1
-f dv/unit/common/tb_hvf_fifo.f
