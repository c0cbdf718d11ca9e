rtl/cand/hvf_cand_hit.v
rtl/cand/hvf_cand_pack.v
rtl/cand/hvf_cand_tree.v
rtl/cand/hvf_cand_queue.v
rtl/cand/hvf_cand_intake.v
rtl/cand/hvf_cand_dispatch.v
rtl/cand/hvf_cand.v
