+incdir+rtl/include
-f rtl/common/hvf_common.f
-f rtl/cfg/cfg.f
-f rtl/ingest/ingest.f
-f rtl/cand/cand.f
-f rtl/delay/delay.f
-f rtl/fetch/fetch.f
-f rtl/integ/integ.f
-f rtl/mask/mask.f
-f rtl/log/log.f
-f rtl/fit/fit.f
-f rtl/out/out.f
rtl/top/hvf_top.v
