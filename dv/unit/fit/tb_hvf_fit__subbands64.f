+define+HVF_CHANNELS=4096
+define+HVF_SUBBANDS=64
+define+HVF_MAX_WINDOW=1024
-f dv/unit/fit/tb_hvf_fit.f
