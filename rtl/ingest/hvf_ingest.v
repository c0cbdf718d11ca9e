module hvf_ingest (
    clk,
    rst_n,
    port_rdy,
    s_axis_spec_tvalid,
    s_axis_spec_tready,
    s_axis_spec_tdata,
    s_axis_spec_tlast,
    cfg_ingest_en,
    cfg_ring_base,
    cfg_beam_stride,
    cfg_ring_depth,
    cfg_active_bank,
    cfg_bank_param,
    cfg_gen_bump,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    ing_bc_valid,
    ing_bc_beam,
    ing_bc_started,
    ing_bc_issued,
    ing_bc_committed,
    ing_bc_oldest,
    ing_bc_gen_start,
    ing_bc_issued_slot,
    ing_bc_gen,
    ing_bc_range_op,
    ing_bc_range_idx,
    ing_bc_range_first,
    ing_bc_range_last,
    ing_bc_range_clear,
    ing_bump_busy,
    ing_evt
);

  // the shared headers carry more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORDS_MAX = HVF_CH_MAX / HVF_LANES;
  localparam integer BUF_ROWS = 4;
  localparam integer BUF_ROW_W = 2;
  localparam integer BUF_DEPTH = BUF_ROWS * WORDS_MAX;
  localparam integer BUF_AW = $clog2(BUF_DEPTH);
  localparam integer ID_W = 5;
  localparam integer SBW_W = 6;
  localparam integer SBS_W = 27;

  input wire clk;
  input wire rst_n;
  // high in every cycle outside reset, from a register apart from the reset tree
  input wire port_rdy;

  // spectrum stream
  input wire s_axis_spec_tvalid;
  output wire s_axis_spec_tready;
  input wire [HVF_SPEC_W-1:0] s_axis_spec_tdata;
  input wire s_axis_spec_tlast;

  // configuration
  input wire cfg_ingest_en;
  input wire [HVF_AXI_AW-1:0] cfg_ring_base;
  input wire [HVF_AXI_AW-1:0] cfg_beam_stride;
  input wire [HVF_DEPTH_W-1:0] cfg_ring_depth;
  input wire cfg_active_bank;
  input wire [2*HVF_BP_W-1:0] cfg_bank_param;
  input wire cfg_gen_bump;

  // axi write
  output wire [HVF_AXI_IDW-1:0] m_axi_awid;
  output wire [HVF_AXI_AW-1:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [HVF_AXI_DW-1:0] m_axi_wdata;
  output wire [HVF_AXI_SW-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [HVF_AXI_IDW-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;

  // ring broadcast
  output wire ing_bc_valid;
  output wire [HVF_BEAM_W-1:0] ing_bc_beam;
  output wire ing_bc_started;
  output wire [HVF_SEQ_W-1:0] ing_bc_issued;
  output wire [HVF_SEQ_W-1:0] ing_bc_committed;
  output wire [HVF_SEQ_W-1:0] ing_bc_oldest;
  output wire [HVF_SEQ_W-1:0] ing_bc_gen_start;
  output wire [HVF_DEPTH_W-1:0] ing_bc_issued_slot;
  output wire [HVF_GEN_W-1:0] ing_bc_gen;
  output wire [HVF_RANGE_OP_W-1:0] ing_bc_range_op;
  output wire [HVF_RANGE_W-1:0] ing_bc_range_idx;
  output wire [HVF_SEQ_W-1:0] ing_bc_range_first;
  output wire [HVF_SEQ_W-1:0] ing_bc_range_last;
  output wire ing_bc_range_clear;
  output wire ing_bump_busy;

  output wire [HVF_EVT_W-1:0] ing_evt;

  // receiver to ring state
  wire ing_tk_push;
  wire [HVF_BEAM_W-1:0] ing_tk_beam;
  wire [HVF_GEN_W-1:0] ing_tk_gen;
  wire [HVF_SEQ_W-1:0] ing_tk_seq;
  wire ing_tk_gap;
  wire [HVF_SEQ_W-1:0] ing_tk_gap_first;
  wire ing_tk_ok;
  wire ing_tk_start;
  wire ing_tk_restart;
  wire [BUF_ROW_W-1:0] ing_tk_bslot;
  wire [HVF_DEPTH_W-1:0] ing_tk_rslot;
  wire [HVF_DEPTH_W-1:0] ing_lay_depth;
  wire [HVF_BEAMS*HVF_SEQ_W-1:0] ing_rx_expected;
  wire [HVF_BEAMS-1:0] ing_rx_started;
  wire [HVF_BEAMS*HVF_GEN_W-1:0] ing_rx_gen;

  // row descriptors
  wire [BUF_ROWS*HVF_BEAM_W-1:0] ing_info_beam;
  wire [BUF_ROWS*HVF_GEN_W-1:0] ing_info_gen;
  wire [BUF_ROWS*HVF_SEQ_W-1:0] ing_info_seq;
  wire [BUF_ROWS*HVF_AXI_AW-1:0] ing_info_addr;
  wire [BUF_ROWS*SBW_W-1:0] ing_info_sbw;
  wire [BUF_ROWS*HVF_SBCNT_W-1:0] ing_info_sbcnt;
  wire [BUF_ROWS*SBS_W-1:0] ing_info_sbstride;

  // ring state to write engine
  wire ing_wq_push;
  wire [BUF_ROW_W-1:0] ing_wq_bslot;
  wire [ID_W-1:0] ing_wq_id;
  wire ing_wq_fence;
  wire ing_cp_done;
  wire [HVF_BEAM_W-1:0] ing_gt_beam;
  wire [HVF_SEQ_W-1:0] ing_gt_committed;
  wire [HVF_DEPTH_W-1:0] ing_gt_depth;
  wire ing_fence_pend;
  wire ing_cp_push;
  wire [HVF_BEAM_W-1:0] ing_cp_beam;
  wire [HVF_GEN_W-1:0] ing_cp_gen;
  wire [HVF_SEQ_W-1:0] ing_cp_seq;
  wire [ID_W-1:0] ing_cp_id;
  wire ing_cp_err;
  wire ing_slot_free;
  wire [BUF_ROW_W-1:0] ing_slot_free_idx;

  // row buffer port
  wire ing_buf_wr;
  wire [BUF_AW-1:0] ing_buf_wr_addr;
  wire [HVF_AXI_DW-1:0] ing_buf_wdata;
  wire ing_buf_rd;
  wire [BUF_AW-1:0] ing_buf_rd_addr;
  wire [HVF_AXI_DW-1:0] ing_buf_rdata;

  wire [HVF_EVT_W-1:0] ing_rx_evt;
  wire [HVF_EVT_W-1:0] ing_rg_evt;
  wire [HVF_EVT_W-1:0] ing_wr_evt;

  hvf_ingest_rx u_rx (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_spec_tvalid(s_axis_spec_tvalid),
      .s_axis_spec_tdata (s_axis_spec_tdata),
      .s_axis_spec_tlast (s_axis_spec_tlast),
      .cfg_ingest_en     (cfg_ingest_en),
      .cfg_ring_base     (cfg_ring_base),
      .cfg_beam_stride   (cfg_beam_stride),
      .cfg_ring_depth    (cfg_ring_depth),
      .cfg_active_bank   (cfg_active_bank),
      .cfg_bank_param    (cfg_bank_param),
      .cfg_gen_bump      (cfg_gen_bump),
      .rx_buf_wr         (ing_buf_wr),
      .rx_buf_addr       (ing_buf_wr_addr),
      .rx_buf_wdata      (ing_buf_wdata),
      .wr_slot_free      (ing_slot_free),
      .wr_slot_free_idx  (ing_slot_free_idx),
      .rx_tk_push        (ing_tk_push),
      .rx_tk_beam        (ing_tk_beam),
      .rx_tk_gen         (ing_tk_gen),
      .rx_tk_seq         (ing_tk_seq),
      .rx_tk_gap         (ing_tk_gap),
      .rx_tk_gap_first   (ing_tk_gap_first),
      .rx_tk_ok          (ing_tk_ok),
      .rx_tk_start       (ing_tk_start),
      .rx_tk_restart     (ing_tk_restart),
      .rx_tk_bslot       (ing_tk_bslot),
      .rx_tk_rslot       (ing_tk_rslot),
      .rx_info_beam      (ing_info_beam),
      .rx_info_gen       (ing_info_gen),
      .rx_info_seq       (ing_info_seq),
      .rx_info_addr      (ing_info_addr),
      .rx_info_sbw       (ing_info_sbw),
      .rx_info_sbcnt     (ing_info_sbcnt),
      .rx_info_sbstride  (ing_info_sbstride),
      .rx_lay_depth      (ing_lay_depth),
      .rx_expected       (ing_rx_expected),
      .rx_started        (ing_rx_started),
      .rx_gen            (ing_rx_gen),
      .rx_evt            (ing_rx_evt)
  );

  hvf_ingest_ring u_ring (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_gen_bump      (cfg_gen_bump),
      .rx_tk_push        (ing_tk_push),
      .rx_tk_beam        (ing_tk_beam),
      .rx_tk_gen         (ing_tk_gen),
      .rx_tk_seq         (ing_tk_seq),
      .rx_tk_gap         (ing_tk_gap),
      .rx_tk_gap_first   (ing_tk_gap_first),
      .rx_tk_ok          (ing_tk_ok),
      .rx_tk_start       (ing_tk_start),
      .rx_tk_restart     (ing_tk_restart),
      .rx_tk_bslot       (ing_tk_bslot),
      .rx_tk_rslot       (ing_tk_rslot),
      .rx_lay_depth      (ing_lay_depth),
      .rx_expected       (ing_rx_expected),
      .rx_started        (ing_rx_started),
      .rx_gen            (ing_rx_gen),
      .wr_cp_push        (ing_cp_push),
      .wr_cp_beam        (ing_cp_beam),
      .wr_cp_gen         (ing_cp_gen),
      .wr_cp_seq         (ing_cp_seq),
      .wr_cp_id          (ing_cp_id),
      .wr_cp_err         (ing_cp_err),
      .rg_wq_push        (ing_wq_push),
      .rg_wq_bslot       (ing_wq_bslot),
      .rg_wq_id          (ing_wq_id),
      .rg_wq_fence       (ing_wq_fence),
      .rg_cp_done        (ing_cp_done),
      .wr_gt_beam        (ing_gt_beam),
      .rg_gt_committed   (ing_gt_committed),
      .rg_gt_depth       (ing_gt_depth),
      .rg_fence_pend     (ing_fence_pend),
      .ing_bc_valid      (ing_bc_valid),
      .ing_bc_beam       (ing_bc_beam),
      .ing_bc_started    (ing_bc_started),
      .ing_bc_issued     (ing_bc_issued),
      .ing_bc_committed  (ing_bc_committed),
      .ing_bc_oldest     (ing_bc_oldest),
      .ing_bc_gen_start  (ing_bc_gen_start),
      .ing_bc_issued_slot(ing_bc_issued_slot),
      .ing_bc_gen        (ing_bc_gen),
      .ing_bc_range_op   (ing_bc_range_op),
      .ing_bc_range_idx  (ing_bc_range_idx),
      .ing_bc_range_first(ing_bc_range_first),
      .ing_bc_range_last (ing_bc_range_last),
      .ing_bc_range_clear(ing_bc_range_clear),
      .ing_bump_busy     (ing_bump_busy),
      .rg_evt            (ing_rg_evt)
  );

  hvf_ingest_wr u_wr (
      .clk             (clk),
      .rst_n           (rst_n),
      .rg_wq_push      (ing_wq_push),
      .rg_wq_bslot     (ing_wq_bslot),
      .rg_wq_id        (ing_wq_id),
      .rg_wq_fence     (ing_wq_fence),
      .rg_cp_done      (ing_cp_done),
      .wr_gt_beam      (ing_gt_beam),
      .rg_gt_committed (ing_gt_committed),
      .rg_gt_depth     (ing_gt_depth),
      .rg_fence_pend   (ing_fence_pend),
      .rx_info_beam    (ing_info_beam),
      .rx_info_gen     (ing_info_gen),
      .rx_info_seq     (ing_info_seq),
      .rx_info_addr    (ing_info_addr),
      .rx_info_sbw     (ing_info_sbw),
      .rx_info_sbcnt   (ing_info_sbcnt),
      .rx_info_sbstride(ing_info_sbstride),
      .rx_buf_wr       (ing_buf_wr),
      .wr_buf_rd       (ing_buf_rd),
      .wr_buf_addr     (ing_buf_rd_addr),
      .wr_buf_rdata    (ing_buf_rdata),
      .wr_slot_free    (ing_slot_free),
      .wr_slot_free_idx(ing_slot_free_idx),
      .wr_cp_push      (ing_cp_push),
      .wr_cp_beam      (ing_cp_beam),
      .wr_cp_gen       (ing_cp_gen),
      .wr_cp_seq       (ing_cp_seq),
      .wr_cp_id        (ing_cp_id),
      .wr_cp_err       (ing_cp_err),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .wr_evt          (ing_wr_evt)
  );

  // row buffer: the receiver's word writes take the port, reads wait a cycle
  hvf_ram_1p #(
      .WIDTH(HVF_AXI_DW),
      .DEPTH(BUF_DEPTH)
  ) u_buf (
      .clk  (clk),
      .en   (ing_buf_wr | ing_buf_rd),
      .we   (ing_buf_wr),
      .addr (ing_buf_wr ? ing_buf_wr_addr : ing_buf_rd_addr),
      .wdata(ing_buf_wdata),
      .rdata(ing_buf_rdata)
  );

  assign ing_evt = ing_rx_evt | ing_rg_evt | ing_wr_evt;

  // the receiver takes every beat and the write engine every response
  assign s_axis_spec_tready = port_rdy;
  assign m_axi_bready = port_rdy;

endmodule
