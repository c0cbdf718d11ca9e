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
    .ing_bc_range_clear(ing_bc_range_clear),
    .rv_started        (rv_started),
    .rv_issued         (rv_issued),
    .rv_gen            (rv_gen),
    .rv_range_valid    (rv_range_valid)
);

bind hvf_fetch hvf_fetch_chk #(
    .SPAN_W     (1 + HVF_SB_W + 2 * HVF_ROWOFF_W + HVF_FLAGS_W + 1 + HVF_JOB_W),
    .AXI_AW     (HVF_AXI_AW),
    .IDW        (HVF_AXI_IDW),
    .IDS        (HVF_RD_IDS),
    .OUTSTANDING(HVF_RD_OUTSTANDING),
    .FLAGS_W    (HVF_FLAGS_W),
    .REASON_W   (HVF_REASON_W),
    .POOLCNT_W  (HVF_POOLCNT_W),
    .POOL_WORDS (HVF_POOL_WORDS)
) u_hvf_fetch_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dly_span_valid(dly_span_valid),
    .dly_span_ready(dly_span_ready),
    .dly_span_payload({
      dly_span_slot,
      dly_span_sb,
      dly_span_first,
      dly_span_last,
      dly_span_flags,
      dly_span_sb_last,
      dly_span_job
    }),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .msk_credit_valid(msk_credit_valid),
    .msk_credit_words(msk_credit_words),
    .fch_bt_valid(fch_bt_valid),
    .fch_bt_first(fch_bt_first),
    .fch_bt_last(fch_bt_last),
    .fch_bt_sb_end(fch_bt_sb_end),
    .fch_bt_token(fch_bt_token),
    .fch_bt_flags(fch_bt_flags),
    .fch_bt_drop(fch_bt_drop),
    .fch_bt_job_end(fch_bt_job_end)
);

bind hvf_fetch_rob hvf_fetch_rob_chk #(
    .ROB_W     (ROB_W),
    .ENTRIES   (ROB_ENTRIES),
    .POOLCNT_W (HVF_POOLCNT_W),
    .POOL_WORDS(HVF_POOL_WORDS),
    .B32_W     (FCH_B32_W)
) u_hvf_fetch_rob_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .fch_al_valid (fch_al_valid),
    .fch_rob_room (fch_rob_room),
    .fch_count_q  (fch_count_q),
    .fch_credits_q(fch_credits_q),
    .fch_fire_o0  (fch_fire_o0),
    .fch_data_o0  (fch_data_o0),
    .fch_token_o0 (fch_token_o0),
    .fch_take_o0  (fch_take_o0),
    .fch_b32_o0   (fch_b32_o0),
    .fch_done_q   (fch_done_q),
    .fch_head_q   (fch_head_q)
);
