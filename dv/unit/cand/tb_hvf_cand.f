+incdir+rtl/include
-f rtl/common/hvf_common.f
rtl/fetch/hvf_ring_view.v
-f rtl/cand/cand.f
-f dv/checkers/hvf_checkers.f
dv/checkers/hvf_cand_chk.sv
dv/checkers/hvf_cand_bind.sv
dv/unit/cand/tb_hvf_cand.sv
