module hvf_mask_pass2 (
    clk,
    rst_n,
    p2_start,
    p2_start_token,
    p2_start_thr,
    p2_start_base,
    p2_start_words,
    p2_start_phase,
    p2_start_n,
    p2_start_w,
    p2_idle,
    p2_pool_req,
    p2_pool_grant,
    p2_pool_word,
    p2_pool_quarter,
    p2_pool_data,
    p2_side_ren,
    p2_side_raddr,
    p2_side_rdata,
    p2_credit_valid,
    p2_credit_words,
    p2_res_valid,
    p2_res_token,
    p2_res_f,
    p2_res_q,
    p2_res_p,
    p2_res_t,
    p2_res_sum,
    p2_res_count
);

  // shared include files, not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ROW_LANES = 8;
  localparam integer QUARTER_W = ROW_LANES * HVF_FW_LANE_W;
  localparam integer ROW_W = $clog2(HVF_SBCH_MAX / ROW_LANES);
  localparam integer SIDE_AW = HVF_POOL_W + 2;
  localparam integer SIDE_W = ROW_LANES * HVF_LF_W + ROW_LANES + HVF_GAIN_W;
  localparam integer CNT_W = HVF_SBCH_W;
  localparam integer SHIFT_MAX = (HVF_HIST_BINS - 1) / 2 + HVF_HIST_OFFSET / 2 - 1;
  localparam integer THR_W = HVF_MULT_W + 2 + SHIFT_MAX;
  localparam integer SUM_W = HVF_LF_W + $clog2(HVF_SBCH_MAX);
  localparam integer VAR_LAT = 4;
  localparam integer TREE_LAT = 4;
  localparam integer MUL_LAT = 3;
  localparam integer H_LSB = HVF_STATE_W;
  localparam integer ONS_LSB = 0;
  localparam integer OFS_LSB = HVF_ONS_W;
  localparam integer SQS_LSB = HVF_ONS_W + HVF_OFS_W;
  localparam integer MOM_LSB = HVF_ONS_W + HVF_OFS_W + HVF_SQS_W;

  // sums of a row of 8, of a 64-channel gain group and of a subband
  localparam integer ROW_SON_W = HVF_ONS_W + 3;
  localparam integer ROW_S1_W = HVF_OFS_W + 3;
  localparam integer ROW_V_W = HVF_V_W + 3;
  localparam integer ROW_LF_W = HVF_LF_W + 3;
  localparam integer ROW_M_W = HVF_MOM_W + 3;
  localparam integer GRP_SON_W = HVF_ONS_W + 6;
  localparam integer GRP_S1_W = HVF_OFS_W + 6;
  localparam integer GRP_V_W = HVF_V_W + 6;
  localparam integer GRP_M_W = HVF_MOM_W + 6;

  // V h of one channel is below 2^(V_W + 14), as h is at most 2^14
  localparam integer VH_PIECE_W = (HVF_V_W + 3) / 4;
  localparam integer VH_FULL_W = HVF_H_W + HVF_V_W;
  localparam integer VH_W = HVF_V_W + HVF_H_W - 1;
  localparam integer ROW_VH_W = VH_W + 3;
  localparam integer GRP_VH_W = VH_W + 6;
  localparam integer CMP_W = ((HVF_V_W + 8) > THR_W) ? (HVF_V_W + 8) : THR_W;
  localparam integer CMP_LO_W = CMP_W / 2;

  input wire clk;
  input wire rst_n;
  input wire p2_start;
  input wire p2_start_token;
  input wire [THR_W-1:0] p2_start_thr;
  input wire [HVF_POOL_W-1:0] p2_start_base;
  input wire [HVF_SBGRPCNT_W-1:0] p2_start_words;
  input wire [2:0] p2_start_phase;
  input wire [HVF_N_W-1:0] p2_start_n;
  input wire [HVF_WIN_W-1:0] p2_start_w;
  output wire p2_idle;
  output wire p2_pool_req;
  input wire p2_pool_grant;
  output wire [HVF_POOL_W-1:0] p2_pool_word;
  output wire [1:0] p2_pool_quarter;
  input wire [QUARTER_W-1:0] p2_pool_data;
  output wire p2_side_ren;
  output wire [SIDE_AW-1:0] p2_side_raddr;
  input wire [SIDE_W-1:0] p2_side_rdata;
  output wire p2_credit_valid;
  output wire [HVF_POOLCNT_W-1:0] p2_credit_words;
  output wire p2_res_valid;
  output wire p2_res_token;
  output wire [HVF_F_W-1:0] p2_res_f;
  output wire [HVF_Q_W-1:0] p2_res_q;
  output wire [HVF_P_W-1:0] p2_res_p;
  output wire [HVF_T_W-1:0] p2_res_t;
  output wire [SUM_W-1:0] p2_res_sum;
  output wire [CNT_W-1:0] p2_res_count;

  // row issue, waiting a cycle whenever pass one reads the same pool quarter
  reg                       p2_run_q;
  reg                       p2_token_q;
  reg  [         ROW_W-1:0] p2_row_q;
  reg  [         ROW_W-1:0] p2_row_last_q;
  reg  [    HVF_POOL_W-1:0] p2_word_q;
  reg  [HVF_SBGRPCNT_W-1:0] p2_words_q;
  reg  [               2:0] p2_phase_q;
  reg  [       HVF_N_W-1:0] p2_n_q;
  reg  [     HVF_WIN_W-1:0] p2_w_q;
  reg  [         THR_W-1:0] p2_thr_q;
  reg                       p2_credit_valid_q;
  reg  [ HVF_POOLCNT_W-1:0] p2_credit_words_q;
  wire [         ROW_W-3:0] p2_words_less = p2_start_words[ROW_W-3:0] - 1'b1;
  wire                      p2_issue = p2_run_q & (p2_token_q | p2_pool_grant);
  wire                      p2_row_end = (p2_row_q == p2_row_last_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_run_q          <= 1'b0;
      p2_row_q          <= {ROW_W{1'b0}};
      p2_credit_valid_q <= 1'b0;
      p2_credit_words_q <= {HVF_POOLCNT_W{1'b0}};
    end else begin
      // a token returns its one credit
      p2_credit_valid_q <= p2_issue & p2_row_end;
      p2_credit_words_q <= p2_token_q ? {{(HVF_POOLCNT_W - 1) {1'b0}}, 1'b1} :
          {{(HVF_POOLCNT_W - HVF_SBGRPCNT_W) {1'b0}}, p2_words_q};
      if (!p2_run_q) begin
        p2_run_q <= p2_start;
        p2_row_q <= {ROW_W{1'b0}};
      end else if (p2_issue) begin
        p2_run_q <= ~p2_row_end;
        p2_row_q <= p2_row_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!p2_run_q && p2_start) begin
      p2_token_q    <= p2_start_token;
      p2_row_last_q <= p2_start_token ? {ROW_W{1'b0}} : {p2_words_less, 2'b11};
      p2_word_q     <= p2_start_base;
      p2_words_q    <= p2_start_words;
      p2_phase_q    <= p2_start_phase;
      p2_n_q        <= p2_start_n;
      p2_w_q        <= p2_start_w;
      p2_thr_q      <= p2_start_thr;
    end else if (p2_issue && (p2_row_q[1:0] == 2'b11)) begin
      p2_word_q <= p2_word_q + 1'b1;
    end
  end

  assign p2_idle         = ~p2_run_q;
  assign p2_pool_req     = p2_run_q & ~p2_token_q;
  assign p2_pool_word    = p2_word_q;
  assign p2_pool_quarter = p2_row_q[1:0];
  assign p2_side_ren     = p2_pool_req & p2_pool_grant;
  assign p2_side_raddr   = {p2_pool_word, p2_pool_quarter};
  assign p2_credit_valid = p2_credit_valid_q;
  assign p2_credit_words = p2_credit_words_q;

  // row controls; gain groups are 64 channels of the row, aligned to 8 rows of the table
  wire [2:0] p2_group_pos = p2_phase_q + p2_row_q[2:0];
  localparam integer CTL_DATA = 0;
  localparam integer CTL_FIRST = 1;
  localparam integer CTL_LAST = 2;
  localparam integer CTL_GFIRST = 3;
  localparam integer CTL_CLOSE = 4;
  localparam integer CTL_TOKEN = 5;
  localparam integer CTL_N = 6;
  localparam integer CTL_W_LSB = CTL_N + HVF_N_W;
  localparam integer CTL_THR = CTL_W_LSB + HVF_WIN_W;
  localparam integer CTL_W = CTL_THR + THR_W;

  wire [CTL_W-1:0] p2_ctl_e0 = {
    p2_thr_q,
    p2_w_q,
    p2_n_q,
    p2_token_q,
    p2_row_end | (p2_group_pos == 3'd7),
    (p2_row_q == {ROW_W{1'b0}}) | (p2_group_pos == 3'd0),
    p2_row_end,
    (p2_row_q == {ROW_W{1'b0}}),
    ~p2_token_q
  };

  // stage e1: data returns; e2: registered
  reg p2_valid_e1;
  reg p2_valid_e2;
  reg [CTL_W-1:0] p2_ctl_e1;
  reg [CTL_W-1:0] p2_ctl_e2;
  reg [QUARTER_W-1:0] p2_pool_e2;
  reg [SIDE_W-1:0] p2_side_e2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid_e1 <= 1'b0;
      p2_valid_e2 <= 1'b0;
    end else begin
      p2_valid_e1 <= p2_issue;
      p2_valid_e2 <= p2_valid_e1;
    end
  end

  always @(posedge clk) begin
    p2_ctl_e1  <= p2_ctl_e0;
    p2_ctl_e2  <= p2_ctl_e1;
    p2_pool_e2 <= p2_pool_data;
    p2_side_e2 <= p2_side_rdata;
  end

  // variance numerators again, with the other sums carried alongside
  wire [  ROW_LANES*HVF_V_W-1:0] p2_v_e6;
  wire [ROW_LANES*HVF_ONS_W-1:0] p2_son_e2;
  wire [ROW_LANES*HVF_OFS_W-1:0] p2_s1_e2;
  wire [  ROW_LANES*HVF_H_W-1:0] p2_h_e2;
  wire [ROW_LANES*HVF_MOM_W-1:0] p2_m_e2;
  genvar lane;
  generate
    for (lane = 0; lane < ROW_LANES; lane = lane + 1) begin : g_var
      wire [HVF_FW_LANE_W-1:0] p2_lane_e2 = p2_pool_e2[lane*HVF_FW_LANE_W+:HVF_FW_LANE_W];
      assign p2_son_e2[lane*HVF_ONS_W+:HVF_ONS_W] = p2_lane_e2[ONS_LSB+:HVF_ONS_W];
      assign p2_s1_e2[lane*HVF_OFS_W+:HVF_OFS_W] = p2_lane_e2[OFS_LSB+:HVF_OFS_W];
      assign p2_h_e2[lane*HVF_H_W+:HVF_H_W] = p2_lane_e2[H_LSB+:HVF_H_W];
      assign p2_m_e2[lane*HVF_MOM_W+:HVF_MOM_W] = p2_lane_e2[MOM_LSB+:HVF_MOM_W];
      hvf_mask_var u_var (
          .clk  (clk),
          .n_in (p2_ctl_e2[CTL_N+:HVF_N_W]),
          .s2_in(p2_lane_e2[SQS_LSB+:HVF_SQS_W]),
          .s1_in(p2_lane_e2[OFS_LSB+:HVF_OFS_W]),
          .v_out(p2_v_e6[lane*HVF_V_W+:HVF_V_W])
      );
    end
  endgenerate

  localparam integer CARRY_W = CTL_W + ROW_LANES * (HVF_ONS_W + HVF_OFS_W + HVF_H_W + HVF_MOM_W) +
      SIDE_W;
  wire                           p2_valid_e6;
  wire [              CTL_W-1:0] p2_ctl_e6;
  wire [ROW_LANES*HVF_ONS_W-1:0] p2_son_e6;
  wire [ROW_LANES*HVF_OFS_W-1:0] p2_s1_e6;
  wire [  ROW_LANES*HVF_H_W-1:0] p2_h_e6;
  wire [ROW_LANES*HVF_MOM_W-1:0] p2_m_e6;
  wire [             SIDE_W-1:0] p2_side_e6;

  hvf_mask_delay #(
      .WIDTH (1),
      .STAGES(VAR_LAT),
      .RESET (1)
  ) u_valid_e6 (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (p2_valid_e2),
      .q    (p2_valid_e6)
  );

  hvf_mask_delay #(
      .WIDTH (CARRY_W),
      .STAGES(VAR_LAT),
      .RESET (0)
  ) u_carry_e6 (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({p2_ctl_e2, p2_son_e2, p2_s1_e2, p2_h_e2, p2_m_e2, p2_side_e2}),
      .q    ({p2_ctl_e6, p2_son_e6, p2_s1_e6, p2_h_e6, p2_m_e6, p2_side_e6})
  );

  // V h per channel, ready three cycles after the compare
  // the top bit of each product stays zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ROW_LANES*VH_FULL_W-1:0] p2_vh_e9;
  /* verilator lint_on UNUSEDSIGNAL */
  generate
    for (lane = 0; lane < ROW_LANES; lane = lane + 1) begin : g_vh
      hvf_mask_mul #(
          .A_W    (HVF_H_W),
          .B_W    (HVF_V_W),
          .PIECE_W(VH_PIECE_W)
      ) u_vh (
          .clk(clk),
          .a  (p2_h_e6[lane*HVF_H_W+:HVF_H_W]),
          .b  (p2_v_e6[lane*HVF_V_W+:HVF_V_W]),
          .p  (p2_vh_e9[lane*VH_FULL_W+:VH_FULL_W])
      );
    end
  endgenerate

  // threshold compare, split in halves
  reg p2_valid_e7;
  reg [CTL_W-1:0] p2_ctl_e7;
  reg [ROW_LANES*HVF_ONS_W-1:0] p2_son_e7;
  reg [ROW_LANES*HVF_OFS_W-1:0] p2_s1_e7;
  reg [ROW_LANES*HVF_V_W-1:0] p2_v_e7;
  reg [ROW_LANES*HVF_MOM_W-1:0] p2_m_e7;
  reg [SIDE_W-1:0] p2_side_e7;
  reg [ROW_LANES-1:0] p2_gt_hi_e7;
  reg [ROW_LANES-1:0] p2_eq_hi_e7;
  reg [ROW_LANES-1:0] p2_gt_lo_e7;
  wire [CMP_W-1:0] p2_thr_e6 = {{(CMP_W - THR_W) {1'b0}}, p2_ctl_e6[CTL_THR+:THR_W]};
  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid_e7 <= 1'b0;
    end else begin
      p2_valid_e7 <= p2_valid_e6;
    end
  end

  always @(posedge clk) begin : p_compare
    reg [CMP_W-1:0] scaled;
    p2_ctl_e7  <= p2_ctl_e6;
    p2_son_e7  <= p2_son_e6;
    p2_s1_e7   <= p2_s1_e6;
    p2_v_e7    <= p2_v_e6;
    p2_m_e7    <= p2_m_e6;
    p2_side_e7 <= p2_side_e6;
    for (slot = 0; slot < ROW_LANES; slot = slot + 1) begin
      scaled = {{(CMP_W - HVF_V_W - 8) {1'b0}}, p2_v_e6[slot*HVF_V_W+:HVF_V_W], 8'd0};
      p2_gt_hi_e7[slot] <= scaled[CMP_W-1:CMP_LO_W] > p2_thr_e6[CMP_W-1:CMP_LO_W];
      p2_eq_hi_e7[slot] <= scaled[CMP_W-1:CMP_LO_W] == p2_thr_e6[CMP_W-1:CMP_LO_W];
      p2_gt_lo_e7[slot] <= scaled[CMP_LO_W-1:0] > p2_thr_e6[CMP_LO_W-1:0];
    end
  end

  // unmasked channels only
  wire [ROW_LANES-1:0] p2_static_e7 = p2_side_e7[ROW_LANES*HVF_LF_W+:ROW_LANES];
  wire [ROW_LANES-1:0] p2_keep_e7 = {ROW_LANES{p2_ctl_e7[CTL_DATA]}} & ~p2_static_e7 &
      ~(p2_gt_hi_e7 | (p2_eq_hi_e7 & p2_gt_lo_e7));
  reg p2_valid_e8;
  reg [CTL_W-1:0] p2_ctl_e8;
  reg [HVF_GAIN_W-1:0] p2_gain_e8;
  reg [ROW_LANES*ROW_SON_W-1:0] p2_son_e8;
  reg [ROW_LANES*ROW_S1_W-1:0] p2_s1_e8;
  reg [ROW_LANES*ROW_V_W-1:0] p2_v_e8;
  reg [ROW_LANES*ROW_LF_W-1:0] p2_lf_e8;
  reg [ROW_LANES*ROW_M_W-1:0] p2_m_e8;
  reg [ROW_LANES*4-1:0] p2_cnt_e8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid_e8 <= 1'b0;
    end else begin
      p2_valid_e8 <= p2_valid_e7;
    end
  end

  always @(posedge clk) begin : p_leaves
    reg [ HVF_LF_W-1:0] lf;
    reg [HVF_MOM_W-1:0] moment;
    p2_ctl_e8  <= p2_ctl_e7;
    p2_gain_e8 <= p2_side_e7[ROW_LANES*HVF_LF_W+ROW_LANES+:HVF_GAIN_W];
    for (slot = 0; slot < ROW_LANES; slot = slot + 1) begin
      lf = p2_side_e7[slot*HVF_LF_W+:HVF_LF_W];
      moment = p2_m_e7[slot*HVF_MOM_W+:HVF_MOM_W];
      p2_son_e8[slot*ROW_SON_W+:ROW_SON_W] <= p2_keep_e7[slot] ?
          {3'd0, p2_son_e7[slot*HVF_ONS_W+:HVF_ONS_W]} : {ROW_SON_W{1'b0}};
      p2_s1_e8[slot*ROW_S1_W+:ROW_S1_W] <= p2_keep_e7[slot] ?
          {3'd0, p2_s1_e7[slot*HVF_OFS_W+:HVF_OFS_W]} : {ROW_S1_W{1'b0}};
      p2_v_e8[slot*ROW_V_W+:ROW_V_W] <= p2_keep_e7[slot] ?
          {3'd0, p2_v_e7[slot*HVF_V_W+:HVF_V_W]} : {ROW_V_W{1'b0}};
      p2_lf_e8[slot*ROW_LF_W+:ROW_LF_W] <= p2_keep_e7[slot] ?
          {{3{lf[HVF_LF_W-1]}}, lf} : {ROW_LF_W{1'b0}};
      p2_m_e8[slot*ROW_M_W+:ROW_M_W] <= p2_keep_e7[slot] ?
          {{3{moment[HVF_MOM_W-1]}}, moment} : {ROW_M_W{1'b0}};
      p2_cnt_e8[slot*4+:4] <= {3'd0, p2_keep_e7[slot]};
    end
  end

  // the edge-term sum runs two cycles behind the others, after its multiply
  wire [ROW_LANES-1:0] p2_keep_e9;
  reg [ROW_LANES*ROW_VH_W-1:0] p2_vh_e10;

  hvf_mask_delay #(
      .WIDTH (ROW_LANES),
      .STAGES(MUL_LAT - 1),
      .RESET (0)
  ) u_keep_e9 (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (p2_keep_e7),
      .q    (p2_keep_e9)
  );

  always @(posedge clk) begin
    for (slot = 0; slot < ROW_LANES; slot = slot + 1) begin
      p2_vh_e10[slot*ROW_VH_W+:ROW_VH_W] <= p2_keep_e9[slot] ?
          {3'd0, p2_vh_e9[slot*VH_FULL_W+:VH_W]} : {ROW_VH_W{1'b0}};
    end
  end

  // row sums: three levels of pairs, each split in halves
  wire [ROW_SON_W-1:0] p2_son_row_e12;
  wire [ROW_S1_W-1:0] p2_s1_row_e12;
  wire [ROW_V_W-1:0] p2_v_row_e12;
  wire [ROW_LF_W-1:0] p2_lf_row_e12;
  wire [ROW_M_W-1:0] p2_m_row_e12;
  wire [3:0] p2_cnt_row_e12;

  hvf_mask_tree #(
      .WIDTH(ROW_SON_W)
  ) u_tree_son (
      .clk(clk),
      .in (p2_son_e8),
      .sum(p2_son_row_e12)
  );

  hvf_mask_tree #(
      .WIDTH(ROW_S1_W)
  ) u_tree_s1 (
      .clk(clk),
      .in (p2_s1_e8),
      .sum(p2_s1_row_e12)
  );

  hvf_mask_tree #(
      .WIDTH(ROW_V_W)
  ) u_tree_v (
      .clk(clk),
      .in (p2_v_e8),
      .sum(p2_v_row_e12)
  );

  hvf_mask_tree #(
      .WIDTH(ROW_LF_W)
  ) u_tree_lf (
      .clk(clk),
      .in (p2_lf_e8),
      .sum(p2_lf_row_e12)
  );

  hvf_mask_tree #(
      .WIDTH(ROW_M_W)
  ) u_tree_m (
      .clk(clk),
      .in (p2_m_e8),
      .sum(p2_m_row_e12)
  );

  hvf_mask_tree #(
      .WIDTH(4)
  ) u_tree_cnt (
      .clk(clk),
      .in (p2_cnt_e8),
      .sum(p2_cnt_row_e12)
  );

  wire [ROW_VH_W-1:0] p2_vh_row_e14;

  hvf_mask_tree #(
      .WIDTH(ROW_VH_W)
  ) u_tree_vh (
      .clk(clk),
      .in (p2_vh_e10),
      .sum(p2_vh_row_e14)
  );

  wire                  p2_valid_e12;
  wire [     CTL_W-1:0] p2_ctl_e12;
  wire [HVF_GAIN_W-1:0] p2_gain_e12;

  hvf_mask_delay #(
      .WIDTH (1),
      .STAGES(TREE_LAT),
      .RESET (1)
  ) u_valid_e12 (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (p2_valid_e8),
      .q    (p2_valid_e12)
  );

  hvf_mask_delay #(
      .WIDTH (CTL_W + HVF_GAIN_W),
      .STAGES(TREE_LAT),
      .RESET (0)
  ) u_ctl_e12 (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({p2_ctl_e8, p2_gain_e8}),
      .q    ({p2_ctl_e12, p2_gain_e12})
  );

  // gain group and subband sums
  reg [GRP_SON_W-1:0] p2_gson_q;
  reg [GRP_S1_W-1:0] p2_gs1_q;
  reg [GRP_V_W-1:0] p2_gv_q;
  reg [GRP_M_W-1:0] p2_gm_q;
  reg [SUM_W-1:0] p2_lsum_q;
  reg [CNT_W-1:0] p2_count_q;
  wire p2_gfirst_e12 = p2_ctl_e12[CTL_GFIRST];
  wire p2_first_e12 = p2_ctl_e12[CTL_FIRST];
  wire [GRP_SON_W-1:0] p2_gson_next = (p2_gfirst_e12 ? {GRP_SON_W{1'b0}} : p2_gson_q) +
      {3'd0, p2_son_row_e12};
  wire [GRP_S1_W-1:0] p2_gs1_next = (p2_gfirst_e12 ? {GRP_S1_W{1'b0}} : p2_gs1_q) +
      {3'd0, p2_s1_row_e12};
  wire [GRP_V_W-1:0] p2_gv_next = (p2_gfirst_e12 ? {GRP_V_W{1'b0}} : p2_gv_q) +
      {3'd0, p2_v_row_e12};
  wire [GRP_M_W-1:0] p2_gm_next = (p2_gfirst_e12 ? {GRP_M_W{1'b0}} : p2_gm_q) +
      {{3{p2_m_row_e12[ROW_M_W-1]}}, p2_m_row_e12};
  wire [SUM_W-1:0] p2_lsum_next = (p2_first_e12 ? {SUM_W{1'b0}} : p2_lsum_q) +
      {{(SUM_W - ROW_LF_W) {p2_lf_row_e12[ROW_LF_W-1]}}, p2_lf_row_e12};
  wire [CNT_W-1:0] p2_count_next = (p2_first_e12 ? {CNT_W{1'b0}} : p2_count_q) +
      {{(CNT_W - 4) {1'b0}}, p2_cnt_row_e12};

  always @(posedge clk) begin
    if (p2_valid_e12) begin
      p2_gson_q  <= p2_gson_next;
      p2_gs1_q   <= p2_gs1_next;
      p2_gv_q    <= p2_gv_next;
      p2_gm_q    <= p2_gm_next;
      p2_lsum_q  <= p2_lsum_next;
      p2_count_q <= p2_count_next;
    end
  end

  // edge-term group sums in three parts, leaving four cycles behind the others
  wire p2_valid_e14;
  wire [1:0] p2_gends_e14;
  wire [GRP_VH_W-1:0] p2_g_vh_e17;

  hvf_mask_delay #(
      .WIDTH (1),
      .STAGES(MUL_LAT - 1),
      .RESET (1)
  ) u_valid_e14 (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (p2_valid_e12),
      .q    (p2_valid_e14)
  );

  hvf_mask_delay #(
      .WIDTH (2),
      .STAGES(MUL_LAT - 1),
      .RESET (0)
  ) u_gends_e14 (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({p2_ctl_e12[CTL_CLOSE], p2_gfirst_e12}),
      .q    (p2_gends_e14)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  hvf_mask_acc #(
      .WIDTH(GRP_VH_W),
      .LO_W (GRP_VH_W / 3),
      .MID_W(GRP_VH_W / 3)
  ) u_acc_vh (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (p2_valid_e14),
      .in_first (p2_gends_e14[0]),
      .in_last  (p2_gends_e14[1]),
      .in_data  ({3'd0, p2_vh_row_e14}),
      .out_valid(),
      .out_data (p2_g_vh_e17)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // one gain group leaves at its last row
  localparam integer GCTL_SBFIRST = 0;
  localparam integer GCTL_SBLAST = 1;
  localparam integer GCTL_TOKEN = 2;
  localparam integer GCTL_N = 3;
  localparam integer GCTL_W_LSB = GCTL_N + HVF_N_W;
  localparam integer GCTL_SUM = GCTL_W_LSB + HVF_WIN_W;
  localparam integer GCTL_COUNT = GCTL_SUM + SUM_W;
  localparam integer GCTL_W = GCTL_COUNT + CNT_W;

  reg                  p2_g_valid_e13;
  reg [    GCTL_W-1:0] p2_g_ctl_e13;
  reg [ GRP_SON_W-1:0] p2_g_son_e13;
  reg [  GRP_S1_W-1:0] p2_g_s1_e13;
  reg [   GRP_V_W-1:0] p2_g_v_e13;
  reg [   GRP_M_W-1:0] p2_g_m_e13;
  reg [HVF_GAIN_W-1:0] p2_g_gain_e13;
  reg                  p2_g_sbfirst_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_g_valid_e13 <= 1'b0;
      p2_g_sbfirst_q <= 1'b1;
    end else begin
      p2_g_valid_e13 <= p2_valid_e12 & p2_ctl_e12[CTL_CLOSE];
      if (p2_valid_e12 && p2_ctl_e12[CTL_CLOSE]) p2_g_sbfirst_q <= p2_ctl_e12[CTL_LAST];
    end
  end

  always @(posedge clk) begin
    p2_g_ctl_e13 <= {
      p2_count_next,
      p2_lsum_next,
      p2_ctl_e12[CTL_W_LSB+:HVF_WIN_W],
      p2_ctl_e12[CTL_N+:HVF_N_W],
      p2_ctl_e12[CTL_TOKEN],
      p2_ctl_e12[CTL_LAST],
      p2_g_sbfirst_q
    };
    p2_g_son_e13 <= p2_gson_next;
    p2_g_s1_e13 <= p2_gs1_next;
    p2_g_v_e13 <= p2_gv_next;
    p2_g_m_e13 <= p2_gm_next;
    p2_g_gain_e13 <= p2_gain_e12;
  end

  // gain products and subband results
  hvf_mask_sum u_sum (
      .clk          (clk),
      .rst_n        (rst_n),
      .sum_g_valid  (p2_g_valid_e13),
      .sum_g_sbfirst(p2_g_ctl_e13[GCTL_SBFIRST]),
      .sum_g_sblast (p2_g_ctl_e13[GCTL_SBLAST]),
      .sum_g_token  (p2_g_ctl_e13[GCTL_TOKEN]),
      .sum_g_n      (p2_g_ctl_e13[GCTL_N+:HVF_N_W]),
      .sum_g_w      (p2_g_ctl_e13[GCTL_W_LSB+:HVF_WIN_W]),
      .sum_g_lsum   (p2_g_ctl_e13[GCTL_SUM+:SUM_W]),
      .sum_g_count  (p2_g_ctl_e13[GCTL_COUNT+:CNT_W]),
      .sum_g_son    (p2_g_son_e13),
      .sum_g_s1     (p2_g_s1_e13),
      .sum_g_v      (p2_g_v_e13),
      .sum_g_m      (p2_g_m_e13),
      .sum_g_gain   (p2_g_gain_e13),
      .sum_g_vh     (p2_g_vh_e17),
      .sum_res_valid(p2_res_valid),
      .sum_res_token(p2_res_token),
      .sum_res_f    (p2_res_f),
      .sum_res_q    (p2_res_q),
      .sum_res_p    (p2_res_p),
      .sum_res_t    (p2_res_t),
      .sum_res_sum  (p2_res_sum),
      .sum_res_count(p2_res_count)
  );

endmodule
