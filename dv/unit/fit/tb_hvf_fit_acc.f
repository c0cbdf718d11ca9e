+incdir+rtl/include
-f rtl/common/hvf_common.f
-f rtl/log/log.f
-f rtl/fit/fit.f
-f dv/checkers/hvf_checkers.f
dv/unit/fit/tb_hvf_fit_acc.sv
