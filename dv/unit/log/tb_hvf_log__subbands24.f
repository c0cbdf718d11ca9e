+define+HVF_CHANNELS=3072
+define+HVF_SUBBANDS=24
+define+HVF_MAX_WINDOW=1024
-f dv/unit/log/tb_hvf_log.f
