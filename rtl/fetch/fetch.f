rtl/fetch/hvf_ring_view.v
rtl/fetch/hvf_fetch_setup.v
rtl/fetch/hvf_fetch_issue.v
rtl/fetch/hvf_fetch_rob.v
rtl/fetch/hvf_fetch.v
