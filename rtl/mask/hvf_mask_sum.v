module hvf_mask_sum (
    clk,
    rst_n,
    sum_g_valid,
    sum_g_sbfirst,
    sum_g_sblast,
    sum_g_token,
    sum_g_n,
    sum_g_w,
    sum_g_lsum,
    sum_g_count,
    sum_g_son,
    sum_g_s1,
    sum_g_v,
    sum_g_m,
    sum_g_gain,
    sum_g_vh,
    sum_res_valid,
    sum_res_token,
    sum_res_f,
    sum_res_q,
    sum_res_p,
    sum_res_t,
    sum_res_sum,
    sum_res_count
);

  // shared include files, not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CNT_W = HVF_SBCH_W;
  localparam integer SUM_W = HVF_LF_W + $clog2(HVF_SBCH_MAX);
  localparam integer MUL_LAT = 3;
  localparam integer GRP_SON_W = HVF_ONS_W + 6;
  localparam integer GRP_S1_W = HVF_OFS_W + 6;
  localparam integer GRP_V_W = HVF_V_W + 6;
  localparam integer GSON_W = HVF_GAIN_W + GRP_SON_W;
  localparam integer GS1_W = HVF_GAIN_W + GRP_S1_W;
  localparam integer GV_W = HVF_GAIN_W + GRP_V_W;
  localparam integer GGV_W = HVF_GAIN_W + GV_W;
  localparam integer GRP_M_W = HVF_MOM_W + 6;
  localparam integer GM_W = HVF_GAIN_W + GRP_M_W;
  localparam integer SB_M_W = HVF_GAIN_W + HVF_MOM_W + $clog2(HVF_SBCH_MAX);
  localparam integer GRP_VH_W = HVF_V_W + HVF_H_W + 5;
  localparam integer GVH_W = HVF_GAIN_W + GRP_VH_W;
  localparam integer GGVH_W = HVF_GAIN_W + GVH_W;
  localparam integer GVH_PIECE_W = (GVH_W + 3) / 4;
  localparam integer SB_SON_W = HVF_GAIN_W + HVF_ONS_W + $clog2(HVF_SBCH_MAX);
  localparam integer SB_S1_W = HVF_GAIN_W + HVF_OFS_W + $clog2(HVF_SBCH_MAX);
  localparam integer NA_W = HVF_N_W + SB_SON_W;
  localparam integer WB_W = HVF_WIN_W + SB_S1_W;
  localparam integer WB_SCALED_W = WB_W + HVF_DFRAC_W;
  localparam integer DIFF_W = ((NA_W > WB_SCALED_W) ? NA_W : WB_SCALED_W) + 1;
  localparam integer DIFF_LO_W = DIFF_W / 2;
  localparam integer DIFF_HI_W = DIFF_W - DIFF_LO_W;

  input wire clk;
  input wire rst_n;
  input wire sum_g_valid;
  input wire sum_g_sbfirst;
  input wire sum_g_sblast;
  input wire sum_g_token;
  input wire [HVF_N_W-1:0] sum_g_n;
  input wire [HVF_WIN_W-1:0] sum_g_w;
  input wire [SUM_W-1:0] sum_g_lsum;
  input wire [CNT_W-1:0] sum_g_count;
  input wire [GRP_SON_W-1:0] sum_g_son;
  input wire [GRP_S1_W-1:0] sum_g_s1;
  input wire [GRP_V_W-1:0] sum_g_v;
  input wire [GRP_M_W-1:0] sum_g_m;
  input wire [HVF_GAIN_W-1:0] sum_g_gain;
  // four cycles behind the other group inputs
  input wire [GRP_VH_W-1:0] sum_g_vh;
  output wire sum_res_valid;
  output wire sum_res_token;
  output wire [HVF_F_W-1:0] sum_res_f;
  output wire [HVF_Q_W-1:0] sum_res_q;
  output wire [HVF_P_W-1:0] sum_res_p;
  output wire [HVF_T_W-1:0] sum_res_t;
  output wire [SUM_W-1:0] sum_res_sum;
  output wire [CNT_W-1:0] sum_res_count;

  // subband controls ride along with the group sums
  localparam integer GCTL_SBFIRST = 0;
  localparam integer GCTL_SBLAST = 1;
  localparam integer GCTL_TOKEN = 2;
  localparam integer GCTL_N = 3;
  localparam integer GCTL_W_LSB = GCTL_N + HVF_N_W;
  localparam integer GCTL_SUM = GCTL_W_LSB + HVF_WIN_W;
  localparam integer GCTL_COUNT = GCTL_SUM + SUM_W;
  localparam integer GCTL_W = GCTL_COUNT + CNT_W;

  wire sum_g_valid_e13 = sum_g_valid;
  wire [GCTL_W-1:0] sum_g_ctl_e13 = {
    sum_g_count, sum_g_lsum, sum_g_w, sum_g_n, sum_g_token, sum_g_sblast, sum_g_sbfirst
  };
  wire [GRP_SON_W-1:0] sum_g_son_e13 = sum_g_son;
  wire [GRP_S1_W-1:0] sum_g_s1_e13 = sum_g_s1;
  wire [GRP_V_W-1:0] sum_g_v_e13 = sum_g_v;
  wire [GRP_M_W-1:0] sum_g_m_e13 = sum_g_m;
  wire [HVF_GAIN_W-1:0] sum_g_gain_e13 = sum_g_gain;

  // times the gain, and the variance sum times it once more
  wire [GSON_W-1:0] sum_gson_e16;
  wire [GS1_W-1:0] sum_gs1_e16;
  wire [GV_W-1:0] sum_gv_e16;
  wire [GGV_W-1:0] sum_ggv_e19;
  wire [HVF_GAIN_W-1:0] sum_gain_e16;

  hvf_mask_mul #(
      .A_W    (HVF_GAIN_W),
      .B_W    (GRP_SON_W),
      .PIECE_W(8)
  ) u_mul_son (
      .clk(clk),
      .a  (sum_g_gain_e13),
      .b  (sum_g_son_e13),
      .p  (sum_gson_e16)
  );

  hvf_mask_mul #(
      .A_W    (HVF_GAIN_W),
      .B_W    (GRP_S1_W),
      .PIECE_W(8)
  ) u_mul_s1 (
      .clk(clk),
      .a  (sum_g_gain_e13),
      .b  (sum_g_s1_e13),
      .p  (sum_gs1_e16)
  );

  hvf_mask_mul #(
      .A_W(HVF_GAIN_W),
      .B_W(GRP_V_W)
  ) u_mul_v (
      .clk(clk),
      .a  (sum_g_gain_e13),
      .b  (sum_g_v_e13),
      .p  (sum_gv_e16)
  );

  // the moment sum is signed, and a fourth piece holds its sign extension
  wire [GM_W-1:0] sum_gm_e16;

  hvf_mask_mul #(
      .A_W     (HVF_GAIN_W),
      .B_W     (GRP_M_W),
      .PIECE_W (GRP_M_W / 4 + 1),
      .SIGNED_B(1)
  ) u_mul_m (
      .clk(clk),
      .a  (sum_g_gain_e13),
      .b  (sum_g_m_e13),
      .p  (sum_gm_e16)
  );

  hvf_mask_delay #(
      .WIDTH (HVF_GAIN_W),
      .STAGES(MUL_LAT),
      .RESET (0)
  ) u_gain_e16 (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (sum_g_gain_e13),
      .q    (sum_gain_e16)
  );

  hvf_mask_mul #(
      .A_W(HVF_GAIN_W),
      .B_W(GV_W)
  ) u_mul_gv (
      .clk(clk),
      .a  (sum_gain_e16),
      .b  (sum_gv_e16),
      .p  (sum_ggv_e19)
  );

  wire [GSON_W-1:0] sum_gson_e19;
  wire [ GS1_W-1:0] sum_gs1_e19;
  wire [  GM_W-1:0] sum_gm_e19;
  wire              sum_g_valid_e19;
  wire [GCTL_W-1:0] sum_g_ctl_e19;

  hvf_mask_delay #(
      .WIDTH (GSON_W + GS1_W + GM_W),
      .STAGES(MUL_LAT),
      .RESET (0)
  ) u_g_e19 (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({sum_gson_e16, sum_gs1_e16, sum_gm_e16}),
      .q    ({sum_gson_e19, sum_gs1_e19, sum_gm_e19})
  );

  hvf_mask_delay #(
      .WIDTH (1),
      .STAGES(2 * MUL_LAT),
      .RESET (1)
  ) u_g_valid_e19 (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (sum_g_valid_e13),
      .q    (sum_g_valid_e19)
  );

  hvf_mask_delay #(
      .WIDTH (GCTL_W),
      .STAGES(2 * MUL_LAT),
      .RESET (0)
  ) u_g_ctl_e19 (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (sum_g_ctl_e13),
      .q    (sum_g_ctl_e19)
  );

  // subband sums
  wire [SB_SON_W-1:0] sum_sb_son_e22;
  wire [ SB_S1_W-1:0] sum_sb_s1_e22;
  wire [ HVF_Q_W-1:0] sum_sb_q_e22;
  wire [  SB_M_W-1:0] sum_sb_m_e22;
  wire                sum_sb_valid_e22;
  wire [  GCTL_W-1:0] sum_sb_ctl_e22;
  wire                sum_sbfirst_e19 = sum_g_ctl_e19[GCTL_SBFIRST];
  wire                sum_sblast_e19 = sum_g_ctl_e19[GCTL_SBLAST];

  hvf_mask_acc #(
      .WIDTH(SB_SON_W),
      .LO_W (SB_SON_W / 3),
      .MID_W(SB_SON_W / 3)
  ) u_acc_son (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sum_g_valid_e19),
      .in_first (sum_sbfirst_e19),
      .in_last  (sum_sblast_e19),
      .in_data  ({{(SB_SON_W - GSON_W) {1'b0}}, sum_gson_e19}),
      .out_valid(sum_sb_valid_e22),
      .out_data (sum_sb_son_e22)
  );

  // the other two accumulators run in step with the first
  /* verilator lint_off PINCONNECTEMPTY */
  hvf_mask_acc #(
      .WIDTH(SB_S1_W),
      .LO_W (SB_S1_W / 3),
      .MID_W(SB_S1_W / 3)
  ) u_acc_s1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sum_g_valid_e19),
      .in_first (sum_sbfirst_e19),
      .in_last  (sum_sblast_e19),
      .in_data  ({{(SB_S1_W - GS1_W) {1'b0}}, sum_gs1_e19}),
      .out_valid(),
      .out_data (sum_sb_s1_e22)
  );

  hvf_mask_acc #(
      .WIDTH(HVF_Q_W),
      .LO_W (HVF_Q_W / 3),
      .MID_W(HVF_Q_W / 3)
  ) u_acc_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sum_g_valid_e19),
      .in_first (sum_sbfirst_e19),
      .in_last  (sum_sblast_e19),
      .in_data  ({{(HVF_Q_W - GGV_W) {1'b0}}, sum_ggv_e19}),
      .out_valid(),
      .out_data (sum_sb_q_e22)
  );

  hvf_mask_acc #(
      .WIDTH(SB_M_W),
      .LO_W (SB_M_W / 3),
      .MID_W(SB_M_W / 3)
  ) u_acc_m (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sum_g_valid_e19),
      .in_first (sum_sbfirst_e19),
      .in_last  (sum_sblast_e19),
      .in_data  ({{(SB_M_W - GM_W) {sum_gm_e19[GM_W-1]}}, sum_gm_e19}),
      .out_valid(),
      .out_data (sum_sb_m_e22)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  hvf_mask_delay #(
      .WIDTH (GCTL_W),
      .STAGES(3),
      .RESET (0)
  ) u_sb_ctl_e22 (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (sum_g_ctl_e19),
      .q    (sum_sb_ctl_e22)
  );

  // P: the edge-term group sums times the gain twice, four cycles behind Q
  localparam integer VH_LAG = 4;
  wire [HVF_GAIN_W-1:0] sum_gain_e17;
  wire [HVF_GAIN_W-1:0] sum_gain_e20;
  wire [GVH_W-1:0] sum_gvh_e20;
  wire [GGVH_W-1:0] sum_ggvh_e23;

  hvf_mask_delay #(
      .WIDTH (HVF_GAIN_W),
      .STAGES(VH_LAG),
      .RESET (0)
  ) u_gain_e17 (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (sum_g_gain_e13),
      .q    (sum_gain_e17)
  );

  hvf_mask_mul #(
      .A_W(HVF_GAIN_W),
      .B_W(GRP_VH_W)
  ) u_mul_vh (
      .clk(clk),
      .a  (sum_gain_e17),
      .b  (sum_g_vh),
      .p  (sum_gvh_e20)
  );

  hvf_mask_delay #(
      .WIDTH (HVF_GAIN_W),
      .STAGES(MUL_LAT),
      .RESET (0)
  ) u_gain_e20 (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (sum_gain_e17),
      .q    (sum_gain_e20)
  );

  hvf_mask_mul #(
      .A_W    (HVF_GAIN_W),
      .B_W    (GVH_W),
      .PIECE_W(GVH_PIECE_W)
  ) u_mul_gvh (
      .clk(clk),
      .a  (sum_gain_e20),
      .b  (sum_gvh_e20),
      .p  (sum_ggvh_e23)
  );

  wire sum_g_valid_e23;
  wire [1:0] sum_g_ends_e23;
  wire [HVF_P_W-1:0] sum_sb_p_e26;

  hvf_mask_delay #(
      .WIDTH (1),
      .STAGES(VH_LAG),
      .RESET (1)
  ) u_g_valid_e23 (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (sum_g_valid_e19),
      .q    (sum_g_valid_e23)
  );

  hvf_mask_delay #(
      .WIDTH (2),
      .STAGES(VH_LAG),
      .RESET (0)
  ) u_g_ends_e23 (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({sum_sblast_e19, sum_sbfirst_e19}),
      .q    (sum_g_ends_e23)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  hvf_mask_acc #(
      .WIDTH(HVF_P_W),
      .LO_W (HVF_P_W / 3),
      .MID_W(HVF_P_W / 3)
  ) u_acc_p (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sum_g_valid_e23),
      .in_first (sum_g_ends_e23[0]),
      .in_last  (sum_g_ends_e23[1]),
      .in_data  ({{(HVF_P_W - GGVH_W) {1'b0}}, sum_ggvh_e23}),
      .out_valid(),
      .out_data (sum_sb_p_e26)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  reg [HVF_P_W-1:0] sum_p_e27;

  always @(posedge clk) begin
    sum_p_e27 <= sum_sb_p_e26;
  end

  // F = N * sum(g S_on) - 256 * W * sum(g S_1)
  wire [NA_W-1:0] sum_na_e25;
  wire [WB_W-1:0] sum_wb_e25;

  hvf_mask_mul #(
      .A_W(HVF_N_W),
      .B_W(SB_SON_W)
  ) u_mul_n (
      .clk(clk),
      .a  (sum_sb_ctl_e22[GCTL_N+:HVF_N_W]),
      .b  (sum_sb_son_e22),
      .p  (sum_na_e25)
  );

  hvf_mask_mul #(
      .A_W(HVF_WIN_W),
      .B_W(SB_S1_W)
  ) u_mul_w (
      .clk(clk),
      .a  (sum_sb_ctl_e22[GCTL_W_LSB+:HVF_WIN_W]),
      .b  (sum_sb_s1_e22),
      .p  (sum_wb_e25)
  );

  // T = N * sum(g M)
  wire [HVF_T_W-1:0] sum_t_e25;

  hvf_mask_mul #(
      .A_W     (HVF_N_W),
      .B_W     (SB_M_W),
      .PIECE_W (SB_M_W / 4 + 1),
      .SIGNED_B(1)
  ) u_mul_t (
      .clk(clk),
      .a  (sum_sb_ctl_e22[GCTL_N+:HVF_N_W]),
      .b  (sum_sb_m_e22),
      .p  (sum_t_e25)
  );

  wire               sum_valid_e25;
  wire [HVF_Q_W-1:0] sum_q_e25;
  wire [ GCTL_W-1:0] sum_ctl_e25;

  hvf_mask_delay #(
      .WIDTH (1),
      .STAGES(MUL_LAT),
      .RESET (1)
  ) u_valid_e25 (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (sum_sb_valid_e22),
      .q    (sum_valid_e25)
  );

  hvf_mask_delay #(
      .WIDTH (HVF_Q_W + GCTL_W),
      .STAGES(MUL_LAT),
      .RESET (0)
  ) u_q_e25 (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({sum_sb_q_e22, sum_sb_ctl_e22}),
      .q    ({sum_q_e25, sum_ctl_e25})
  );

  wire [DIFF_W-1:0] sum_na_ext = {{(DIFF_W - NA_W) {1'b0}}, sum_na_e25};
  wire [DIFF_W-1:0] sum_wb_ext = {{(DIFF_W - WB_SCALED_W) {1'b0}}, sum_wb_e25, {HVF_DFRAC_W{1'b0}}};
  wire [DIFF_LO_W:0] sum_diff_lo = {1'b0, sum_na_ext[DIFF_LO_W-1:0]} -
      {1'b0, sum_wb_ext[DIFF_LO_W-1:0]};
  reg [DIFF_LO_W-1:0] sum_diff_lo_e26;
  reg sum_borrow_e26;
  reg [DIFF_HI_W-1:0] sum_na_hi_e26;
  reg [DIFF_HI_W-1:0] sum_wb_hi_e26;
  reg sum_valid_e26;
  reg [HVF_Q_W-1:0] sum_q_e26;
  reg [GCTL_W-1:0] sum_ctl_e26;
  reg sum_valid_e27;
  reg [HVF_F_W-1:0] sum_f_e27;
  reg [HVF_Q_W-1:0] sum_q_e27;
  reg [GCTL_W-1:0] sum_ctl_e27;
  reg [HVF_T_W-1:0] sum_t_e26;
  reg [HVF_T_W-1:0] sum_t_e27;

  // the difference fits F_W bits, the top bits are its sign extension
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DIFF_W-1:0] sum_diff_e26 = {
    sum_na_hi_e26 - sum_wb_hi_e26 - {{(DIFF_HI_W - 1) {1'b0}}, sum_borrow_e26}, sum_diff_lo_e26
  };
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_e26 <= 1'b0;
      sum_valid_e27 <= 1'b0;
    end else begin
      sum_valid_e26 <= sum_valid_e25;
      sum_valid_e27 <= sum_valid_e26;
    end
  end

  always @(posedge clk) begin
    sum_diff_lo_e26 <= sum_diff_lo[DIFF_LO_W-1:0];
    sum_borrow_e26  <= sum_diff_lo[DIFF_LO_W];
    sum_na_hi_e26   <= sum_na_ext[DIFF_W-1:DIFF_LO_W];
    sum_wb_hi_e26   <= sum_wb_ext[DIFF_W-1:DIFF_LO_W];
    sum_q_e26       <= sum_q_e25;
    sum_ctl_e26     <= sum_ctl_e25;
    sum_f_e27       <= sum_diff_e26[HVF_F_W-1:0];
    sum_q_e27       <= sum_q_e26;
    sum_ctl_e27     <= sum_ctl_e26;
    sum_t_e26       <= sum_t_e25;
    sum_t_e27       <= sum_t_e26;
  end

  assign sum_res_valid = sum_valid_e27;
  assign sum_res_token = sum_ctl_e27[GCTL_TOKEN];
  assign sum_res_f     = sum_f_e27;
  assign sum_res_q     = sum_q_e27;
  assign sum_res_p     = sum_p_e27;
  assign sum_res_t     = sum_t_e27;
  assign sum_res_sum   = sum_ctl_e27[GCTL_SUM+:SUM_W];
  assign sum_res_count = sum_ctl_e27[GCTL_COUNT+:CNT_W];


endmodule
