+define+HVF_ASAP7_MACROS
-f rtl/common/macros/hvf_macro_models.f
-f dv/unit/integ/tb_hvf_integ.f
