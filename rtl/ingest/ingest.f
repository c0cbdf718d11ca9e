rtl/ingest/hvf_ingest_rx.v
rtl/ingest/hvf_ingest_ranges.v
rtl/ingest/hvf_ingest_ring.v
rtl/ingest/hvf_ingest_wr.v
rtl/ingest/hvf_ingest.v
