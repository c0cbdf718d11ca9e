-f dv/unit/fetch/tb_hvf_fetch.f
dv/checkers/hvf_formal_rob_chk.sv
dv/checkers/hvf_formal_rob_bind.sv
