+incdir+rtl/include
-f rtl/common/hvf_common.f
-f rtl/integ/integ.f
-f dv/checkers/hvf_checkers.f
dv/checkers/hvf_integ_chk.sv
dv/checkers/hvf_integ_bind.sv
dv/unit/integ/tb_hvf_integ.sv
