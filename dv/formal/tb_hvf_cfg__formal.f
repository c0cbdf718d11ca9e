-f dv/unit/cfg/tb_hvf_cfg.f
dv/checkers/hvf_formal_cfg_chk.sv
dv/checkers/hvf_formal_cfg_bind.sv
dv/checkers/hvf_formal_cfg_smax_chk.sv
dv/checkers/hvf_formal_cfg_smax_bind.sv
