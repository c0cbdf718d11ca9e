bind hvf_cfg hvf_cfg_chk #(
    .BP_W        (HVF_BP_W),
    .BP_DMODE_LSB(HVF_BP_DMODE_LSB)
) u_hvf_cfg_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (psel),
    .penable         (penable),
    .paddr           (paddr),
    .pready          (pready),
    .pslverr         (pslverr),
    .cfg_ob_wr       (cfg_ob_wr),
    .cfg_ob_rd       (cfg_ob_rd),
    .cfg_active_valid(cfg_active_valid),
    .cfg_active_bank (cfg_active_bank),
    .bank_refs       (ep_bank_refs),
    .cnd_ref_take    (cnd_ref_take),
    .out_ref_release (out_ref_release),
    .out_ref_bank    (out_ref_bank),
    .cfg_gen_bump    (cfg_gen_bump),
    .cfg_intake_hold (cfg_intake_hold),
    .ing_bump_busy   (ing_bump_busy),
    .cfg_bank_param  (cfg_bank_param)
);

bind hvf_cfg_tbl hvf_cfg_tbl_chk u_hvf_cfg_tbl_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .dly_const_rd_en  (dly_const_rd_en),
    .dly_const_rd_bank(dly_const_rd_bank),
    .msk_tbl_rd_en    (msk_tbl_rd_en),
    .msk_tbl_rd_bank  (msk_tbl_rd_bank),
    .eng_ram_en       (eng_ram_en),
    .eng_bank         (eng_bank),
    .eng_delay        (eng_delay)
);
