module hvf_mask (
    clk,
    rst_n,
    int_fw_valid,
    int_fw_data,
    int_fw_sb,
    int_fw_group,
    int_fw_sb_end,
    int_fw_token,
    int_fw_flags,
    int_fw_drop,
    int_fw_job_end,
    int_fw_job,
    int_fw_tail,
    cfg_bank_param,
    cfg_bank_edge,
    msk_tbl_rd_en,
    msk_tbl_rd_bank,
    msk_tbl_rd_addr,
    msk_tbl_rd_beam,
    cfg_lf_rd_data,
    cfg_mask_rd_data,
    cfg_gain_rd_data,
    msk_credit_valid,
    msk_credit_words,
    msk_sb_valid,
    msk_sb_ready,
    msk_sb_f,
    msk_sb_q,
    msk_sb_p,
    msk_sb_t,
    msk_sb_x,
    msk_sb_count,
    msk_sb_flags,
    msk_sb_drop,
    msk_sb_idx,
    msk_sb_last,
    msk_sb_job,
    msk_sb_tail
);

  // shared include files, not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ROW_LANES = 8;
  localparam integer QUARTERS = HVF_LANES / ROW_LANES;
  localparam integer QUARTER_W = ROW_LANES * HVF_FW_LANE_W;
  localparam integer TBL_AW = HVF_CH_W - 3;
  localparam integer SIDE_AW = HVF_POOL_W + 2;
  localparam integer SIDE_W = ROW_LANES * HVF_LF_W + ROW_LANES + HVF_GAIN_W;
  localparam integer CNT_W = HVF_SBCH_W;
  localparam integer SUM_W = HVF_LF_W + $clog2(HVF_SBCH_MAX);
  localparam integer SHIFT_MAX = (HVF_HIST_BINS - 1) / 2 + HVF_HIST_OFFSET / 2 - 1;
  localparam integer THR_W = HVF_MULT_W + 2 + SHIFT_MAX;
  // register stages of hvf_mask_arrival, read by the bound checker
  localparam integer MUL_LAT = 3;
  localparam integer ARR_IN_STAGES = 1;
  localparam integer ARR_CMP_STAGES = 2;
  /* verilator lint_off UNUSEDPARAM */
  localparam integer ARR_LAT = ARR_IN_STAGES + MUL_LAT + ARR_CMP_STAGES;
  /* verilator lint_on UNUSEDPARAM */

  // queue depths: a subband holds a pool credit from entry until pass two
  // ends, and at most RES_DEPTH more wait past it; a job has at least
  // SB_MIN subbands, and all but the oldest and newest job are whole
  localparam integer MID_DEPTH = 4;
  localparam integer RES_DEPTH = 4;
  localparam integer SB_MIN = 4;
  localparam integer DESC_DEPTH = HVF_POOL_WORDS;
  localparam integer JOB_MAX = 2 + (HVF_POOL_WORDS + RES_DEPTH - 2) / SB_MIN;
  localparam integer JOB_DEPTH = 1 << $clog2(JOB_MAX);
  localparam integer MID_CNT_W = $clog2(MID_DEPTH + 1);
  localparam integer RES_CNT_W = $clog2(RES_DEPTH + 1);

  input wire clk;
  input wire rst_n;
  input wire int_fw_valid;
  input wire [HVF_FWORD_W-1:0] int_fw_data;
  input wire [HVF_SB_W-1:0] int_fw_sb;
  input wire [HVF_SBGRP_W-1:0] int_fw_group;
  input wire int_fw_sb_end;
  input wire int_fw_token;
  input wire [HVF_FLAGS_W-1:0] int_fw_flags;
  input wire [HVF_REASON_W-1:0] int_fw_drop;
  input wire int_fw_job_end;
  input wire [HVF_JOB_W-1:0] int_fw_job;
  input wire [HVF_WIN_W-1:0] int_fw_tail;
  // only MASK_MULT of each bank is read here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2*HVF_BP_W-1:0] cfg_bank_param;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [2*HVF_WCODES*HVF_EDGE_W-1:0] cfg_bank_edge;
  output wire msk_tbl_rd_en;
  output wire msk_tbl_rd_bank;
  output wire [TBL_AW-1:0] msk_tbl_rd_addr;
  output wire [HVF_BEAM_W-1:0] msk_tbl_rd_beam;
  input wire [ROW_LANES*HVF_LF_W-1:0] cfg_lf_rd_data;
  input wire [ROW_LANES-1:0] cfg_mask_rd_data;
  input wire [HVF_GAIN_W-1:0] cfg_gain_rd_data;
  output wire msk_credit_valid;
  output wire [HVF_POOLCNT_W-1:0] msk_credit_words;
  output wire msk_sb_valid;
  input wire msk_sb_ready;
  output wire [HVF_F_W-1:0] msk_sb_f;
  output wire [HVF_Q_W-1:0] msk_sb_q;
  output wire [HVF_P_W-1:0] msk_sb_p;
  output wire [HVF_T_W-1:0] msk_sb_t;
  output wire [HVF_LF_W-1:0] msk_sb_x;
  output wire [HVF_SBCH_W-1:0] msk_sb_count;
  output wire [HVF_FLAGS_W-1:0] msk_sb_flags;
  output wire [HVF_REASON_W-1:0] msk_sb_drop;
  output wire [HVF_SB_W-1:0] msk_sb_idx;
  output wire msk_sb_last;
  output wire [HVF_JOB_W-1:0] msk_sb_job;
  output wire [HVF_WIN_W-1:0] msk_sb_tail;

  // final words registered
  reg                    msk_in_valid_q;
  reg [ HVF_FWORD_W-1:0] msk_in_data_q;
  reg [    HVF_SB_W-1:0] msk_in_sb_q;
  reg [ HVF_SBGRP_W-1:0] msk_in_group_q;
  reg                    msk_in_sb_end_q;
  reg                    msk_in_token_q;
  reg [ HVF_FLAGS_W-1:0] msk_in_flags_q;
  reg [HVF_REASON_W-1:0] msk_in_drop_q;
  reg                    msk_in_job_end_q;
  reg [   HVF_JOB_W-1:0] msk_in_job_q;
  reg [   HVF_WIN_W-1:0] msk_in_tail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msk_in_valid_q <= 1'b0;
    end else begin
      msk_in_valid_q <= int_fw_valid;
    end
  end

  always @(posedge clk) begin
    msk_in_data_q    <= int_fw_data;
    msk_in_sb_q      <= int_fw_sb;
    msk_in_group_q   <= int_fw_group;
    msk_in_sb_end_q  <= int_fw_sb_end;
    msk_in_token_q   <= int_fw_token;
    msk_in_flags_q   <= int_fw_flags;
    msk_in_drop_q    <= int_fw_drop;
    msk_in_job_end_q <= int_fw_job_end;
    msk_in_job_q     <= int_fw_job;
    msk_in_tail_q    <= int_fw_tail;
  end

  // pool allocation: a subband takes consecutive words from the write base
  reg [HVF_POOL_W-1:0] msk_wr_base_q;
  wire msk_pool_wen = msk_in_valid_q & ~msk_in_token_q;
  wire [    HVF_POOL_W-1:0] msk_pool_waddr = msk_wr_base_q +
      {{(HVF_POOL_W - HVF_SBGRP_W) {1'b0}}, msk_in_group_q};
  wire [HVF_SBGRPCNT_W-1:0] msk_in_words = {1'b0, msk_in_group_q} + 1'b1;
  wire msk_sb_in = msk_in_valid_q & msk_in_sb_end_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msk_wr_base_q <= {HVF_POOL_W{1'b0}};
    end else if (msk_sb_in && !msk_in_token_q) begin
      msk_wr_base_q <= msk_pool_waddr + 1'b1;
    end
  end

  // subband descriptor
  localparam integer D_TOKEN = 0;
  localparam integer D_BASE = 1;
  localparam integer D_WORDS = D_BASE + HVF_POOL_W;
  localparam integer D_CHBASE = D_WORDS + HVF_SBGRPCNT_W;
  localparam integer D_N = D_CHBASE + TBL_AW;
  localparam integer D_W = D_N + HVF_N_W;
  localparam integer D_BANK = D_W + HVF_WIN_W;
  localparam integer D_BEAM = D_BANK + 1;
  localparam integer D_SB = D_BEAM + HVF_BEAM_W;
  localparam integer D_FLAGS = D_SB + HVF_SB_W;
  localparam integer D_DROP = D_FLAGS + HVF_FLAGS_W;
  localparam integer D_LAST = D_DROP + HVF_REASON_W;
  localparam integer D_WCODE = D_LAST + 1;
  localparam integer D_DMODE = D_WCODE + HVF_WCODE_W;
  localparam integer D_TAIL = D_DMODE + 1;
  localparam integer DESC_W = D_TAIL + HVF_WIN_W;

  wire [HVF_WIN_W-1:0] msk_in_on = msk_in_job_q[HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W];
  wire [HVF_WIN_W-1:0] msk_in_pre = msk_in_job_q[HVF_JOB_WIN_LSB+HVF_WENT_PRE_LSB+:HVF_WIN_W];
  wire [HVF_WIN_W-1:0] msk_in_post = msk_in_job_q[HVF_JOB_WIN_LSB+HVF_WENT_POST_LSB+:HVF_WIN_W];
  wire [HVF_N_W-1:0] msk_in_n = {{(HVF_N_W - HVF_WIN_W) {1'b0}}, msk_in_pre} +
      {{(HVF_N_W - HVF_WIN_W) {1'b0}}, msk_in_post};

  // on-pulse width of the subband, which a valid window entry keeps within HVF_WIN_W bits
  wire [HVF_WIN_W-1:0] msk_in_w = msk_in_on + msk_in_tail_q;
  // subband j starts at table row 4 * words * j
  localparam integer CHBASE_PROD_W = HVF_SB_W + HVF_SBGRPCNT_W;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CHBASE_PROD_W-1:0] msk_in_sb_words = msk_in_sb_q * msk_in_words;
  wire [CHBASE_PROD_W+1:0] msk_in_chbase = {msk_in_sb_words, 2'b00};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DESC_W-1:0] msk_desc_in;

  assign msk_desc_in[D_TOKEN] = msk_in_token_q;
  assign msk_desc_in[D_BASE+:HVF_POOL_W] = msk_wr_base_q;
  assign msk_desc_in[D_WORDS+:HVF_SBGRPCNT_W] = msk_in_words;
  assign msk_desc_in[D_CHBASE+:TBL_AW] = msk_in_chbase[TBL_AW-1:0];
  assign msk_desc_in[D_N+:HVF_N_W] = msk_in_n;
  assign msk_desc_in[D_W+:HVF_WIN_W] = msk_in_w;
  assign msk_desc_in[D_BANK] = msk_in_job_q[HVF_JOB_BANK_LSB];
  assign msk_desc_in[D_BEAM+:HVF_BEAM_W] = msk_in_job_q[HVF_JOB_BEAM_LSB+:HVF_BEAM_W];
  assign msk_desc_in[D_SB+:HVF_SB_W] = msk_in_sb_q;
  assign msk_desc_in[D_FLAGS+:HVF_FLAGS_W] = msk_in_flags_q;
  assign msk_desc_in[D_DROP+:HVF_REASON_W] = msk_in_drop_q;
  assign msk_desc_in[D_LAST] = msk_in_job_end_q;
  assign msk_desc_in[D_WCODE+:HVF_WCODE_W] = msk_in_job_q[HVF_JOB_WCODE_LSB+:HVF_WCODE_W];
  assign msk_desc_in[D_DMODE] = msk_in_job_q[HVF_JOB_DMODE_LSB];
  assign msk_desc_in[D_TAIL+:HVF_WIN_W] = msk_in_tail_q;

  wire [DESC_W-1:0] msk_desc_head;
  wire              msk_desc_empty;
  wire              msk_desc_pop;

  // the pool credits bound every subband, a token holding one
  /* verilator lint_off PINCONNECTEMPTY */
  hvf_fifo_ram #(
      .WIDTH(DESC_W),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (msk_sb_in),
      .push_data  (msk_desc_in),
      .pop        (msk_desc_pop),
      .pop_data   (msk_desc_head),
      .full       (),
      .empty      (msk_desc_empty),
      .almost_full(),
      .count      ()
  );

  // job descriptors, from the first subband of a job until its last leaves
  reg                  msk_job_new_q;
  wire [HVF_JOB_W-1:0] msk_job_head;
  wire                 msk_job_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msk_job_new_q <= 1'b1;
    end else if (msk_sb_in) begin
      msk_job_new_q <= msk_in_job_end_q;
    end
  end

  hvf_fifo_ram #(
      .WIDTH(HVF_JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (msk_sb_in & msk_job_new_q),
      .push_data  (msk_in_job_q),
      .pop        (msk_job_pop),
      .pop_data   (msk_job_head),
      .full       (),
      .empty      (),
      .almost_full(),
      .count      ()
  );

  // pass one takes a subband while the median and pass-two queue has room
  reg [MID_CNT_W-1:0] msk_mid_cnt_q;
  reg [RES_CNT_W-1:0] msk_res_cnt_q;
  wire msk_p1_idle;
  wire msk_p2_idle;
  wire msk_p1_start = msk_p1_idle & ~msk_desc_empty & (msk_mid_cnt_q != MID_DEPTH[MID_CNT_W-1:0]);
  wire [DESC_W-1:0] msk_ctx1_head;
  wire msk_mid_empty;
  wire msk_p2_start = msk_p2_idle & ~msk_mid_empty & (msk_res_cnt_q != RES_DEPTH[RES_CNT_W-1:0]);
  wire msk_out_fire = msk_sb_valid & msk_sb_ready;

  assign msk_desc_pop = msk_p1_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msk_mid_cnt_q <= {MID_CNT_W{1'b0}};
      msk_res_cnt_q <= {RES_CNT_W{1'b0}};
    end else begin
      msk_mid_cnt_q <= msk_mid_cnt_q + {{(MID_CNT_W - 1) {1'b0}}, msk_p1_start} -
          {{(MID_CNT_W - 1) {1'b0}}, msk_p2_start};
      msk_res_cnt_q <= msk_res_cnt_q + {{(RES_CNT_W - 1) {1'b0}}, msk_p2_start} -
          {{(RES_CNT_W - 1) {1'b0}}, msk_out_fire};
    end
  end

  hvf_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(MID_DEPTH)
  ) u_ctx1_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (msk_p1_start),
      .push_data  (msk_desc_head),
      .pop        (msk_p2_start),
      .pop_data   (msk_ctx1_head),
      .full       (),
      .empty      (),
      .almost_full(),
      .count      ()
  );

  wire [HVF_MULT_W-1:0] msk_p1_mult = msk_desc_head[D_BANK] ?
      cfg_bank_param[HVF_BP_W+HVF_BP_MULT_LSB+:HVF_MULT_W] :
      cfg_bank_param[HVF_BP_MULT_LSB+:HVF_MULT_W];

  // pool: one ram per quarter word, so both passes read in the same cycle
  wire msk_p1_ren;
  wire [HVF_POOL_W-1:0] msk_p1_word;
  wire [1:0] msk_p1_quarter;
  wire msk_p2_req;
  wire [HVF_POOL_W-1:0] msk_p2_word;
  wire [1:0] msk_p2_quarter;
  wire msk_p2_grant = ~(msk_p1_ren & (msk_p1_quarter == msk_p2_quarter));
  reg [1:0] msk_p1_quarter_q;
  reg [1:0] msk_p2_quarter_q;
  wire [QUARTERS*QUARTER_W-1:0] msk_pool_rdata;

  always @(posedge clk) begin
    msk_p1_quarter_q <= msk_p1_quarter;
    msk_p2_quarter_q <= msk_p2_quarter;
  end

  genvar quarter;
  generate
    for (quarter = 0; quarter < QUARTERS; quarter = quarter + 1) begin : g_pool
      wire msk_p1_hit = msk_p1_ren & (msk_p1_quarter == quarter);
      wire msk_p2_hit = msk_p2_req & msk_p2_grant & (msk_p2_quarter == quarter);
      hvf_ram_1r1w #(
          .WIDTH(QUARTER_W),
          .DEPTH(HVF_POOL_WORDS)
      ) u_pool_ram (
          .clk  (clk),
          .wen  (msk_pool_wen),
          .waddr(msk_pool_waddr),
          .wdata(msk_in_data_q[quarter*QUARTER_W+:QUARTER_W]),
          .ren  (msk_p1_hit | msk_p2_hit),
          .raddr(msk_p1_hit ? msk_p1_word : msk_p2_word),
          .rdata(msk_pool_rdata[quarter*QUARTER_W+:QUARTER_W])
      );
    end
  endgenerate

  // table values of each row, written in pass one and read in pass two
  wire               msk_side_wen;
  wire [SIDE_AW-1:0] msk_side_waddr;
  wire [ SIDE_W-1:0] msk_side_wdata;
  wire               msk_side_ren;
  wire [SIDE_AW-1:0] msk_side_raddr;
  wire [ SIDE_W-1:0] msk_side_rdata;

  hvf_ram_1r1w #(
      .WIDTH(SIDE_W),
      .DEPTH(HVF_POOL_WORDS * QUARTERS)
  ) u_side_ram (
      .clk  (clk),
      .wen  (msk_side_wen),
      .waddr(msk_side_waddr),
      .wdata(msk_side_wdata),
      .ren  (msk_side_ren),
      .raddr(msk_side_raddr),
      .rdata(msk_side_rdata)
  );

  // pass one and the median
  wire             msk_mid_valid;
  wire             msk_mid_token;
  wire [THR_W-1:0] msk_mid_thr;

  hvf_mask_pass1 u_pass1 (
      .clk             (clk),
      .rst_n           (rst_n),
      .p1_start        (msk_p1_start),
      .p1_start_token  (msk_desc_head[D_TOKEN]),
      .p1_start_base   (msk_desc_head[D_BASE+:HVF_POOL_W]),
      .p1_start_words  (msk_desc_head[D_WORDS+:HVF_SBGRPCNT_W]),
      .p1_start_chbase (msk_desc_head[D_CHBASE+:TBL_AW]),
      .p1_start_n      (msk_desc_head[D_N+:HVF_N_W]),
      .p1_start_bank   (msk_desc_head[D_BANK]),
      .p1_start_beam   (msk_desc_head[D_BEAM+:HVF_BEAM_W]),
      .p1_start_mult   (msk_p1_mult),
      .p1_idle         (msk_p1_idle),
      .p1_pool_ren     (msk_p1_ren),
      .p1_pool_word    (msk_p1_word),
      .p1_pool_quarter (msk_p1_quarter),
      .p1_pool_data    (msk_pool_rdata[msk_p1_quarter_q*QUARTER_W+:QUARTER_W]),
      .msk_tbl_rd_en   (msk_tbl_rd_en),
      .msk_tbl_rd_bank (msk_tbl_rd_bank),
      .msk_tbl_rd_addr (msk_tbl_rd_addr),
      .msk_tbl_rd_beam (msk_tbl_rd_beam),
      .cfg_lf_rd_data  (cfg_lf_rd_data),
      .cfg_mask_rd_data(cfg_mask_rd_data),
      .cfg_gain_rd_data(cfg_gain_rd_data),
      .p1_side_wen     (msk_side_wen),
      .p1_side_waddr   (msk_side_waddr),
      .p1_side_wdata   (msk_side_wdata),
      .p1_mid_valid    (msk_mid_valid),
      .p1_mid_token    (msk_mid_token),
      .p1_mid_thr      (msk_mid_thr)
  );

  wire [THR_W:0] msk_mid_head;

  hvf_fifo #(
      .WIDTH(THR_W + 1),
      .DEPTH(MID_DEPTH)
  ) u_mid_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (msk_mid_valid),
      .push_data  ({msk_mid_token, msk_mid_thr}),
      .pop        (msk_p2_start),
      .pop_data   (msk_mid_head),
      .full       (),
      .empty      (msk_mid_empty),
      .almost_full(),
      .count      ()
  );

  // pass two
  localparam integer C_SB = 0;
  localparam integer C_FLAGS = C_SB + HVF_SB_W;
  localparam integer C_DROP = C_FLAGS + HVF_FLAGS_W;
  localparam integer C_LAST = C_DROP + HVF_REASON_W;
  localparam integer C_TAIL = C_LAST + 1;
  localparam integer CTX2_W = C_TAIL + HVF_WIN_W;

  wire [ CTX2_W-1:0] msk_ctx2_head;
  wire [HVF_F_W-1:0] msk_p2_f;
  wire [HVF_Q_W-1:0] msk_p2_q;
  wire [HVF_P_W-1:0] msk_p2_p;
  wire [HVF_T_W-1:0] msk_p2_t;
  wire [  SUM_W-1:0] msk_p2_sum;
  wire [  CNT_W-1:0] msk_p2_count;
  wire               msk_p2_token;
  wire               msk_p2_res_valid;

  hvf_fifo #(
      .WIDTH(CTX2_W),
      .DEPTH(RES_DEPTH)
  ) u_ctx2_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(msk_p2_start),
      .push_data({
        msk_ctx1_head[D_TAIL+:HVF_WIN_W],
        msk_ctx1_head[D_LAST],
        msk_ctx1_head[D_DROP+:HVF_REASON_W],
        msk_ctx1_head[D_FLAGS+:HVF_FLAGS_W],
        msk_ctx1_head[D_SB+:HVF_SB_W]
      }),
      .pop(msk_out_fire),
      .pop_data(msk_ctx2_head),
      .full(),
      .empty(),
      .almost_full(),
      .count()
  );

  hvf_mask_pass2 u_pass2 (
      .clk            (clk),
      .rst_n          (rst_n),
      .p2_start       (msk_p2_start),
      .p2_start_token (msk_mid_head[THR_W]),
      .p2_start_thr   (msk_mid_head[THR_W-1:0]),
      .p2_start_base  (msk_ctx1_head[D_BASE+:HVF_POOL_W]),
      .p2_start_words (msk_ctx1_head[D_WORDS+:HVF_SBGRPCNT_W]),
      .p2_start_phase (msk_ctx1_head[D_CHBASE+:3]),
      .p2_start_n     (msk_ctx1_head[D_N+:HVF_N_W]),
      .p2_start_w     (msk_ctx1_head[D_W+:HVF_WIN_W]),
      .p2_idle        (msk_p2_idle),
      .p2_pool_req    (msk_p2_req),
      .p2_pool_grant  (msk_p2_grant),
      .p2_pool_word   (msk_p2_word),
      .p2_pool_quarter(msk_p2_quarter),
      .p2_pool_data   (msk_pool_rdata[msk_p2_quarter_q*QUARTER_W+:QUARTER_W]),
      .p2_side_ren    (msk_side_ren),
      .p2_side_raddr  (msk_side_raddr),
      .p2_side_rdata  (msk_side_rdata),
      .p2_credit_valid(msk_credit_valid),
      .p2_credit_words(msk_credit_words),
      .p2_res_valid   (msk_p2_res_valid),
      .p2_res_token   (msk_p2_token),
      .p2_res_f       (msk_p2_f),
      .p2_res_q       (msk_p2_q),
      .p2_res_p       (msk_p2_p),
      .p2_res_t       (msk_p2_t),
      .p2_res_sum     (msk_p2_sum),
      .p2_res_count   (msk_p2_count)
  );

  // edge margin and on-pulse width of each subband, looked up as pass two starts and taken
  // with it into the divider
  localparam integer E_EDGE = 0;
  localparam integer E_WIN = E_EDGE + HVF_EDGE_W;
  localparam integer E_LINEAR = E_WIN + HVF_WIN_W;
  localparam integer EDGE_CTX_W = E_LINEAR + 1;
  wire [HVF_WCODE_W:0] msk_p2_entry = {msk_ctx1_head[D_BANK], msk_ctx1_head[D_WCODE+:HVF_WCODE_W]};
  wire [EDGE_CTX_W-1:0] msk_edge_push = {
    msk_ctx1_head[D_DMODE] == HVF_DELAY_LINEAR,
    msk_ctx1_head[D_W+:HVF_WIN_W],
    cfg_bank_edge[msk_p2_entry*HVF_EDGE_W+:HVF_EDGE_W]
  };
  wire [EDGE_CTX_W-1:0] msk_edge_head;
  wire msk_div_take;

  hvf_fifo #(
      .WIDTH(EDGE_CTX_W),
      .DEPTH(RES_DEPTH)
  ) u_edge_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (msk_p2_start),
      .push_data  (msk_edge_push),
      .pop        (msk_div_take),
      .pop_data   (msk_edge_head),
      .full       (),
      .empty      (),
      .almost_full(),
      .count      ()
  );

  // mean log-frequency; the results ride along as {T, token, count, P, Q, F} and the
  // edge context above them
  localparam integer PAY_Q = HVF_F_W;
  localparam integer PAY_P = PAY_Q + HVF_Q_W;
  localparam integer PAY_COUNT = PAY_P + HVF_P_W;
  localparam integer PAY_TOKEN = PAY_COUNT + CNT_W;
  localparam integer PAY_T = PAY_TOKEN + 1;
  localparam integer KEEP_W = PAY_T + HVF_T_W;
  localparam integer PAY_W = KEEP_W + EDGE_CTX_W;
  localparam integer DIV_IN_W = SUM_W + KEEP_W;
  wire [DIV_IN_W-1:0] msk_div_head;
  wire                msk_div_empty;
  wire                msk_div_ready;
  wire                msk_div_valid;
  wire [HVF_LF_W-1:0] msk_div_x;
  wire [   PAY_W-1:0] msk_div_payload;

  assign msk_div_take = ~msk_div_empty & msk_div_ready;

  hvf_fifo #(
      .WIDTH(DIV_IN_W),
      .DEPTH(RES_DEPTH)
  ) u_div_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(msk_p2_res_valid),
      .push_data({msk_p2_sum, msk_p2_t, msk_p2_token, msk_p2_count, msk_p2_p, msk_p2_q, msk_p2_f}),
      .pop(msk_div_take),
      .pop_data(msk_div_head),
      .full(),
      .empty(msk_div_empty),
      .almost_full(),
      .count()
  );

  hvf_mask_div #(
      .PAY_W(PAY_W)
  ) u_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (msk_div_take),
      .in_ready   (msk_div_ready),
      .in_sum     (msk_div_head[KEEP_W+:SUM_W]),
      .in_count   (msk_div_head[PAY_COUNT+:CNT_W]),
      .in_skip    (msk_div_head[PAY_TOKEN]),
      .in_payload ({msk_edge_head, msk_div_head[0+:KEEP_W]}),
      .out_valid  (msk_div_valid),
      .out_x      (msk_div_x),
      .out_payload(msk_div_payload)
  );

  // The compare has no valid and works on the payload the divider holds. A subband with
  // unmasked channels holds it longer than ARR_LAT cycles, so the flag has settled when its x
  // leaves. Tokens and empty subbands leave sooner, but they are never flagged.
  wire msk_div_arrival;

  hvf_mask_arrival u_arrival (
      .clk        (clk),
      .in_f       (msk_div_payload[0+:HVF_F_W]),
      .in_q       (msk_div_payload[PAY_Q+:HVF_Q_W]),
      .in_t       (msk_div_payload[PAY_T+:HVF_T_W]),
      .in_edge    (msk_div_payload[KEEP_W+E_EDGE+:HVF_EDGE_W]),
      .in_w       (msk_div_payload[KEEP_W+E_WIN+:HVF_WIN_W]),
      .in_linear  (msk_div_payload[KEEP_W+E_LINEAR]),
      .out_arrival(msk_div_arrival)
  );

  // results in subband order
  localparam integer RES_ARRIVAL = KEEP_W;
  localparam integer RES_X = RES_ARRIVAL + 1;
  localparam integer RES_W = RES_X + HVF_LF_W;
  wire [RES_W-1:0] msk_res_head;
  wire             msk_res_empty;

  hvf_fifo #(
      .WIDTH(RES_W),
      .DEPTH(RES_DEPTH)
  ) u_res_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (msk_div_valid),
      .push_data  ({msk_div_x, msk_div_arrival, msk_div_payload[0+:KEEP_W]}),
      .pop        (msk_out_fire),
      .pop_data   (msk_res_head),
      .full       (),
      .empty      (msk_res_empty),
      .almost_full(),
      .count      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // flags that leave a subband unmeasured, F and Q being tested in the compare
  wire msk_res_token = msk_res_head[PAY_TOKEN];
  wire [CNT_W-1:0] msk_res_count = msk_res_head[PAY_COUNT+:CNT_W];
  wire msk_res_masked = ~msk_res_token & (msk_res_count == {CNT_W{1'b0}});
  wire [HVF_FLAGS_W-1:0] msk_read_flags = msk_ctx2_head[C_FLAGS+:HVF_FLAGS_W];
  wire msk_res_excluded = msk_read_flags[HVF_FLAG_GAP] | msk_read_flags[HVF_FLAG_RACE] |
      msk_read_flags[HVF_FLAG_RDERR] | msk_read_flags[HVF_FLAG_TABLE];
  reg [HVF_FLAGS_W-1:0] msk_added_flags;

  always @(*) begin
    msk_added_flags = {HVF_FLAGS_W{1'b0}};
    msk_added_flags[HVF_FLAG_MASKED] = msk_res_masked;
    msk_added_flags[HVF_FLAG_ARRIVAL] = msk_res_head[RES_ARRIVAL] & ~msk_res_token &
        ~msk_res_masked & ~msk_res_excluded;
  end

  // a token subband has no sums, its accumulators were never loaded
  assign msk_sb_valid = ~msk_res_empty;
  assign msk_sb_f     = msk_res_token ? {HVF_F_W{1'b0}} : msk_res_head[0+:HVF_F_W];
  assign msk_sb_q     = msk_res_token ? {HVF_Q_W{1'b0}} : msk_res_head[PAY_Q+:HVF_Q_W];
  assign msk_sb_p     = msk_res_token ? {HVF_P_W{1'b0}} : msk_res_head[PAY_P+:HVF_P_W];
  assign msk_sb_t     = msk_res_token ? {HVF_T_W{1'b0}} : msk_res_head[PAY_T+:HVF_T_W];
  assign msk_sb_x     = msk_res_token ? {HVF_LF_W{1'b0}} : msk_res_head[RES_X+:HVF_LF_W];
  assign msk_sb_count = msk_res_token ? {CNT_W{1'b0}} : msk_res_count;
  assign msk_sb_flags = msk_read_flags | msk_added_flags;
  assign msk_sb_drop  = msk_ctx2_head[C_DROP+:HVF_REASON_W];
  assign msk_sb_idx   = msk_ctx2_head[C_SB+:HVF_SB_W];
  assign msk_sb_last  = msk_ctx2_head[C_LAST];
  assign msk_sb_job   = msk_job_head;
  assign msk_sb_tail  = msk_ctx2_head[C_TAIL+:HVF_WIN_W];
  assign msk_job_pop  = msk_out_fire & msk_ctx2_head[C_LAST];

endmodule
