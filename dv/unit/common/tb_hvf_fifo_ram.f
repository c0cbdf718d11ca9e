-f rtl/common/hvf_common.f
-f dv/checkers/hvf_checkers.f
dv/unit/common/tb_hvf_fifo_ram.sv
