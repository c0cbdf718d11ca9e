+define+TB_DEPTH=64
+define+TB_AFULL_LEVEL=60
-f dv/unit/common/tb_hvf_fifo.f
