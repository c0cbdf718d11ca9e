+define+HVF_CHANNELS=8192
+define+HVF_SUBBANDS=8
+define+HVF_MAX_WINDOW=1024
-f dv/unit/ingest/tb_hvf_ingest.f
