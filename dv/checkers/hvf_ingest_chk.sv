module hvf_ingest_chk #(
    parameter int AXI_AW     = 40,
    parameter int SEQ_W      = 32,
    parameter int BEAM_W     = 5,
    parameter int GEN_W      = 8,
    parameter int DEPTH_W    = 16,
    parameter int ID_W       = 5,
    parameter int BEAMS      = 32,
    parameter int RANGE_OP_W = 2,
    parameter int BUSY_LIMIT = 80,
    parameter int OPEN_MAX   = 128,
    parameter int ROW_W      = BEAM_W + GEN_W + SEQ_W + ID_W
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
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic                  ing_bc_valid,
    input logic [    BEAM_W-1:0] ing_bc_beam,
    input logic                  ing_bc_started,
    input logic [     SEQ_W-1:0] ing_bc_issued,
    input logic [     SEQ_W-1:0] ing_bc_committed,
    input logic [     SEQ_W-1:0] ing_bc_oldest,
    input logic [     SEQ_W-1:0] ing_bc_gen_start,
    input logic [     GEN_W-1:0] ing_bc_gen,
    input logic [RANGE_OP_W-1:0] ing_bc_range_op,
    input logic [     SEQ_W-1:0] ing_bc_range_first,
    input logic [     SEQ_W-1:0] ing_bc_range_last,
    input logic                  ing_bump_busy,
    input logic [   DEPTH_W-1:0] lay_depth,
    input logic                  wr_row_start,
    input logic [     ROW_W-1:0] wr_row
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

  // two writes to one ring slot are never outstanding together
  logic [AXI_AW-1:0] open_first[OPEN_MAX];
  logic [AXI_AW-1:0] open_last[OPEN_MAX];
  int open_head;
  int open_count;
  logic [AXI_AW-1:0] aw_last;
  logic aw_overlap;

  assign aw_last = m_axi_awaddr + AXI_AW'(32 * int'(m_axi_awlen) + 31);

  always_comb begin
    aw_overlap = 1'b0;
    for (int i = 0; i < open_count; i++) begin
      if (m_axi_awaddr <= open_last[(open_head+i)%OPEN_MAX] &&
          open_first[(open_head+i)%OPEN_MAX] <= aw_last) begin
        aw_overlap = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_head  <= 0;
      open_count <= 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        open_first[(open_head+open_count)%OPEN_MAX] <= m_axi_awaddr;
        open_last[(open_head+open_count)%OPEN_MAX]  <= aw_last;
      end
      if (m_axi_bvalid && m_axi_bready && open_count > 0) begin
        open_head <= (open_head + 1) % OPEN_MAX;
      end
      open_count <= open_count + int'(m_axi_awvalid && m_axi_awready) -
          int'(m_axi_bvalid && m_axi_bready && open_count > 0);
    end
  end

  a_open_room :
  assert property (@(posedge clk) disable iff (!rst_n) open_count < OPEN_MAX)
  else $error("%m: %0d write bursts open", open_count);

  a_aw_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && m_axi_awready |-> !aw_overlap)
  else $error("%m: burst at %h while an earlier write there has no response", m_axi_awaddr);

  // a row of the current generation starts once committed > row - depth
  logic mir_started[BEAMS];
  logic [GEN_W-1:0] mir_gen[BEAMS];
  logic [SEQ_W-1:0] mir_committed[BEAMS];
  logic [DEPTH_W-1:0] mir_depth[BEAMS];
  logic [BEAM_W-1:0] row_beam;
  logic [GEN_W-1:0] row_gen;
  logic [SEQ_W-1:0] row_seq;
  logic row_current;
  logic [SEQ_W-1:0] row_ahead;

  assign row_beam = wr_row[ROW_W-1-:BEAM_W];
  assign row_gen = wr_row[SEQ_W+ID_W+:GEN_W];
  assign row_seq = wr_row[ID_W+:SEQ_W];
  assign row_current = mir_started[row_beam] && mir_gen[row_beam] == row_gen && !ing_bump_busy;
  assign row_ahead = row_seq - mir_committed[row_beam];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < BEAMS; b++) begin
        mir_started[b]   <= 1'b0;
        mir_gen[b]       <= '0;
        mir_committed[b] <= '0;
        mir_depth[b]     <= '0;
      end
    end else if (ing_bc_valid) begin
      mir_started[ing_bc_beam]   <= ing_bc_started;
      mir_gen[ing_bc_beam]       <= ing_bc_gen;
      mir_committed[ing_bc_beam] <= ing_bc_committed;
      if (!mir_started[ing_bc_beam] || mir_gen[ing_bc_beam] != ing_bc_gen) begin
        mir_depth[ing_bc_beam] <= lay_depth;
      end
    end
  end

  a_row_lap :
  assert property (@(posedge clk) disable iff (!rst_n) wr_row_start && row_current |->
      !newer_or_same(
      row_seq, mir_committed[row_beam] + SEQ_W'(mir_depth[row_beam])
  ))
  else
    $error(
        "%m: beam %0d row %0d started with committed %0d and depth %0d",
        row_beam,
        row_seq,
        mir_committed[row_beam],
        mir_depth[row_beam]
    );

  c_row_lap_edge :
  cover property (@(posedge clk) disable iff (!rst_n) wr_row_start && row_current &&
      row_ahead == SEQ_W'(mir_depth[row_beam]) - 1);

  c_bump :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_gen_bump);
  c_retire :
  cover property (@(posedge clk) disable iff (!rst_n) ing_bc_valid && ing_bc_range_op == OP_RETIRE);

endmodule
