bind hvf_ring_view hvf_fetch_ring_view_chk #(
    .BEAM_W    (HVF_BEAM_W),
    .SEQ_W     (HVF_SEQ_W),
    .GEN_W     (HVF_GEN_W),
    .RANGE_OP_W(HVF_RANGE_OP_W),
    .RANGE_W   (HVF_RANGE_W),
    .BEAMS     (HVF_BEAMS),
    .RANGES    (HVF_INVALID_RANGES)
) u_hvf_fetch_ring_view_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .ing_bc_valid      (ing_bc_valid),
    .ing_bc_beam       (ing_bc_beam),
    .ing_bc_started    (ing_bc_started),
    .ing_bc_issued     (ing_bc_issued),
    .ing_bc_committed  (ing_bc_committed),
    .ing_bc_oldest     (ing_bc_oldest),
    .ing_bc_gen_start  (ing_bc_gen_start),
    .ing_bc_range_op   (ing_bc_range_op),
    .ing_bc_range_idx  (ing_bc_range_idx),
    .ing_bc_range_first(ing_bc_range_first),
    .ing_bc_range_last (ing_bc_range_last),
    .rv_started        (rv_started),
    .rv_issued         (rv_issued),
    .rv_gen            (rv_gen),
    .rv_range_valid    (rv_range_valid)
);
