+incdir+rtl/include
-f rtl/common/hvf_common.f
-f rtl/cfg/cfg.f
-f dv/checkers/hvf_checkers.f
dv/checkers/hvf_cfg_chk.sv
dv/checkers/hvf_cfg_tbl_chk.sv
dv/checkers/hvf_cfg_tbl_hold_chk.sv
dv/checkers/hvf_cfg_bind.sv
dv/unit/cfg/tb_hvf_cfg.sv
