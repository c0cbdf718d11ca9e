bind hvf_fifo hvf_common_fifo_chk #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .AFULL_LEVEL(AFULL_LEVEL),
    .COUNT_WIDTH(COUNT_WIDTH)
) u_hvf_common_fifo_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .push       (push),
    .pop        (pop),
    .full       (full),
    .empty      (empty),
    .almost_full(almost_full),
    .count      (count)
);

bind hvf_fifo_ram hvf_common_fifo_ram_chk #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .AFULL_LEVEL(AFULL_LEVEL),
    .PTR_WIDTH  (PTR_WIDTH),
    .COUNT_WIDTH(COUNT_WIDTH)
) u_hvf_common_fifo_ram_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .push       (push),
    .push_data  (push_data),
    .pop        (pop),
    .pop_data   (pop_data),
    .full       (full),
    .empty      (empty),
    .almost_full(almost_full),
    .count      (count),
    .out_cnt    (fifo_out_cnt_q),
    .rd_busy    (fifo_rd_busy_q),
    .ram_cnt    (fifo_ram_cnt_q),
    .ram_wen    (fifo_ram_wen),
    .ram_waddr  (fifo_wr_ptr_q),
    .ram_ren    (fifo_ram_ren),
    .ram_raddr  (fifo_rd_ptr_q)
);

bind hvf_skid hvf_common_skid_chk #(
    .WIDTH(WIDTH)
) u_hvf_common_skid_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);

bind hvf_ram_1p hvf_common_ram_1p_chk #(
    .WIDTH     (WIDTH),
    .DEPTH     (DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_hvf_common_ram_1p_chk (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);

bind hvf_ram_1r1w hvf_common_ram_1r1w_chk #(
    .WIDTH     (WIDTH),
    .DEPTH     (DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_hvf_common_ram_1r1w_chk (
    .clk  (clk),
    .wen  (wen),
    .waddr(waddr),
    .ren  (ren),
    .raddr(raddr)
);

bind hvf_reset_sync hvf_common_reset_sync_chk u_hvf_common_reset_sync_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n),
    .port_rdy  (port_rdy)
);
