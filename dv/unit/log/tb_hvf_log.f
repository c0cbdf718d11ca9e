+incdir+rtl/include
-f rtl/common/hvf_common.f
-f rtl/log/log.f
-f dv/checkers/hvf_checkers.f
dv/checkers/hvf_log_chk.sv
dv/checkers/hvf_log_bind.sv
dv/unit/log/tb_hvf_log.sv
