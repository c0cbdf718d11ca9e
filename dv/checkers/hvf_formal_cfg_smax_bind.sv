bind hvf_cfg_smax hvf_formal_cfg_smax_chk #(
    .SB_MAX (HVF_SB_MAX),
    .SCALE_W(HVF_SCALE_W)
) u_hvf_formal_cfg_smax_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .smax_bank  (smax_bank),
    .smax_scale (smax_scale),
    .smax_enable(smax_enable),
    .smax_value (smax_value)
);
