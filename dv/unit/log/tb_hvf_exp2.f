+incdir+rtl/include
-f rtl/log/log.f
dv/unit/log/tb_hvf_exp2.sv
