+define+HVF_CHANNELS=1024
+define+HVF_SUBBANDS=32
+define+HVF_MAX_WINDOW=32
-f dv/unit/out/tb_hvf_out.f
