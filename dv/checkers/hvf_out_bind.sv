bind hvf_out hvf_out_chk #(
    .JOB_W(HVF_JOB_W),
    .RES_WORDS(HVF_RES_WORDS),
    .VEC_SB_WORDS(HVF_VEC_SB_WORDS),
    .DMODE_BIT(HVF_REC_W1_DMODE),
    .DM_SINGULAR_BIT(HVF_REC_W1_DM_SINGULAR)
) u_hvf_out_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cnd_drop_valid   (cnd_drop_valid),
    .cnd_drop_ready   (cnd_drop_ready),
    .cnd_drop_job     (cnd_drop_job),
    .fit_res_valid    (fit_res_valid),
    .fit_res_ready    (fit_res_ready),
    .fit_vec_valid    (fit_vec_valid),
    .fit_vec_ready    (fit_vec_ready),
    .fit_vec_data     (fit_vec_data),
    .fit_vec_last     (fit_vec_last),
    .m_axis_rec_tvalid(m_axis_rec_tvalid),
    .m_axis_rec_tready(m_axis_rec_tready),
    .m_axis_rec_tdata (m_axis_rec_tdata),
    .m_axis_rec_tlast (m_axis_rec_tlast),
    .out_ref_release  (out_ref_release),
    .irq              (irq)
);
