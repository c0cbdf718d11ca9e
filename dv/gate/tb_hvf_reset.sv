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

  // ports and the block
  `include "hvf_tb_dut.svh"

  // idle inputs
  initial begin
    s_axis_spec_tvalid = 1'b0;
    s_axis_spec_tdata = '0;
    s_axis_spec_tlast = 1'b0;
    s_axis_cand_tvalid = 1'b0;
    s_axis_cand_tdata = '0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_bid = '0;
    m_axi_bresp = '0;
    m_axi_bvalid = 1'b0;
    m_axi_arready = 1'b0;
    m_axi_rid = '0;
    m_axi_rdata = '0;
    m_axi_rresp = '0;
    m_axi_rlast = 1'b0;
    m_axi_rvalid = 1'b0;
    m_axis_rec_tready = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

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
          expect_level("s_axis_cand_tready", s_axis_cand_tready, 1'b0);
        else if (cycle == FIRST_RUNNING_CYCLE + 1)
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
