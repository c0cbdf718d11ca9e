rtl/fetch/hvf_ring_view.v
