module hvf_ingest_chk #(
    parameter int AXI_AW     = 40,
    parameter int SEQ_W      = 32,
    parameter int BEAM_W     = 5,
    parameter int RANGE_OP_W = 2,
    parameter int BUSY_LIMIT = 80
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_axis_spec_tready,
    input logic                  cfg_gen_bump,
    input logic [           1:0] m_axi_awid,
    input logic [    AXI_AW-1:0] m_axi_awaddr,
    input logic [           7:0] m_axi_awlen,
    input logic [           2:0] m_axi_awsize,
    input logic [           1:0] m_axi_awburst,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [         255:0] m_axi_wdata,
    input logic [          31:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic                  m_axi_bready,
    input logic                  ing_bc_valid,
    input logic [    BEAM_W-1:0] ing_bc_beam,
    input logic                  ing_bc_started,
    input logic [     SEQ_W-1:0] ing_bc_issued,
    input logic [     SEQ_W-1:0] ing_bc_committed,
    input logic [     SEQ_W-1:0] ing_bc_oldest,
    input logic [     SEQ_W-1:0] ing_bc_gen_start,
    input logic [RANGE_OP_W-1:0] ing_bc_range_op,
    input logic [     SEQ_W-1:0] ing_bc_range_first,
    input logic [     SEQ_W-1:0] ing_bc_range_last,
    input logic                  ing_bump_busy
);

  localparam logic [RANGE_OP_W-1:0] OP_ADD = 1;
  localparam logic [RANGE_OP_W-1:0] OP_RETIRE = 2;

  function automatic logic newer_or_same(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = a - b;
    return !diff[SEQ_W-1];
  endfunction

  // the stream and the response channel never stall
  a_tready_high :
  assert property (@(posedge clk) rst_n |-> s_axis_spec_tready)
  else $error("%m: s_axis_spec_tready low outside reset");

  a_bready_high :
  assert property (@(posedge clk) rst_n |-> m_axi_bready)
  else $error("%m: m_axi_bready low outside reset");

  // write bursts
  hvf_hs_chk #(
      .WIDTH(2 + AXI_AW + 8 + 3 + 2)
  ) u_aw_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_awvalid),
      .ready(m_axi_awready),
      .data ({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst})
  );

  hvf_hs_chk #(
      .WIDTH(256 + 32 + 1)
  ) u_w_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_wvalid),
      .ready(m_axi_wready),
      .data ({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  );

  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      m_axi_awid == 2'd0 && m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01)
  else
    $error(
        "%m: write burst with id %0d size %0d burst %0d", m_axi_awid, m_axi_awsize, m_axi_awburst
    );

  a_aw_in_block :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      m_axi_awaddr[4:0] == 5'd0 && m_axi_awlen < 8 && int'(m_axi_awaddr[7:5]) + int'(m_axi_awlen) < 8)
  else $error("%m: burst at %h length %0d leaves its 256-byte block", m_axi_awaddr, m_axi_awlen);

  a_wstrb_full :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> &m_axi_wstrb)
  else $error("%m: partial write strobe %h", m_axi_wstrb);

  // broadcast
  a_bc_committed :
  assert property (@(posedge clk) disable iff (!rst_n) ing_bc_valid && ing_bc_started |->
      newer_or_same(
      ing_bc_issued, ing_bc_committed
  ))
  else
    $error(
        "%m: beam %0d committed %0d past issued %0d", ing_bc_beam, ing_bc_committed, ing_bc_issued
    );

  a_bc_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) ing_bc_valid && ing_bc_started |->
      newer_or_same(
      ing_bc_oldest, ing_bc_gen_start
  ) && newer_or_same(
      ing_bc_committed, ing_bc_gen_start
  ))
  else $error("%m: beam %0d pointers older than gen_start %0d", ing_bc_beam, ing_bc_gen_start);

  a_bc_range :
  assert property (@(posedge clk) disable iff (!rst_n) ing_bc_valid && ing_bc_range_op == OP_ADD
      |-> newer_or_same(
      ing_bc_range_last, ing_bc_range_first
  ))
  else $error("%m: range %0d to %0d reversed", ing_bc_range_first, ing_bc_range_last);

  a_bc_op :
  assert property (@(posedge clk) disable iff (!rst_n) ing_bc_valid |-> ing_bc_range_op <= OP_RETIRE)
  else $error("%m: undefined range operation %0d", ing_bc_range_op);

  // a bump is taken up at once and announced within a bounded time
  a_bump_taken :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_gen_bump |-> ##[1:2] ing_bump_busy)
  else $error("%m: bump not taken up");

  int busy_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_cycles <= 0;
    end else begin
      busy_cycles <= ing_bump_busy ? busy_cycles + 1 : 0;
    end
  end

  a_bump_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) busy_cycles <= BUSY_LIMIT)
  else $error("%m: bump busy for more than %0d cycles", BUSY_LIMIT);

  c_bump :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_gen_bump);
  c_retire :
  cover property (@(posedge clk) disable iff (!rst_n) ing_bc_valid && ing_bc_range_op == OP_RETIRE);

endmodule
