  logic                  s_axis_spec_tvalid;
  wire                   s_axis_spec_tready;
  logic [          31:0] s_axis_spec_tdata;
  logic                  s_axis_spec_tlast;
  logic                  s_axis_cand_tvalid;
  wire                   s_axis_cand_tready;
  logic [         127:0] s_axis_cand_tdata;
  wire  [           1:0] m_axi_awid;
  wire  [HVF_AXI_AW-1:0] m_axi_awaddr;
  wire  [           7:0] m_axi_awlen;
  wire  [           2:0] m_axi_awsize;
  wire  [           1:0] m_axi_awburst;
  wire                   m_axi_awlock;
  wire  [           3:0] m_axi_awcache;
  wire  [           2:0] m_axi_awprot;
  wire  [           3:0] m_axi_awqos;
  wire                   m_axi_awvalid;
  logic                  m_axi_awready;
  wire  [         255:0] m_axi_wdata;
  wire  [          31:0] m_axi_wstrb;
  wire                   m_axi_wlast;
  wire                   m_axi_wvalid;
  logic                  m_axi_wready;
  logic [           1:0] m_axi_bid;
  logic [           1:0] m_axi_bresp;
  logic                  m_axi_bvalid;
  wire                   m_axi_bready;
  wire  [           1:0] m_axi_arid;
  wire  [HVF_AXI_AW-1:0] m_axi_araddr;
  wire  [           7:0] m_axi_arlen;
  wire  [           2:0] m_axi_arsize;
  wire  [           1:0] m_axi_arburst;
  wire                   m_axi_arlock;
  wire  [           3:0] m_axi_arcache;
  wire  [           2:0] m_axi_arprot;
  wire  [           3:0] m_axi_arqos;
  wire                   m_axi_arvalid;
  logic                  m_axi_arready;
  logic [           1:0] m_axi_rid;
  logic [         255:0] m_axi_rdata;
  logic [           1:0] m_axi_rresp;
  logic                  m_axi_rlast;
  logic                  m_axi_rvalid;
  wire                   m_axi_rready;
  wire                   m_axis_rec_tvalid;
  logic                  m_axis_rec_tready;
  wire  [          63:0] m_axis_rec_tdata;
  wire                   m_axis_rec_tlast;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [          17:0] paddr;
  logic [          31:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  wire  [          31:0] prdata;
  wire                   pready;
  wire                   pslverr;
  wire                   irq;

  hvf_top dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_spec_tvalid(s_axis_spec_tvalid),
      .s_axis_spec_tready(s_axis_spec_tready),
      .s_axis_spec_tdata (s_axis_spec_tdata),
      .s_axis_spec_tlast (s_axis_spec_tlast),
      .s_axis_cand_tvalid(s_axis_cand_tvalid),
      .s_axis_cand_tready(s_axis_cand_tready),
      .s_axis_cand_tdata (s_axis_cand_tdata),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awqos       (m_axi_awqos),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arqos       (m_axi_arqos),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .m_axis_rec_tvalid (m_axis_rec_tvalid),
      .m_axis_rec_tready (m_axis_rec_tready),
      .m_axis_rec_tdata  (m_axis_rec_tdata),
      .m_axis_rec_tlast  (m_axis_rec_tlast),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq)
  );
