+incdir+rtl/include
-f rtl/common/hvf_common.f
-f rtl/mask/mask.f
-f dv/checkers/hvf_checkers.f
dv/checkers/hvf_mask_chk.sv
dv/checkers/hvf_mask_bind.sv
dv/unit/mask/tb_hvf_mask.sv
