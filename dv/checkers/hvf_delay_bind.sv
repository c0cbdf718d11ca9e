bind hvf_delay hvf_delay_chk #(
    .JOB_W (HVF_JOB_W),
    .SPAN_W(SPAN_W)
) u_hvf_delay_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cnd_job_valid   (cnd_job_valid),
    .cnd_job_ready   (cnd_job_ready),
    .cnd_job         (cnd_job),
    .dly_span_valid  (dly_span_valid),
    .dly_span_ready  (dly_span_ready),
    .span_payload    (span_head),
    .dly_span_slot   (dly_span_slot),
    .dly_span_sb_last(dly_span_sb_last),
    .int_slot_free   (int_slot_free),
    .int_slot_free_id(int_slot_free_id),
    .int_dly_rd_en   (int_dly_rd_en),
    .int_dly_rd_slot (int_dly_rd_slot),
    .dly_const_rd_en (dly_const_rd_en),
    .slot_busy       (slot_busy_q),
    .slot_next       (slot_next_q),
    .eng_busy        (eng_busy_q),
    .eng_slot        (eng_slot_q),
    .iss_active      (iss_active_q),
    .ram_wen         (ram_wen)
);
