+define+HVF_CHANNELS=4096
+define+HVF_SUBBANDS=16
+define+HVF_MAX_WINDOW=1024
-f rtl/hvf_files.f
