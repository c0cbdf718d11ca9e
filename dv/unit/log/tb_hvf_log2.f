+incdir+rtl/include
-f rtl/log/log.f
dv/unit/log/tb_hvf_log2.sv
