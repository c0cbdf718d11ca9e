rtl/out/hvf_out_regs.v
rtl/out/hvf_out.v
