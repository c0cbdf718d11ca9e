dv/checkers/hvf_hs_chk.sv
dv/checkers/hvf_common_fifo_chk.sv
dv/checkers/hvf_common_fifo_ram_chk.sv
dv/checkers/hvf_common_skid_chk.sv
dv/checkers/hvf_common_ram_1p_chk.sv
dv/checkers/hvf_common_ram_1r1w_chk.sv
dv/checkers/hvf_common_reset_sync_chk.sv
dv/checkers/hvf_common_bind.sv
