module hvf_log_arrival #(
    parameter integer MAG_W = 63
) (
    clk,
    rst_n,
    in_valid,
    in_timed,
    in_f,
    in_t,
    in_q,
    in_p,
    in_w,
    in_lf,
    in_ln,
    in_ln_less,
    in_lu,
    out_valid,
    out_tau,
    out_twm,
    out_twe,
    out_terr
);

  // shared include files, not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // fields of the input register
  input wire in_valid;
  input wire in_timed;
  input wire [MAG_W-1:0] in_f;
  input wire [HVF_T_W-1:0] in_t;
  input wire [HVF_Q_W-1:0] in_q;
  input wire [HVF_P_W-1:0] in_p;
  input wire [HVF_WIN_W-1:0] in_w;

  // logarithms with 20 fraction bits, log2 U four cycles after the others
  input wire [HVF_Y_W-1:0] in_lf;
  input wire [HVF_Y_W-1:0] in_ln;
  input wire [HVF_Y_W-1:0] in_ln_less;
  input wire [HVF_Y_W-1:0] in_lu;

  // arrival, its weight and its error
  output wire out_valid;
  output wire [HVF_TAU_W-1:0] out_tau;
  output wire [HVF_WM_W-1:0] out_twm;
  output wire [HVF_WE_W-1:0] out_twe;
  output wire [HVF_RES_W-1:0] out_terr;

  localparam integer LOG_W = 34;
  localparam integer FRAC_W = HVF_Y_FRAC;
  localparam integer ARG_W = HVF_LOG_FRAC + 12;
  localparam integer WSQ_W = 2 * HVF_WIN_W;
  localparam [LOG_W-1:0] LOG_ONE = 1 << FRAC_W;
  // log2 6 in units of 2^-20
  localparam [LOG_W-1:0] LOG_SIX = 2710530;
  localparam [LOG_W-1:0] ROUND_ARG = 1 << (FRAC_W - HVF_LOG_FRAC - 1);
  localparam [LOG_W-1:0] ROUND_ROOT = 1 << (FRAC_W - HVF_LOG_FRAC);
  localparam signed [ARG_W-1:0] ARG_FLOOR = {1'b1, {(ARG_W - 1) {1'b0}}};

  // 1 + 2^-d with SUM_FRAC fraction bits
  localparam integer SUM_FRAC = 40;
  localparam integer SUM_W = SUM_FRAC + 2;
  localparam integer TAIL_SHIFT_W = HVF_WE_W + 1;
  localparam [SUM_W-1:0] SUM_ONE = {2'b01, {SUM_FRAC{1'b0}}};
  localparam [LOG_W-1:0] SUM_LOG = {SUM_FRAC[LOG_W-FRAC_W-1:0], {FRAC_W{1'b0}}};

  // U_T = 2^15 W Q - 3 P from 16-bit slices of Q and P
  localparam integer SLICE_W = 16;
  localparam integer Q_SLICES = (HVF_Q_W + SLICE_W - 1) / SLICE_W;
  localparam integer P_SLICES = (HVF_P_W + SLICE_W - 1) / SLICE_W;
  localparam integer SLICES = (Q_SLICES > P_SLICES) ? Q_SLICES : P_SLICES;
  localparam integer PAD_W = SLICES * SLICE_W;
  localparam integer WQ_W = HVF_WIN_W + SLICE_W;
  localparam integer TP_W = SLICE_W + 2;
  localparam integer TERM_W = WQ_W + 15 + 1;

  // the error is m 2^(e - 1) in units of 2^-16, with one bit kept for rounding
  localparam integer ERR_WIDE_W = HVF_RES_W + 1;
  localparam integer ERR_SHIFT_W = HVF_WE_W + 1;
  localparam integer ERR_TOP_INT = ERR_WIDE_W - HVF_WM_W;
  localparam signed [ERR_SHIFT_W-1:0] ERR_TOP = ERR_TOP_INT[ERR_SHIFT_W-1:0];
  localparam [HVF_RES_W-1:0] ERR_MAX = {HVF_RES_W{1'b1}};

  // stages after the input register
  localparam integer RESULT_STAGE = 25;
  localparam integer TZERO_STAGE = 10;
  localparam integer PART_AB_DELAY = 2;
  localparam integer PART_W_DELAY = 5;
  localparam integer PRE_DELAY = 8;
  localparam integer DIV_STAGE = 13;
  localparam integer TAU_DELAY = RESULT_STAGE - DIV_STAGE - 1;

  // valid and the subbands that carry an arrival
  reg [RESULT_STAGE-1:0] arr_valid_d;
  reg [RESULT_STAGE-1:0] arr_timed_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_valid_d <= {RESULT_STAGE{1'b0}};
    end else begin
      arr_valid_d <= {arr_valid_d[RESULT_STAGE-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    arr_timed_d <= {arr_timed_d[RESULT_STAGE-2:0], in_timed};
  end

  // magnitude of T, F and W^2 - 1
  wire arr_t_neg = in_t[HVF_T_W-1];
  wire [HVF_T_W-1:0] arr_t_mag = (in_t ^ {HVF_T_W{arr_t_neg}}) +
      {{(HVF_T_W - 1) {1'b0}}, arr_t_neg};

  reg [HVF_T_W-1:0] arr_t_mag_s1;
  reg arr_t_neg_s1;
  reg [MAG_W-1:0] arr_f_s1;
  reg [WSQ_W-1:0] arr_wsq_less_s1;
  reg [TZERO_STAGE-1:0] arr_tzero_d;

  always @(posedge clk) begin
    arr_t_mag_s1    <= arr_t_mag;
    arr_t_neg_s1    <= arr_t_neg;
    arr_f_s1        <= in_f;
    arr_wsq_less_s1 <= in_w * in_w - {{(WSQ_W - 1) {1'b0}}, 1'b1};
    arr_tzero_d     <= {arr_tzero_d[TZERO_STAGE-2:0], ~|in_t};
  end

  // U_T, each slice term 2^15 W Q_i - 3 P_i, signed
  wire [PAD_W-1:0] arr_q_pad = {{(PAD_W - HVF_Q_W) {1'b0}}, in_q};
  wire [PAD_W-1:0] arr_p_pad = {{(PAD_W - HVF_P_W) {1'b0}}, in_p};

  reg [SLICES*WQ_W-1:0] arr_wq;
  reg [SLICES*TP_W-1:0] arr_tp;
  integer product_slice;

  always @(*) begin
    for (product_slice = 0; product_slice < SLICES; product_slice = product_slice + 1) begin
      arr_wq[product_slice*WQ_W+:WQ_W] = in_w * arr_q_pad[product_slice*SLICE_W+:SLICE_W];
      arr_tp[product_slice*TP_W+:TP_W] =
          {2'b00, arr_p_pad[product_slice*SLICE_W+:SLICE_W]} +
          {1'b0, arr_p_pad[product_slice*SLICE_W+:SLICE_W], 1'b0};
    end
  end

  reg [SLICES*WQ_W-1:0] arr_wq_s1;
  reg [SLICES*TP_W-1:0] arr_tp_s1;
  reg [SLICES*TERM_W-1:0] arr_term;
  integer term_slice;

  always @(*) begin
    for (term_slice = 0; term_slice < SLICES; term_slice = term_slice + 1) begin
      arr_term[term_slice*TERM_W+:TERM_W] =
          ({1'b0, arr_wq_s1[term_slice*WQ_W+:WQ_W], 15'd0}) -
          {{(TERM_W - TP_W) {1'b0}}, arr_tp_s1[term_slice*TP_W+:TP_W]};
    end
  end

  reg [SLICES*TERM_W-1:0] arr_term_s2;
  wire [HVF_UT_W-1:0] arr_ut_s4;

  always @(posedge clk) begin
    arr_wq_s1   <= arr_wq;
    arr_tp_s1   <= arr_tp;
    arr_term_s2 <= arr_term;
  end

  hvf_log_slice_sum #(
      .SLICES (SLICES),
      .SLICE_W(SLICE_W),
      .TERM_W (TERM_W),
      .SUM_W  (HVF_UT_W)
  ) u_ut_sum (
      .clk     (clk),
      .in_terms(arr_term_s2),
      .out_sum (arr_ut_s4)
  );

  // logarithms of |T|, W^2 - 1 and U_T
  wire [HVF_Y_W-1:0] arr_lt_core;
  wire [HVF_Y_W-1:0] arr_lw_core;
  wire [HVF_Y_W-1:0] arr_lut_core;

  /* verilator lint_off PINCONNECTEMPTY */
  hvf_log2 #(
      .IN_W(HVF_T_W)
  ) u_log2_t (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (arr_valid_d[0]),
      .in_data  (arr_t_mag_s1),
      .out_valid(),
      .out_data (),
      .out_fine (arr_lt_core)
  );

  hvf_log2 #(
      .IN_W(WSQ_W)
  ) u_log2_window (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (arr_valid_d[0]),
      .in_data  (arr_wsq_less_s1),
      .out_valid(),
      .out_data (),
      .out_fine (arr_lw_core)
  );

  hvf_log2 #(
      .IN_W(HVF_UT_W)
  ) u_log2_ut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (arr_valid_d[3]),
      .in_data  (arr_ut_s4),
      .out_valid(),
      .out_data (),
      .out_fine (arr_lut_core)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire signed [LOG_W-1:0] arr_lf = {{(LOG_W - HVF_Y_W) {1'b0}}, in_lf};
  wire signed [LOG_W-1:0] arr_ln = {{(LOG_W - HVF_Y_W) {1'b0}}, in_ln};
  wire signed [LOG_W-1:0] arr_ln_less = {{(LOG_W - HVF_Y_W) {1'b0}}, in_ln_less};
  wire signed [LOG_W-1:0] arr_lu = {{(LOG_W - HVF_Y_W) {1'b0}}, in_lu};
  wire signed [LOG_W-1:0] arr_lt = {{(LOG_W - HVF_Y_W) {1'b0}}, arr_lt_core};
  wire signed [LOG_W-1:0] arr_lw = {{(LOG_W - HVF_Y_W) {1'b0}}, arr_lw_core};
  wire signed [LOG_W-1:0] arr_lut = {{(LOG_W - HVF_Y_W) {1'b0}}, arr_lut_core};

  // partial sums: log2 (N - 1) F^2, log2 N (W^2 - 1) / 6 and log2 T^2 / (2 F^2)
  reg [LOG_W-1:0] arr_lf_s6;
  reg [LOG_W-1:0] arr_ln_s6;
  reg [LOG_W-1:0] arr_part_w_s6;
  reg [LOG_W-1:0] arr_part_a_s7;
  reg [LOG_W-1:0] arr_part_b_s7;
  reg [PART_AB_DELAY*LOG_W-1:0] arr_part_a_d;
  reg [PART_AB_DELAY*LOG_W-1:0] arr_part_b_d;
  reg [PART_W_DELAY*LOG_W-1:0] arr_part_w_d;

  always @(posedge clk) begin
    arr_lf_s6     <= arr_lf;
    arr_ln_s6     <= arr_ln;
    arr_part_w_s6 <= arr_ln_less + (arr_lf <<< 1);
    arr_part_a_s7 <= arr_ln_s6 + arr_lw - LOG_SIX;
    arr_part_b_s7 <= (arr_lt <<< 1) - (arr_lf_s6 <<< 1) - LOG_ONE;
    arr_part_a_d  <= {arr_part_a_d[(PART_AB_DELAY-1)*LOG_W-1:0], arr_part_a_s7};
    arr_part_b_d  <= {arr_part_b_d[(PART_AB_DELAY-1)*LOG_W-1:0], arr_part_b_s7};
    arr_part_w_d  <= {arr_part_w_d[(PART_W_DELAY-1)*LOG_W-1:0], arr_part_w_s6};
  end

  // log2 A and log2 B
  wire signed [LOG_W-1:0] arr_part_a = arr_part_a_d[(PART_AB_DELAY-1)*LOG_W+:LOG_W];
  wire signed [LOG_W-1:0] arr_part_b = arr_part_b_d[(PART_AB_DELAY-1)*LOG_W+:LOG_W];

  reg signed  [LOG_W-1:0] arr_la_s10;
  reg signed  [LOG_W-1:0] arr_lb_s10;

  always @(posedge clk) begin
    arr_la_s10 <= arr_part_a + arr_lut;
    arr_lb_s10 <= arr_part_b + arr_lu;
  end

  // larger term and the distance to the other, 16 fraction bits and not above 0
  wire signed [LOG_W-1:0] arr_a_less_b = arr_la_s10 - arr_lb_s10;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [LOG_W-1:0] arr_b_less_a_round = arr_lb_s10 - arr_la_s10 + ROUND_ARG;
  wire signed [LOG_W-1:0] arr_a_less_b_round = arr_la_s10 - arr_lb_s10 + ROUND_ARG;
  /* verilator lint_on UNUSEDSIGNAL */
  wire arr_a_larger = ~arr_a_less_b[LOG_W-1] | arr_tzero_d[TZERO_STAGE-1];

  reg signed [LOG_W-1:0] arr_lmax_s11;
  reg signed [ARG_W-1:0] arr_distance_s11;

  always @(posedge clk) begin
    arr_lmax_s11 <= arr_a_larger ? arr_la_s10 : arr_lb_s10;
    if (arr_tzero_d[TZERO_STAGE-1]) begin
      arr_distance_s11 <= ARG_FLOOR;
    end else if (arr_a_larger) begin
      arr_distance_s11 <= arr_b_less_a_round[FRAC_W-HVF_LOG_FRAC+:ARG_W];
    end else begin
      arr_distance_s11 <= arr_a_less_b_round[FRAC_W-HVF_LOG_FRAC+:ARG_W];
    end
  end

  // log2 w = log2 (N - 1) F^2 - max - log2 (1 + 2^-d), the last as log2 of 2^40 (1 + 2^-d) less 40
  wire signed [LOG_W-1:0] arr_part_w = arr_part_w_d[(PART_W_DELAY-1)*LOG_W+:LOG_W];

  reg [LOG_W-1:0] arr_pre_s12;
  reg [PRE_DELAY*LOG_W-1:0] arr_pre_d;

  always @(posedge clk) begin
    arr_pre_s12 <= arr_part_w - arr_lmax_s11 + SUM_LOG;
    arr_pre_d   <= {arr_pre_d[(PRE_DELAY-1)*LOG_W-1:0], arr_pre_s12};
  end

  wire [HVF_WM_W-1:0] arr_tail_mant;
  wire [HVF_WE_W-1:0] arr_tail_exp;

  /* verilator lint_off PINCONNECTEMPTY */
  hvf_exp2 #(
      .IN_W (ARG_W),
      .EXP_W(HVF_WE_W)
  ) u_exp2_tail (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (arr_valid_d[10]),
      .in_data  (arr_distance_s11),
      .out_valid(),
      .out_mant (arr_tail_mant),
      .out_exp  (arr_tail_exp)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // the exponent is never above 0, and the term leaves the sum below 2^-40
  wire [TAIL_SHIFT_W-1:0] arr_tail_shift = {TAIL_SHIFT_W{1'b0}} -
      {arr_tail_exp[HVF_WE_W-1], arr_tail_exp};
  wire [SUM_W-2:0] arr_tail_wide = {arr_tail_mant, {(SUM_W - 1 - HVF_WM_W) {1'b0}}};

  reg [SUM_W-1:0] arr_sum_s15;

  always @(posedge clk) begin
    arr_sum_s15 <= SUM_ONE + {1'b0, arr_tail_wide >> arr_tail_shift};
  end

  wire [HVF_Y_W-1:0] arr_lsum_core;

  /* verilator lint_off PINCONNECTEMPTY */
  hvf_log2 #(
      .IN_W(SUM_W)
  ) u_log2_sum (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (arr_valid_d[14]),
      .in_data  (arr_sum_s15),
      .out_valid(),
      .out_data (),
      .out_fine (arr_lsum_core)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // exponents of the weight and of the error, rounded to 16 fraction bits
  wire signed [LOG_W-1:0] arr_lsum = {{(LOG_W - HVF_Y_W) {1'b0}}, arr_lsum_core};
  wire signed [LOG_W-1:0] arr_pre = arr_pre_d[(PRE_DELAY-1)*LOG_W+:LOG_W];
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [LOG_W-1:0] arr_weight_sum = arr_pre - arr_lsum + ROUND_ARG;
  wire signed [LOG_W-1:0] arr_root_sum = arr_lsum - arr_pre + ROUND_ROOT;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed  [ARG_W-1:0] arr_weight_arg_s21;
  reg signed  [ARG_W-1:0] arr_root_arg_s21;

  always @(posedge clk) begin
    arr_weight_arg_s21 <= arr_weight_sum[FRAC_W-HVF_LOG_FRAC+:ARG_W];
    arr_root_arg_s21   <= arr_root_sum[FRAC_W-HVF_LOG_FRAC+1+:ARG_W];
  end

  // weight and error
  wire [HVF_WM_W-1:0] arr_weight_mant;
  wire [HVF_WE_W-1:0] arr_weight_exp;
  wire [HVF_WM_W-1:0] arr_root_mant;
  wire [HVF_WE_W-1:0] arr_root_exp;

  /* verilator lint_off PINCONNECTEMPTY */
  hvf_exp2 #(
      .IN_W (ARG_W),
      .EXP_W(HVF_WE_W)
  ) u_exp2_weight (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (arr_valid_d[20]),
      .in_data  (arr_weight_arg_s21),
      .out_valid(),
      .out_mant (arr_weight_mant),
      .out_exp  (arr_weight_exp)
  );

  hvf_exp2 #(
      .IN_W (ARG_W),
      .EXP_W(HVF_WE_W)
  ) u_exp2_root (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (arr_valid_d[20]),
      .in_data  (arr_root_arg_s21),
      .out_valid(),
      .out_mant (arr_root_mant),
      .out_exp  (arr_root_exp)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // error to 16 fraction bits, rounded and saturating
  wire signed [ERR_SHIFT_W-1:0] arr_err_shift = ERR_TOP - {arr_root_exp[HVF_WE_W-1], arr_root_exp};
  wire [ERR_WIDE_W-1:0] arr_err_wide = {arr_root_mant, {(ERR_WIDE_W - HVF_WM_W) {1'b0}}};
  wire [ERR_WIDE_W-1:0] arr_err_aligned = arr_err_wide >> arr_err_shift;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ERR_WIDE_W-1:0] arr_err_rounded = arr_err_aligned + {{(ERR_WIDE_W - 1) {1'b0}}, 1'b1};
  /* verilator lint_on UNUSEDSIGNAL */

  // tau waits for the weight
  reg [TAU_DELAY*HVF_TAU_W-1:0] arr_tau_d;
  wire [HVF_TAU_W-1:0] arr_tau_div;

  hvf_log_div #(
      .NUM_W(HVF_T_W),
      .DEN_W(MAG_W)
  ) u_div (
      .clk    (clk),
      .in_num (arr_t_mag_s1),
      .in_neg (arr_t_neg_s1),
      .in_den (arr_f_s1),
      .out_tau(arr_tau_div)
  );

  always @(posedge clk) begin
    arr_tau_d <= {arr_tau_d[(TAU_DELAY-1)*HVF_TAU_W-1:0], arr_tau_div};
  end

  wire [HVF_TAU_W-1:0] arr_tau = arr_tau_d[(TAU_DELAY-1)*HVF_TAU_W+:HVF_TAU_W];
  wire arr_timed = arr_timed_d[RESULT_STAGE-2];

  reg [HVF_TAU_W-1:0] arr_tau_s25;
  reg [HVF_WM_W-1:0] arr_twm_s25;
  reg [HVF_WE_W-1:0] arr_twe_s25;
  reg [HVF_RES_W-1:0] arr_terr_s25;

  always @(posedge clk) begin
    if (!arr_timed) begin
      arr_tau_s25  <= {HVF_TAU_W{1'b0}};
      arr_twm_s25  <= {HVF_WM_W{1'b0}};
      arr_twe_s25  <= {HVF_WE_W{1'b0}};
      arr_terr_s25 <= {HVF_RES_W{1'b0}};
    end else begin
      arr_tau_s25  <= arr_tau;
      arr_twm_s25  <= arr_weight_mant;
      arr_twe_s25  <= arr_weight_exp;
      arr_terr_s25 <= arr_err_shift < 0 ? ERR_MAX : arr_err_rounded[ERR_WIDE_W-1:1];
    end
  end

  assign out_valid = arr_valid_d[RESULT_STAGE-1];
  assign out_tau   = arr_tau_s25;
  assign out_twm   = arr_twm_s25;
  assign out_twe   = arr_twe_s25;
  assign out_terr  = arr_terr_s25;

endmodule
