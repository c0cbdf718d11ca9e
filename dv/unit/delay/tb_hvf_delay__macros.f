+define+HVF_ASAP7_MACROS
-f rtl/common/macros/hvf_macro_models.f
-f dv/unit/delay/tb_hvf_delay.f
