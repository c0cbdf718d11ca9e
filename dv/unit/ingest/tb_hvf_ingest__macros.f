+define+HVF_ASAP7_MACROS
-f rtl/common/macros/hvf_macro_models.f
-f dv/unit/ingest/tb_hvf_ingest.f
