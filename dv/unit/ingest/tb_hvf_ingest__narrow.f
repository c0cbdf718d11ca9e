+define+HVF_CHANNELS=1024
+define+HVF_SUBBANDS=32
+define+HVF_MAX_WINDOW=32
-f dv/unit/ingest/tb_hvf_ingest.f
