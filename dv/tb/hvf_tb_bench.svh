  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(CLOCK_HALF_PS * 1ps) clk = ~clk;

  // the block leaves reset on the second rising edge after rst_n rises
  logic [1:0] blk_sync;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) blk_sync <= 2'b00;
    else blk_sync <= {blk_sync[0], 1'b1};
  end
  wire                   leaving_reset = blk_sync[0];
  wire                   blk_running = blk_sync[1];

  int                    era = 0;

  // ports and the block
  `include "hvf_tb_dut.svh"

  // outside devices
  hvf_tb_spec_src spec (
      .clk          (clk),
      .rst_n        (rst_n),
      .leaving_reset(leaving_reset),
      .tvalid       (s_axis_spec_tvalid),
      .tdata        (s_axis_spec_tdata),
      .tlast        (s_axis_spec_tlast),
      .tready       (s_axis_spec_tready)
  );

  hvf_tb_cand_src cand (
      .clk          (clk),
      .rst_n        (rst_n),
      .leaving_reset(leaving_reset),
      .era          (era),
      .tvalid       (s_axis_cand_tvalid),
      .tdata        (s_axis_cand_tdata),
      .tready       (s_axis_cand_tready)
  );

  hvf_tb_dram #(
      .ADDR_WIDTH(HVF_AXI_AW)
  ) dram (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  hvf_tb_apb_host apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  hvf_tb_rec_sink sink (
      .clk   (clk),
      .rst_n (rst_n),
      .era   (era),
      .tvalid(m_axis_rec_tvalid),
      .tready(m_axis_rec_tready),
      .tdata (m_axis_rec_tdata),
      .tlast (m_axis_rec_tlast)
  );
