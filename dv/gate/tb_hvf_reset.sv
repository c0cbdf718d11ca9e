module tb_hvf_reset;

  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int CLOCK_HALF_PS = 1176;
  localparam int RESET_CYCLES = 16;
  localparam int RUN_CYCLES = 300;
  localparam int REPORT_LIMIT = 20;

  // the block leaves reset on the second rising edge after rst_n rises
  localparam longint FIRST_RUNNING_CYCLE = RESET_CYCLES + 2;

  logic clk = 1'b0;
  logic rst_n;

  always #(CLOCK_HALF_PS * 1ps) clk = ~clk;

  // idle inputs
  logic                  s_axis_spec_tvalid = 1'b0;
  logic [          31:0] s_axis_spec_tdata = '0;
  logic                  s_axis_spec_tlast = 1'b0;
  logic                  s_axis_cand_tvalid = 1'b0;
  logic [         127:0] s_axis_cand_tdata = '0;
  logic                  m_axi_awready = 1'b0;
  logic                  m_axi_wready = 1'b0;
  logic [           1:0] m_axi_bid = '0;
  logic [           1:0] m_axi_bresp = '0;
  logic                  m_axi_bvalid = 1'b0;
  logic                  m_axi_arready = 1'b0;
  logic [           1:0] m_axi_rid = '0;
  logic [         255:0] m_axi_rdata = '0;
  logic [           1:0] m_axi_rresp = '0;
  logic                  m_axi_rlast = 1'b0;
  logic                  m_axi_rvalid = 1'b0;
  logic                  m_axis_rec_tready = 1'b0;
  logic                  psel = 1'b0;
  logic                  penable = 1'b0;
  logic                  pwrite = 1'b0;
  logic [          17:0] paddr = '0;
  logic [          31:0] pwdata = '0;
  logic [           3:0] pstrb = '0;
  logic [           2:0] pprot = '0;

  // outputs
  wire                   s_axis_spec_tready;
  wire                   s_axis_cand_tready;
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
  wire  [         255:0] m_axi_wdata;
  wire  [          31:0] m_axi_wstrb;
  wire                   m_axi_wlast;
  wire                   m_axi_wvalid;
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
  wire                   m_axi_rready;
  wire                   m_axis_rec_tvalid;
  wire  [          63:0] m_axis_rec_tdata;
  wire                   m_axis_rec_tlast;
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

  longint cycle = 0;
  int errors = 0;
  int unknown_samples = 0;
  int checked_cycles = 0;

  always @(posedge clk) cycle++;

  task automatic fail(input string message);
    errors++;
    if (errors <= REPORT_LIMIT) $error("cycle %0d: %s", cycle, message);
  endtask

  task automatic expect_known(input string name, input logic [31:0] value);
    if ($isunknown(value)) begin
      unknown_samples++;
      fail($sformatf("%s is unknown (%b)", name, value));
    end
  endtask

  task automatic expect_level(input string name, input logic value, input logic level);
    if (value !== level) fail($sformatf("%s is %b, %b expected", name, value, level));
  endtask

  // sampled half a cycle after each rising edge, from the first one on
  always @(negedge clk) begin
    if (cycle > 0) begin
      checked_cycles++;

      // every control output known
      expect_known("s_axis_spec_tready", s_axis_spec_tready);
      expect_known("s_axis_cand_tready", s_axis_cand_tready);
      expect_known("m_axi_awvalid", m_axi_awvalid);
      expect_known("m_axi_wvalid", m_axi_wvalid);
      expect_known("m_axi_wlast", m_axi_wlast);
      expect_known("m_axi_bready", m_axi_bready);
      expect_known("m_axi_arvalid", m_axi_arvalid);
      expect_known("m_axi_rready", m_axi_rready);
      expect_known("m_axis_rec_tvalid", m_axis_rec_tvalid);
      expect_known("m_axis_rec_tlast", m_axis_rec_tlast);
      expect_known("prdata", prdata);
      expect_known("pready", pready);
      expect_known("pslverr", pslverr);
      expect_known("irq", irq);

      // idle in reset
      if (cycle < FIRST_RUNNING_CYCLE) begin
        expect_level("s_axis_spec_tready", s_axis_spec_tready, 1'b0);
        expect_level("s_axis_cand_tready", s_axis_cand_tready, 1'b0);
        expect_level("m_axi_bready", m_axi_bready, 1'b0);
        expect_level("m_axi_rready", m_axi_rready, 1'b0);
      end else begin
        expect_level("s_axis_spec_tready", s_axis_spec_tready, 1'b1);
        expect_level("m_axi_bready", m_axi_bready, 1'b1);
        expect_level("m_axi_rready", m_axi_rready, 1'b1);
        if (cycle == FIRST_RUNNING_CYCLE)
          expect_level("s_axis_cand_tready", s_axis_cand_tready, 1'b1);
      end

      // no transfer, access or interrupt while every input is idle
      expect_level("m_axi_awvalid", m_axi_awvalid, 1'b0);
      expect_level("m_axi_wvalid", m_axi_wvalid, 1'b0);
      expect_level("m_axi_arvalid", m_axi_arvalid, 1'b0);
      expect_level("m_axis_rec_tvalid", m_axis_rec_tvalid, 1'b0);
      expect_level("pready", pready, 1'b0);
      expect_level("pslverr", pslverr, 1'b0);
      expect_level("irq", irq, 1'b0);
    end
  end

  // +skip_reset leaves rst_n high from the start, a fault that the checks must catch
  initial begin
    rst_n = $test$plusargs("skip_reset") ? 1'b1 : 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #(CLOCK_HALF_PS / 2 * 1ps);
    rst_n = 1'b1;
    repeat (RUN_CYCLES) @(posedge clk);
    @(negedge clk);

    $display("FIGURE reset_checked_cycles %0d", checked_cycles);
    $display("FIGURE reset_unknown_samples %0d", unknown_samples);
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d failed checks, %0d of them unknown values", errors, unknown_samples);
    $finish;
  end

endmodule
