+incdir+rtl/include
rtl/common/hvf_reset_sync.v
rtl/common/hvf_fifo.v
rtl/common/hvf_fifo_ram.v
rtl/common/hvf_skid.v
rtl/common/hvf_ram_1p.v
rtl/common/hvf_ram_1r1w.v
