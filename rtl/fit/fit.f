rtl/fit/hvf_fit_mul.v
rtl/fit/hvf_fit_acc.v
rtl/fit/hvf_fit_fpmul.v
rtl/fit/hvf_fit_fpadd.v
rtl/fit/hvf_fit_fpdiv.v
rtl/fit/hvf_fit_tofp.v
rtl/fit/hvf_fit_fromfp.v
rtl/fit/hvf_fit_root.v
rtl/fit/hvf_fit_engine.v
rtl/fit/hvf_fit_moments.v
rtl/fit/hvf_fit_solve.v
rtl/fit/hvf_fit_dm_moments.v
rtl/fit/hvf_fit_dm_solve.v
rtl/fit/hvf_fit.v
