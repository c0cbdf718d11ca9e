+incdir+rtl/include
-f rtl/common/hvf_common.f
-f rtl/fetch/fetch.f
-f dv/checkers/hvf_checkers.f
dv/checkers/hvf_fetch_ring_view_chk.sv
dv/checkers/hvf_fetch_chk.sv
dv/checkers/hvf_fetch_rob_chk.sv
dv/checkers/hvf_fetch_bind.sv
dv/unit/fetch/tb_hvf_fetch_setup.sv
