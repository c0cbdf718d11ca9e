module hvf_ingest_wr (
    clk,
    rst_n,
    rg_wq_push,
    rg_wq_bslot,
    rg_wq_id,
    rg_wq_fence,
    rg_cp_done,
    wr_gt_beam,
    rg_gt_committed,
    rg_gt_depth,
    rg_fence_pend,
    rx_info_beam,
    rx_info_gen,
    rx_info_seq,
    rx_info_addr,
    rx_info_sbw,
    rx_info_sbcnt,
    rx_info_sbstride,
    rx_buf_wr,
    wr_buf_rd,
    wr_buf_addr,
    wr_buf_rdata,
    wr_slot_free,
    wr_slot_free_idx,
    wr_cp_push,
    wr_cp_beam,
    wr_cp_gen,
    wr_cp_seq,
    wr_cp_id,
    wr_cp_err,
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
    wr_evt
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
  localparam integer WORD_W = $clog2(WORDS_MAX);
  localparam integer ID_W = 5;
  localparam integer SBW_W = 6;
  localparam integer SBS_W = 27;
  localparam integer BEATS_W = 4;
  localparam integer OUT_W = $clog2(HVF_WR_OUTSTANDING + 1);
  localparam integer ROWS_LIVE_MAX = 28;
  localparam integer LIVE_W = 6;

  localparam integer WQ_W = BUF_ROW_W + ID_W + 1;
  localparam integer AWQ_W = HVF_AXI_AW + 8;
  localparam integer WL_W = BUF_ROW_W + WORD_W + BEATS_W + 1;
  localparam integer WD_W = HVF_AXI_DW + 1;
  localparam integer WD_DEPTH = 4;
  localparam integer WD_CNT_W = $clog2(WD_DEPTH + 1);
  localparam integer WD_LAST = WD_DEPTH - 1;
  localparam integer WF_DEPTH = 2;
  localparam integer WF_CNT_W = $clog2(WF_DEPTH + 1);
  localparam integer RQ_W = HVF_BEAM_W + HVF_GEN_W + HVF_SEQ_W + ID_W;
  localparam integer RQ_DEPTH = 32;

  localparam [OUT_W-1:0] OUT_ONE = 1;
  localparam [OUT_W-1:0] OUT_MAX = HVF_WR_OUTSTANDING[OUT_W-1:0];
  localparam [LIVE_W-1:0] LIVE_ONE = 1;
  localparam [LIVE_W-1:0] LIVE_MAX = ROWS_LIVE_MAX[LIVE_W-1:0];
  localparam [BEATS_W-1:0] BEATS_BURST = HVF_BURST_BEATS[BEATS_W-1:0];
  localparam [BEATS_W-1:0] BEATS_ONE = 1;
  localparam [WORD_W-1:0] WORD_ONE = 1;
  localparam [WD_CNT_W-1:0] WD_LIMIT = WD_LAST[WD_CNT_W-1:0];
  localparam [BUF_AW-1:0] ROW_STEP = WORDS_MAX[BUF_AW-1:0];
  localparam [2:0] AXI_SIZE_32B = 3'd5;
  localparam [1:0] AXI_BURST_INCR = 2'b01;

  input wire clk;
  input wire rst_n;

  // rows to write, in arrival order
  input wire rg_wq_push;
  input wire [BUF_ROW_W-1:0] rg_wq_bslot;
  input wire [ID_W-1:0] rg_wq_id;
  input wire rg_wq_fence;
  input wire rg_cp_done;

  // committed pointer of the beam at the head of the row queue
  output wire [HVF_BEAM_W-1:0] wr_gt_beam;
  input wire [HVF_SEQ_W-1:0] rg_gt_committed;
  input wire [HVF_DEPTH_W-1:0] rg_gt_depth;
  input wire rg_fence_pend;

  // row descriptors
  input wire [BUF_ROWS*HVF_BEAM_W-1:0] rx_info_beam;
  input wire [BUF_ROWS*HVF_GEN_W-1:0] rx_info_gen;
  input wire [BUF_ROWS*HVF_SEQ_W-1:0] rx_info_seq;
  input wire [BUF_ROWS*HVF_AXI_AW-1:0] rx_info_addr;
  input wire [BUF_ROWS*SBW_W-1:0] rx_info_sbw;
  input wire [BUF_ROWS*HVF_SBCNT_W-1:0] rx_info_sbcnt;
  input wire [BUF_ROWS*SBS_W-1:0] rx_info_sbstride;

  // row buffer read port, refused while the receiver writes
  input wire rx_buf_wr;
  output wire wr_buf_rd;
  output wire [BUF_AW-1:0] wr_buf_addr;
  input wire [HVF_AXI_DW-1:0] wr_buf_rdata;

  output wire wr_slot_free;
  output wire [BUF_ROW_W-1:0] wr_slot_free_idx;

  // rows whose last response arrived
  output wire wr_cp_push;
  output wire [HVF_BEAM_W-1:0] wr_cp_beam;
  output wire [HVF_GEN_W-1:0] wr_cp_gen;
  output wire [HVF_SEQ_W-1:0] wr_cp_seq;
  output wire [ID_W-1:0] wr_cp_id;
  output wire wr_cp_err;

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
  // writes use one id, so the response id carries nothing
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HVF_AXI_IDW-1:0] m_axi_bid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;

  output wire [HVF_EVT_W-1:0] wr_evt;

  // row queue
  wire [WQ_W-1:0] wr_wq_head;
  wire wr_wq_empty;
  wire wr_wq_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  hvf_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(BUF_ROWS)
  ) u_wq_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (rg_wq_push),
      .push_data  ({rg_wq_fence, rg_wq_bslot, rg_wq_id}),
      .pop        (wr_wq_pop),
      .pop_data   (wr_wq_head),
      .full       (),
      .empty      (wr_wq_empty),
      .almost_full(),
      .count      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire wr_wq_fence = wr_wq_head[WQ_W-1];
  wire [BUF_ROW_W-1:0] wr_wq_bslot = wr_wq_head[ID_W+:BUF_ROW_W];
  wire [ID_W-1:0] wr_wq_id = wr_wq_head[ID_W-1:0];

  // burst generation
  reg wr_gen_active_q;
  reg [BUF_ROW_W-1:0] wr_gen_bslot_q;
  reg [HVF_AXI_AW-1:0] wr_gen_addr_q;
  reg [HVF_AXI_AW-1:0] wr_gen_next_q;
  reg [SBS_W-1:0] wr_gen_sbstride_q;
  reg [SBW_W-1:0] wr_gen_sbw_q;
  reg [SBW_W-1:0] wr_gen_left_q;
  reg [HVF_SBCNT_W-1:0] wr_gen_sb_left_q;
  reg [WORD_W-1:0] wr_gen_word_q;
  reg [OUT_W-1:0] wr_out_q;
  reg [LIVE_W-1:0] wr_live_q;

  wire wr_aw_ready;
  wire wr_wl_full;
  wire wr_rq_full;
  wire wr_b_fire;

  wire [HVF_AXI_AW-1:0] wr_info_addr = rx_info_addr[wr_wq_bslot*HVF_AXI_AW+:HVF_AXI_AW];
  wire [SBS_W-1:0] wr_info_sbstride = rx_info_sbstride[wr_wq_bslot*SBS_W+:SBS_W];

  // slot gate: committed past row - depth, or all rows done while fenced
  localparam integer FC_W = 3;
  localparam [FC_W-1:0] FC_ONE = 1;

  reg wr_gt_v1_q;
  reg [HVF_BEAM_W-1:0] wr_gt_beam1_q;
  reg [HVF_SEQ_W-1:0] wr_gt_seq1_q;
  reg wr_gt_v2_q;
  reg [HVF_SEQ_W-1:0] wr_gt_lap2_q;
  reg [FC_W-1:0] wr_fence_cnt_q;
  reg wr_gt_drained_q;
  reg wr_gt_open_q;

  wire wr_fence_push = rg_wq_push & rg_wq_fence;
  wire wr_fence_pop = wr_wq_pop & wr_wq_fence;
  wire wr_gt_fenced = rg_fence_pend | (wr_fence_cnt_q != {FC_W{1'b0}});
  wire [HVF_SEQ_W-1:0] wr_gt_behind = wr_gt_lap2_q - rg_gt_committed;
  wire wr_gt_lap_ok = wr_gt_behind[HVF_SEQ_W-1];
  wire wr_gt_ok = wr_gt_fenced ? wr_gt_drained_q : wr_gt_lap_ok;

  wire wr_row_start = ~wr_gen_active_q & ~wr_wq_empty & (wr_live_q < LIVE_MAX) & ~wr_rq_full &
      wr_gt_open_q;
  assign wr_wq_pop = wr_row_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_gt_v1_q      <= 1'b0;
      wr_gt_v2_q      <= 1'b0;
      wr_fence_cnt_q  <= {FC_W{1'b0}};
      wr_gt_drained_q <= 1'b0;
      wr_gt_open_q    <= 1'b0;
    end else begin
      wr_gt_v1_q <= ~wr_wq_empty & ~wr_wq_pop;
      wr_gt_v2_q <= wr_gt_v1_q & ~wr_wq_pop;
      case ({
        wr_fence_push, wr_fence_pop
      })
        2'b10:   wr_fence_cnt_q <= wr_fence_cnt_q + FC_ONE;
        2'b01:   wr_fence_cnt_q <= wr_fence_cnt_q - FC_ONE;
        default: wr_fence_cnt_q <= wr_fence_cnt_q;
      endcase
      wr_gt_drained_q <= (wr_live_q == {LIVE_W{1'b0}}) & ~wr_gen_active_q;
      wr_gt_open_q    <= wr_gt_v2_q & ~wr_wq_pop & wr_gt_ok;
    end
  end

  always @(posedge clk) begin
    wr_gt_beam1_q <= rx_info_beam[wr_wq_bslot*HVF_BEAM_W+:HVF_BEAM_W];
    wr_gt_seq1_q  <= rx_info_seq[wr_wq_bslot*HVF_SEQ_W+:HVF_SEQ_W];
    wr_gt_lap2_q  <= wr_gt_seq1_q - {{(HVF_SEQ_W - HVF_DEPTH_W) {1'b0}}, rg_gt_depth};
  end

  assign wr_gt_beam = wr_gt_beam1_q;

  wire [BEATS_W-1:0] wr_gen_room = BEATS_BURST - {1'b0, wr_gen_addr_q[7:5]};
  wire wr_gen_fits = {{(SBW_W - BEATS_W) {1'b0}}, wr_gen_room} >= wr_gen_left_q;
  wire [BEATS_W-1:0] wr_gen_beats = wr_gen_fits ? wr_gen_left_q[BEATS_W-1:0] : wr_gen_room;
  wire wr_gen_piece_end = wr_gen_fits;
  wire wr_gen_row_end = wr_gen_fits & (wr_gen_sb_left_q == {{(HVF_SBCNT_W - 1) {1'b0}}, 1'b1});
  // the count still holds a response registered last cycle, which frees its burst now
  wire wr_out_full = (wr_out_q == OUT_MAX) & ~wr_b_fire;
  wire wr_gen_go = wr_gen_active_q & ~wr_out_full & wr_aw_ready & ~wr_wl_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_gen_active_q <= 1'b0;
      wr_out_q        <= {OUT_W{1'b0}};
      wr_live_q       <= {LIVE_W{1'b0}};
    end else begin
      if (wr_row_start) begin
        wr_gen_active_q <= 1'b1;
      end else if (wr_gen_go && wr_gen_row_end) begin
        wr_gen_active_q <= 1'b0;
      end
      case ({
        wr_gen_go, wr_b_fire
      })
        2'b10:   wr_out_q <= wr_out_q + OUT_ONE;
        2'b01:   wr_out_q <= wr_out_q - OUT_ONE;
        default: wr_out_q <= wr_out_q;
      endcase
      case ({
        wr_row_start, rg_cp_done
      })
        2'b10:   wr_live_q <= wr_live_q + LIVE_ONE;
        2'b01:   wr_live_q <= wr_live_q - LIVE_ONE;
        default: wr_live_q <= wr_live_q;
      endcase
    end
  end

  always @(posedge clk) begin
    if (wr_row_start) begin
      wr_gen_bslot_q    <= wr_wq_bslot;
      wr_gen_addr_q     <= wr_info_addr;
      wr_gen_next_q     <= wr_info_addr + {{(HVF_AXI_AW - SBS_W) {1'b0}}, wr_info_sbstride};
      wr_gen_sbstride_q <= wr_info_sbstride;
      wr_gen_sbw_q      <= rx_info_sbw[wr_wq_bslot*SBW_W+:SBW_W];
      wr_gen_left_q     <= rx_info_sbw[wr_wq_bslot*SBW_W+:SBW_W];
      wr_gen_sb_left_q  <= rx_info_sbcnt[wr_wq_bslot*HVF_SBCNT_W+:HVF_SBCNT_W];
      wr_gen_word_q     <= {WORD_W{1'b0}};
    end else if (wr_gen_go) begin
      wr_gen_word_q <= wr_gen_word_q + {{(WORD_W - BEATS_W) {1'b0}}, wr_gen_beats};
      if (wr_gen_piece_end) begin
        wr_gen_addr_q    <= wr_gen_next_q;
        wr_gen_next_q    <= wr_gen_next_q + {{(HVF_AXI_AW - SBS_W) {1'b0}}, wr_gen_sbstride_q};
        wr_gen_left_q    <= wr_gen_sbw_q;
        wr_gen_sb_left_q <= wr_gen_sb_left_q - {{(HVF_SBCNT_W - 1) {1'b0}}, 1'b1};
      end else begin
        wr_gen_addr_q <= wr_gen_addr_q + {{(HVF_AXI_AW - BEATS_W - 5) {1'b0}}, wr_gen_beats, 5'b0};
        wr_gen_left_q <= wr_gen_left_q - {{(SBW_W - BEATS_W) {1'b0}}, wr_gen_beats};
      end
    end
  end

  // rows waiting for their responses
  wire [RQ_W-1:0] wr_rq_head;
  wire wr_rq_empty;
  wire wr_rq_pop;
  wire [RQ_W-1:0] wr_rq_push_data = {
    rx_info_beam[wr_wq_bslot*HVF_BEAM_W+:HVF_BEAM_W],
    rx_info_gen[wr_wq_bslot*HVF_GEN_W+:HVF_GEN_W],
    rx_info_seq[wr_wq_bslot*HVF_SEQ_W+:HVF_SEQ_W],
    wr_wq_id
  };

  /* verilator lint_off PINCONNECTEMPTY */
  hvf_fifo #(
      .WIDTH(RQ_W),
      .DEPTH(RQ_DEPTH)
  ) u_rq_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (wr_row_start),
      .push_data  (wr_rq_push_data),
      .pop        (wr_rq_pop),
      .pop_data   (wr_rq_head),
      .full       (wr_rq_full),
      .empty      (wr_rq_empty),
      .almost_full(),
      .count      ()
  );

  // address channel
  wire [AWQ_W-1:0] wr_aw_data;
  wire [7:0] wr_gen_len = {{(8 - BEATS_W) {1'b0}}, wr_gen_beats - BEATS_ONE};

  hvf_skid #(
      .WIDTH(AWQ_W)
  ) u_aw_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(wr_gen_go),
      .s_ready(wr_aw_ready),
      .s_data ({wr_gen_addr_q, wr_gen_len}),
      .m_valid(m_axi_awvalid),
      .m_ready(m_axi_awready),
      .m_data (wr_aw_data)
  );

  // bursts waiting for data, and for their response
  wire [WL_W-1:0] wr_wl_head;
  wire wr_wl_empty;
  wire wr_wl_pop;
  wire wr_bq_head;
  wire wr_bq_empty;

  hvf_fifo #(
      .WIDTH(WL_W),
      .DEPTH(4)
  ) u_wl_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (wr_gen_go),
      .push_data  ({wr_gen_bslot_q, wr_gen_word_q, wr_gen_beats, wr_gen_row_end}),
      .pop        (wr_wl_pop),
      .pop_data   (wr_wl_head),
      .full       (wr_wl_full),
      .empty      (wr_wl_empty),
      .almost_full(),
      .count      ()
  );

  // a response leaves the queue a cycle after it arrives, while a new burst may
  // already take its place, so the queue has room beyond the outstanding limit
  hvf_fifo #(
      .WIDTH(1),
      .DEPTH(2 * HVF_WR_OUTSTANDING)
  ) u_bq_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (wr_gen_go),
      .push_data  (wr_gen_row_end),
      .pop        (wr_b_fire & ~wr_bq_empty),
      .pop_data   (wr_bq_head),
      .full       (),
      .empty      (wr_bq_empty),
      .almost_full(),
      .count      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // data reads from the row buffer
  reg wr_rd_active_q;
  reg [BUF_ROW_W-1:0] wr_rd_bslot_q;
  reg [WORD_W-1:0] wr_rd_word_q;
  reg [BEATS_W-1:0] wr_rd_left_q;
  reg wr_rd_row_end_q;
  reg wr_rd_pend_q;
  reg wr_rd_last_q;
  wire [WD_CNT_W-1:0] wr_wd_count;

  wire wr_rd_room = (wr_wd_count + {{(WD_CNT_W - 1) {1'b0}}, wr_rd_pend_q}) <= WD_LIMIT;
  wire wr_rd_go = wr_rd_active_q & wr_rd_room & ~rx_buf_wr;
  wire wr_rd_burst_end = wr_rd_left_q == BEATS_ONE;
  wire wr_rd_load = ~wr_wl_empty & (~wr_rd_active_q | (wr_rd_go & wr_rd_burst_end));
  assign wr_wl_pop = wr_rd_load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_rd_active_q <= 1'b0;
      wr_rd_pend_q   <= 1'b0;
      wr_rd_last_q   <= 1'b0;
    end else begin
      if (wr_rd_load) begin
        wr_rd_active_q <= 1'b1;
      end else if (wr_rd_go && wr_rd_burst_end) begin
        wr_rd_active_q <= 1'b0;
      end
      wr_rd_pend_q <= wr_rd_go;
      wr_rd_last_q <= wr_rd_go & wr_rd_burst_end;
    end
  end

  always @(posedge clk) begin
    if (wr_rd_load) begin
      wr_rd_bslot_q   <= wr_wl_head[WL_W-1-:BUF_ROW_W];
      wr_rd_word_q    <= wr_wl_head[1+BEATS_W+:WORD_W];
      wr_rd_left_q    <= wr_wl_head[1+:BEATS_W];
      wr_rd_row_end_q <= wr_wl_head[0];
    end else if (wr_rd_go) begin
      wr_rd_word_q <= wr_rd_word_q + WORD_ONE;
      wr_rd_left_q <= wr_rd_left_q - BEATS_ONE;
    end
  end

  assign wr_buf_rd = wr_rd_go;
  assign wr_buf_addr = {{(BUF_AW - BUF_ROW_W) {1'b0}}, wr_rd_bslot_q} * ROW_STEP +
      {{(BUF_AW - WORD_W) {1'b0}}, wr_rd_word_q};

  // the buffer row is free once its last word has been read
  reg wr_free_q;
  reg [BUF_ROW_W-1:0] wr_free_idx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_free_q     <= 1'b0;
      wr_free_idx_q <= {BUF_ROW_W{1'b0}};
    end else begin
      wr_free_q     <= wr_rd_go & wr_rd_burst_end & wr_rd_row_end_q;
      wr_free_idx_q <= wr_rd_bslot_q;
    end
  end

  assign wr_slot_free = wr_free_q;
  assign wr_slot_free_idx = wr_free_idx_q;

  // data channel: a word read into an empty fifo goes straight to the slice, so
  // it reaches the port in the cycle after its read
  wire [WD_W-1:0] wr_wf_head;
  wire [WD_W-1:0] wr_wd_data;
  wire wr_wf_empty;
  wire [WF_CNT_W-1:0] wr_wf_count;
  wire wr_wd_ready;
  wire wr_wd_spare;

  wire wr_wf_pop = ~wr_wf_empty & wr_wd_ready;
  wire wr_wf_push = wr_rd_pend_q & ~(wr_wf_empty & wr_wd_ready);
  wire wr_wd_in_valid = wr_wd_ready & (~wr_wf_empty | wr_rd_pend_q);
  wire [WD_W-1:0] wr_wd_in_data = wr_wf_empty ? {wr_rd_last_q, wr_buf_rdata} : wr_wf_head;

  /* verilator lint_off PINCONNECTEMPTY */
  hvf_fifo #(
      .WIDTH(WD_W),
      .DEPTH(WF_DEPTH)
  ) u_wf_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (wr_wf_push),
      .push_data  ({wr_rd_last_q, wr_buf_rdata}),
      .pop        (wr_wf_pop),
      .pop_data   (wr_wf_head),
      .full       (),
      .empty      (wr_wf_empty),
      .almost_full(),
      .count      (wr_wf_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  hvf_skid #(
      .WIDTH(WD_W)
  ) u_wd_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(wr_wd_in_valid),
      .s_ready(wr_wd_ready),
      .s_data (wr_wd_in_data),
      .m_valid(m_axi_wvalid),
      .m_ready(m_axi_wready),
      .m_data (wr_wd_data)
  );

  // words held in the fifo and the slice, which holds two while it refuses input
  assign wr_wd_spare = m_axi_wvalid & ~wr_wd_ready;
  assign wr_wd_count = {{(WD_CNT_W - WF_CNT_W) {1'b0}}, wr_wf_count} +
      {{(WD_CNT_W - 1) {1'b0}}, m_axi_wvalid} + {{(WD_CNT_W - 1) {1'b0}}, wr_wd_spare};

  assign m_axi_awid = {HVF_AXI_IDW{1'b0}};
  assign m_axi_awaddr = wr_aw_data[8+:HVF_AXI_AW];
  assign m_axi_awlen = wr_aw_data[7:0];
  assign m_axi_awsize = AXI_SIZE_32B;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_wdata = wr_wd_data[HVF_AXI_DW-1:0];
  assign m_axi_wstrb = {HVF_AXI_SW{1'b1}};
  // wlast is gated by wvalid, because the slice data has no reset value
  assign m_axi_wlast = wr_wd_data[HVF_AXI_DW] & m_axi_wvalid;

  // responses, registered as they arrive and taken in order on one id
  reg wr_b_valid_s0;
  reg wr_b_err_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_b_valid_s0 <= 1'b0;
      wr_b_err_s0   <= 1'b0;
    end else begin
      wr_b_valid_s0 <= m_axi_bvalid;
      if (m_axi_bvalid) begin
        wr_b_err_s0 <= m_axi_bresp != 2'b00;
      end
    end
  end

  reg  wr_err_acc_q;
  wire wr_b_err = wr_b_err_s0;
  wire wr_b_row_end = wr_b_fire & wr_bq_head;
  assign wr_b_fire = wr_b_valid_s0;
  assign wr_rq_pop = wr_b_row_end & ~wr_rq_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_err_acc_q <= 1'b0;
    end else if (wr_b_fire) begin
      wr_err_acc_q <= ~wr_bq_head & (wr_err_acc_q | wr_b_err);
    end
  end

  // row completions, in the cycle after the row's last response
  wire wr_cp_err_now = wr_err_acc_q | wr_b_err;
  reg [HVF_EVT_W-1:0] wr_evt_now;

  always @(*) begin
    wr_evt_now = {HVF_EVT_W{1'b0}};
    wr_evt_now[HVF_EVT_ROW_OK] = wr_rq_pop & ~wr_cp_err_now;
    wr_evt_now[HVF_EVT_WR_ERROR] = wr_b_fire & wr_b_err;
  end

  assign wr_cp_push = wr_rq_pop;
  assign wr_cp_beam = wr_rq_head[RQ_W-1-:HVF_BEAM_W];
  assign wr_cp_gen = wr_rq_head[ID_W+HVF_SEQ_W+:HVF_GEN_W];
  assign wr_cp_seq = wr_rq_head[ID_W+:HVF_SEQ_W];
  assign wr_cp_id = wr_rq_head[ID_W-1:0];
  assign wr_cp_err = wr_cp_err_now;
  assign wr_evt = wr_evt_now;

endmodule
