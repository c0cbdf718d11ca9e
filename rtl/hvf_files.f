+incdir+rtl/include
-f rtl/common/hvf_common.f
