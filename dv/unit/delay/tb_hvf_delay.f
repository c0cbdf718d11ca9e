+incdir+rtl/include
-f rtl/common/hvf_common.f
-f rtl/delay/delay.f
-f dv/checkers/hvf_checkers.f
dv/checkers/hvf_delay_chk.sv
dv/checkers/hvf_delay_bind.sv
dv/unit/delay/tb_hvf_delay.sv
