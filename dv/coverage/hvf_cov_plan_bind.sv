bind hvf_top hvf_cov_plan_top u_hvf_cov_plan_top (
    .clk          (clk),
    .rst_n        (rst_n),
    .cand_take    (s_axis_cand_tvalid && s_axis_cand_tready),
    .cand_dm_max  (&s_axis_cand_tdata[HVF_CAND_DM_LSB+:HVF_DM_W]),
    .job_take     (cnd_job_valid && cnd_job_ready),
    .job_dm_zero  (cnd_job[HVF_JOB_DM_LSB+:HVF_DM_W] == '0)
);

bind hvf_cand_intake hvf_cov_plan_intake #(
    .DM_W   (HVF_DM_W),
    .CONST_W(HVF_CONST_W),
    .SPAN_W (SPAN_W),
    .LIMIT_W(LIMIT_W)
) u_hvf_cov_plan_intake (
    .clk      (clk),
    .rst_n    (rst_n),
    .load     (cand_load[5:3]),
    .full     (&cand_valid_q && !cand_load[1]),
    .valid_s5 (cand_valid_q[5]),
    .cmax_s2  (cand_cmax_s2),
    .dm_s5    (cand_dm_s5),
    .span_s5  (cand_span_s5),
    .limit_s5 (cand_limit_s5),
    .passes_s5(cand_reason_s5 == HVF_DROP_NONE)
);

bind hvf_fetch_issue hvf_cov_plan_issue u_hvf_cov_plan_issue (
    .clk          (clk),
    .rst_n        (rst_n),
    .emit         (fch_emit_s7),
    .token        (fch_token_s7),
    .last_burst   (fch_last_burst_s7),
    .at_last_block(fch_block_s7 == fch_block_last_s7)
);

bind hvf_fetch_setup hvf_cov_plan_setup u_hvf_cov_plan_setup (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (fch_valid_s3),
    .overlap(|fch_overlap_s3)
);

bind hvf_integ hvf_cov_plan_integ u_hvf_cov_plan_integ (
    .clk    (clk),
    .rst_n  (rst_n),
    .forward(int_fwd1_s5)
);

bind hvf_cfg_epoch hvf_cov_plan_epoch u_hvf_cov_plan_epoch (
    .clk      (clk),
    .rst_n    (rst_n),
    .request  (sw_req),
    .both_refs(!ep_refs_zero_q[0] && !ep_refs_zero_q[1])
);
