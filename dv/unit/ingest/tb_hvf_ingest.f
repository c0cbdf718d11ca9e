+incdir+rtl/include
-f rtl/common/hvf_common.f
-f rtl/ingest/ingest.f
-f dv/checkers/hvf_checkers.f
dv/checkers/hvf_ingest_chk.sv
dv/checkers/hvf_ingest_rx_chk.sv
dv/checkers/hvf_ingest_ranges_chk.sv
dv/checkers/hvf_ingest_wr_chk.sv
dv/checkers/hvf_ingest_buf_chk.sv
dv/checkers/hvf_ingest_bind.sv
dv/unit/ingest/tb_hvf_ingest.sv
