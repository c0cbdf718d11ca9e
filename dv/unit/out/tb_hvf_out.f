+incdir+rtl/include
-f rtl/common/hvf_common.f
-f rtl/out/out.f
-f dv/checkers/hvf_checkers.f
dv/checkers/hvf_out_chk.sv
dv/checkers/hvf_out_bind.sv
dv/unit/out/tb_hvf_out.sv
