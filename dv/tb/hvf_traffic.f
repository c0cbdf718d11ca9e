+incdir+dv/tb
dv/tb/hvf_tb_dram.sv
dv/tb/hvf_tb_spec_src.sv
dv/tb/hvf_tb_cand_src.sv
dv/tb/hvf_tb_apb_host.sv
dv/tb/hvf_tb_rec_sink.sv
dv/tb/tb_hvf_traffic.sv
