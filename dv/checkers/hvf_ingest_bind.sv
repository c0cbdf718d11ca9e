bind hvf_ingest hvf_ingest_chk #(
    .AXI_AW    (HVF_AXI_AW),
    .SEQ_W     (HVF_SEQ_W),
    .BEAM_W    (HVF_BEAM_W),
    .GEN_W     (HVF_GEN_W),
    .DEPTH_W   (HVF_DEPTH_W),
    .ID_W      (ID_W),
    .BEAMS     (HVF_BEAMS),
    .RANGE_OP_W(HVF_RANGE_OP_W),
    .BEAT_W    (HVF_CH_W)
) u_hvf_ingest_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axis_spec_tvalid(s_axis_spec_tvalid),
    .s_axis_spec_tready(s_axis_spec_tready),
    .s_axis_spec_tlast (s_axis_spec_tlast),
    .cfg_gen_bump      (cfg_gen_bump),
    .m_axi_awid        (m_axi_awid),
    .m_axi_awaddr      (m_axi_awaddr),
    .m_axi_awlen       (m_axi_awlen),
    .m_axi_awsize      (m_axi_awsize),
    .m_axi_awburst     (m_axi_awburst),
    .m_axi_awvalid     (m_axi_awvalid),
    .m_axi_awready     (m_axi_awready),
    .m_axi_wdata       (m_axi_wdata),
    .m_axi_wstrb       (m_axi_wstrb),
    .m_axi_wlast       (m_axi_wlast),
    .m_axi_wvalid      (m_axi_wvalid),
    .m_axi_wready      (m_axi_wready),
    .m_axi_bvalid      (m_axi_bvalid),
    .m_axi_bready      (m_axi_bready),
    .ing_bc_valid      (ing_bc_valid),
    .ing_bc_beam       (ing_bc_beam),
    .ing_bc_started    (ing_bc_started),
    .ing_bc_issued     (ing_bc_issued),
    .ing_bc_committed  (ing_bc_committed),
    .ing_bc_oldest     (ing_bc_oldest),
    .ing_bc_gen_start  (ing_bc_gen_start),
    .ing_bc_gen        (ing_bc_gen),
    .ing_bc_range_op   (ing_bc_range_op),
    .ing_bc_range_first(ing_bc_range_first),
    .ing_bc_range_last (ing_bc_range_last),
    .ing_bump_busy     (ing_bump_busy),
    .lay_depth         (ing_lay_depth),
    .wr_row_start      (u_wr.wr_row_start),
    .wr_row            (u_wr.wr_rq_push_data),
    .rx_accept         (u_rx.ing_accept_d0),
    .rx_beats_m1       (u_rx.ing_ctx_beats_m1_q),
    .rx_dec_valid      (u_rx.ing_dec_valid_d2),
    .rx_dec_drop       (u_rx.ing_dec_drop),
    .rx_dec_nobuf      (u_rx.ing_dec_nobuf),
    .rx_dec_start      (u_rx.ing_dec_start),
    .rx_dec_beam       (u_rx.ing_dec_beam_d2),
    .rx_dec_restart    (u_rx.ing_dec_restart),
    .tk_push           (ing_tk_push),
    .tk_gap            (ing_tk_gap),
    .tk_ok             (ing_tk_ok),
    .cp_push           (ing_cp_push),
    .cp_beam           (ing_cp_beam),
    .cp_err            (ing_cp_err),
    .rg_is_tk          (u_ring.rg_is_tk),
    .rg_is_cp          (u_ring.rg_is_cp),
    .rg_rt_add         (u_ring.rg_rt_add),
    .tk_queue          (u_ring.u_tk_fifo.count),
    .cp_queue          (u_ring.u_cp_fifo.count)
);

bind hvf_ingest_rx hvf_ingest_rx_chk #(
    .BUF_ROWS (BUF_ROWS),
    .BUF_ROW_W(BUF_ROW_W)
) u_hvf_ingest_rx_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ing_buf_busy_q  (ing_buf_busy_q),
    .ing_dec_buffered(ing_dec_buffered),
    .ing_buf_pick    (ing_buf_pick),
    .wr_slot_free    (wr_slot_free),
    .wr_slot_free_idx(wr_slot_free_idx),
    .ing_ctx_nobuf_q (ing_ctx_nobuf_q),
    .ing_end_row     (ing_end_row),
    .ing_dec_valid_d2(ing_dec_valid_d2),
    .ing_dec_valid_d1(ing_dec_valid_d1)
);

bind hvf_ingest_ranges hvf_ingest_ranges_chk #(
    .ENTRIES(ENTRIES),
    .IDX_W  (IDX_W),
    .CNT_W  (CNT_W)
) u_hvf_ingest_ranges_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rt_add       (rt_add),
    .rt_retire    (rt_retire),
    .rt_clear     (rt_clear),
    .rt_retire_idx(rt_retire_idx),
    .rt_valid_q   (rt_valid_q),
    .rt_used_q    (rt_used_q),
    .rt_rank_q    (rt_rank_q)
);

bind hvf_ingest_wr hvf_ingest_wr_chk #(
    .OUT_W      (OUT_W),
    .LIVE_W     (LIVE_W),
    .OUTSTANDING(HVF_WR_OUTSTANDING),
    .LIVE_MAX   (ROWS_LIVE_MAX),
    .ROW_W      (RQ_W),
    .BEAM_W     (HVF_BEAM_W),
    .GEN_W      (HVF_GEN_W),
    .BEAMS      (HVF_BEAMS)
) u_hvf_ingest_wr_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .wr_out_q    (wr_out_q),
    .wr_live_q   (wr_live_q),
    .wr_b_fire   (wr_b_fire),
    .wr_bq_empty (wr_bq_empty),
    .wr_rq_empty (wr_rq_empty),
    .wr_b_row_end(wr_b_row_end),
    .wr_slot_free(wr_slot_free),
    .wr_wq_empty (wr_wq_empty),
    .wr_row_start(wr_row_start),
    .wr_row      (wr_rq_push_data),
    .wr_rq_pop   (wr_rq_pop),
    .wr_rq_head  (wr_rq_head)
);

bind hvf_ingest hvf_ingest_buf_chk #(
    .BUF_ROWS (BUF_ROWS),
    .BUF_ROW_W(BUF_ROW_W),
    .WORDS_MAX(WORDS_MAX),
    .BUF_AW   (BUF_AW)
) u_hvf_ingest_buf_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .buf_wr       (ing_buf_wr),
    .buf_wr_addr  (ing_buf_wr_addr),
    .buf_rd       (ing_buf_rd),
    .buf_rd_addr  (ing_buf_rd_addr),
    .place_taken  (u_rx.ing_dec_buffered),
    .place_pick   (u_rx.ing_buf_pick),
    .tk_push      (ing_tk_push),
    .tk_ok        (ing_tk_ok),
    .tk_bslot     (ing_tk_bslot),
    .slot_free    (ing_slot_free),
    .slot_free_idx(ing_slot_free_idx),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready)
);
