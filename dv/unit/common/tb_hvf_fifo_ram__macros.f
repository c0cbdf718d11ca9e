+define+HVF_ASAP7_MACROS
-f rtl/common/macros/hvf_macro_models.f
-f dv/unit/common/tb_hvf_fifo_ram.f
