rtl/log/hvf_log2_rom.v
rtl/log/hvf_exp2_rom.v
rtl/log/hvf_log2.v
rtl/log/hvf_exp2.v
rtl/log/hvf_log_div.v
rtl/log/hvf_log_slice_sum.v
rtl/log/hvf_log_arrival.v
rtl/log/hvf_log.v
