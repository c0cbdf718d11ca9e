module hvf_fit_dm_moments (
    clk,
    rst_n,
    clear,
    in_valid,
    in_used,
    in_wm,
    in_we,
    in_ref,
    in_tau,
    in_tail,
    weight_max,
    centre_ref,
    centre_tau,
    coef_alpha,
    coef_beta,
    busy,
    sum_w,
    sum_wr,
    sum_wr2,
    sum_wt,
    sum_wrt,
    sum_wt2
);

  // shared include files, not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // formats: dr 20 fraction bits, dr^2 40, residual 24, dr times the
  // residual 32, residual squared 36
  localparam integer WEIGHT_W = 32;
  localparam integer WEIGHT_GUARD = WEIGHT_W - HVF_WM_W;
  localparam integer DR_W = HVF_CONST_W + 1;
  localparam integer DT_W = HVF_TAU_W + 1;
  localparam integer ALPHA_W = 40;
  localparam integer BETA_W = 48;
  localparam integer SHIFT_W = DR_W + BETA_W - 23;
  localparam integer R_W = 36;
  localparam integer BR_W = BETA_W + DR_W;
  localparam integer DR2_W = 2 * DR_W;
  localparam integer DRT_W = DR_W + R_W - 12;
  localparam integer TT_W = 2 * R_W - 12;
  localparam integer WS_W = WEIGHT_W + 1;
  localparam integer SUM_W = 104;
  localparam integer LATENCY = 8;
  localparam integer GAP_LIMIT_INT = WEIGHT_W - 1;
  localparam [HVF_WE_W-1:0] GAP_LIMIT = GAP_LIMIT_INT[HVF_WE_W-1:0];
  localparam [SHIFT_W-1:0] R_MAX = {{(SHIFT_W - R_W + 1) {1'b0}}, {(R_W - 1) {1'b1}}};
  localparam [SHIFT_W-1:0] R_MIN = ~R_MAX + 1'b1;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire in_valid;
  input wire in_used;
  input wire [HVF_WM_W-1:0] in_wm;
  input wire [HVF_WE_W-1:0] in_we;
  input wire [HVF_CONST_W-1:0] in_ref;
  input wire [HVF_TAU_W-1:0] in_tau;
  input wire [HVF_WIN_W-1:0] in_tail;
  input wire [HVF_WE_W-1:0] weight_max;
  input wire [DR_W-1:0] centre_ref;
  input wire [DT_W-1:0] centre_tau;
  input wire [ALPHA_W-1:0] coef_alpha;
  input wire [BETA_W-1:0] coef_beta;
  output wire busy;
  output wire [SUM_W-1:0] sum_w;
  output wire [SUM_W-1:0] sum_wr;
  output wire [SUM_W-1:0] sum_wr2;
  output wire [SUM_W-1:0] sum_wt;
  output wire [SUM_W-1:0] sum_wrt;
  output wire [SUM_W-1:0] sum_wt2;

  integer stage;

  // weight aligned to the largest arrival exponent of the job
  wire signed [HVF_WE_W:0] dmm_gap = $signed(
      {weight_max[HVF_WE_W-1], weight_max}
  ) - $signed(
      {in_we[HVF_WE_W-1], in_we}
  );
  wire dmm_gap_far = (dmm_gap[HVF_WE_W-1:0] > GAP_LIMIT) | dmm_gap[HVF_WE_W];
  wire [WEIGHT_W-1:0] dmm_weight_full = {in_wm, {WEIGHT_GUARD{1'b0}}};
  wire [WEIGHT_W-1:0] dmm_weight = (~in_used | dmm_gap_far) ? {WEIGHT_W{1'b0}} :
      dmm_weight_full >> dmm_gap[4:0];

  // centring, the arrival moved by half the subband's tail
  wire signed [DT_W-1:0] dmm_half_tail = {{(DT_W - HVF_WIN_W - 15) {1'b0}}, in_tail, 15'd0};
  wire signed [DR_W-1:0] dmm_dr = $signed({1'b0, in_ref}) - $signed(centre_ref);
  wire signed [DT_W-1:0] dmm_tau = {in_tau[HVF_TAU_W-1], in_tau};
  wire signed [DT_W-1:0] dmm_dt = dmm_tau + dmm_half_tail - $signed(centre_tau);

  // delay lines, index by stage
  reg dmm_valid[1:LATENCY];
  reg [WEIGHT_W-1:0] dmm_weight_d[1:7];
  reg signed [DR_W-1:0] dmm_dr_d[1:6];
  reg signed [DT_W-1:0] dmm_dt_d[1:3];
  reg signed [R_W-1:0] dmm_r_d[4:6];
  reg [WEIGHT_W-1:0] dmm_term_w_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= LATENCY; stage = stage + 1) begin
        dmm_valid[stage] <= 1'b0;
      end
    end else begin
      dmm_valid[1] <= in_valid;
      for (stage = 2; stage <= LATENCY; stage = stage + 1) begin
        dmm_valid[stage] <= dmm_valid[stage-1];
      end
    end
  end

  // residual about the current line, r = dt - alpha - beta dr, held to 2^11 rows
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [BR_W-1:0] dmm_br_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [SHIFT_W-1:0] dmm_dt_ext = {
    {(SHIFT_W - DT_W - 8) {dmm_dt_d[3][DT_W-1]}}, dmm_dt_d[3], 8'd0
  };
  wire signed [SHIFT_W-1:0] dmm_alpha_ext = {
    {(SHIFT_W - ALPHA_W) {coef_alpha[ALPHA_W-1]}}, coef_alpha
  };
  wire signed [SHIFT_W-1:0] dmm_br_ext = {
    {(SHIFT_W - BR_W + 24) {dmm_br_prod[BR_W-1]}}, dmm_br_prod[BR_W-1:24]
  };
  wire signed [SHIFT_W-1:0] dmm_rsum = dmm_dt_ext - dmm_alpha_ext - dmm_br_ext;
  wire dmm_r_high = (dmm_rsum > $signed(R_MAX));
  wire dmm_r_low = (dmm_rsum < $signed(R_MIN));
  wire signed [R_W-1:0] dmm_r = dmm_r_high ? {1'b0, {(R_W - 1) {1'b1}}} :
      (dmm_r_low ? {1'b1, {(R_W - 2) {1'b0}}, 1'b1} : dmm_rsum[R_W-1:0]);

  hvf_fit_mul #(
      .A_W(BETA_W),
      .B_W(DR_W)
  ) u_mul_br (
      .clk         (clk),
      .multiplicand(coef_beta),
      .multiplier  (dmm_dr_d[1]),
      .result      (dmm_br_prod)
  );

  // squares and products, low bits truncated
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DR2_W-1:0] dmm_dr2;
  wire signed [DR_W+R_W-1:0] dmm_drt_prod;
  wire signed [2*R_W-1:0] dmm_tt_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [DRT_W-1:0] dmm_drt = dmm_drt_prod[DR_W+R_W-1:12];
  wire signed [TT_W-1:0] dmm_tt = dmm_tt_prod[2*R_W-1:12];

  hvf_fit_mul #(
      .A_W(DR_W),
      .B_W(DR_W)
  ) u_mul_dr2 (
      .clk         (clk),
      .multiplicand(dmm_dr_d[4]),
      .multiplier  (dmm_dr_d[4]),
      .result      (dmm_dr2)
  );

  hvf_fit_mul #(
      .A_W(R_W),
      .B_W(DR_W)
  ) u_mul_drt (
      .clk         (clk),
      .multiplicand(dmm_r_d[4]),
      .multiplier  (dmm_dr_d[4]),
      .result      (dmm_drt_prod)
  );

  hvf_fit_mul #(
      .A_W(R_W),
      .B_W(R_W)
  ) u_mul_tt (
      .clk         (clk),
      .multiplicand(dmm_r_d[4]),
      .multiplier  (dmm_r_d[4]),
      .result      (dmm_tt_prod)
  );

  // weighted terms
  wire signed [WS_W-1:0] dmm_ws = {1'b0, dmm_weight_d[6]};
  wire signed [WS_W+DR_W-1:0] dmm_term_r;
  wire signed [WS_W+DR2_W-1:0] dmm_term_r2;
  wire signed [WS_W+R_W-1:0] dmm_term_t;
  wire signed [WS_W+DRT_W-1:0] dmm_term_rt;
  wire signed [WS_W+TT_W-1:0] dmm_term_t2;

  hvf_fit_mul #(
      .A_W(WS_W),
      .B_W(DR_W)
  ) u_mul_wr (
      .clk         (clk),
      .multiplicand(dmm_ws),
      .multiplier  (dmm_dr_d[6]),
      .result      (dmm_term_r)
  );

  hvf_fit_mul #(
      .A_W(WS_W),
      .B_W(DR2_W)
  ) u_mul_wr2 (
      .clk         (clk),
      .multiplicand(dmm_ws),
      .multiplier  (dmm_dr2),
      .result      (dmm_term_r2)
  );

  hvf_fit_mul #(
      .A_W(WS_W),
      .B_W(R_W)
  ) u_mul_wt (
      .clk         (clk),
      .multiplicand(dmm_ws),
      .multiplier  (dmm_r_d[6]),
      .result      (dmm_term_t)
  );

  hvf_fit_mul #(
      .A_W(WS_W),
      .B_W(DRT_W)
  ) u_mul_wrt (
      .clk         (clk),
      .multiplicand(dmm_ws),
      .multiplier  (dmm_drt),
      .result      (dmm_term_rt)
  );

  hvf_fit_mul #(
      .A_W(WS_W),
      .B_W(TT_W)
  ) u_mul_wt2 (
      .clk         (clk),
      .multiplicand(dmm_ws),
      .multiplier  (dmm_tt),
      .result      (dmm_term_t2)
  );

  // datapath registers
  always @(posedge clk) begin
    dmm_weight_d[1] <= dmm_weight;
    dmm_dr_d[1]     <= dmm_dr;
    dmm_dt_d[1]     <= dmm_dt;
    for (stage = 2; stage <= 7; stage = stage + 1) begin
      dmm_weight_d[stage] <= dmm_weight_d[stage-1];
    end
    for (stage = 2; stage <= 6; stage = stage + 1) begin
      dmm_dr_d[stage] <= dmm_dr_d[stage-1];
    end
    for (stage = 2; stage <= 3; stage = stage + 1) begin
      dmm_dt_d[stage] <= dmm_dt_d[stage-1];
    end
    dmm_r_d[4] <= dmm_r;
    for (stage = 5; stage <= 6; stage = stage + 1) begin
      dmm_r_d[stage] <= dmm_r_d[stage-1];
    end
    dmm_term_w_s8 <= dmm_weight_d[7];
  end

  // exact accumulation
  wire [SUM_W-1:0] dmm_add_w = {{(SUM_W - WEIGHT_W) {1'b0}}, dmm_term_w_s8};
  wire [SUM_W-1:0] dmm_add_r = {{(SUM_W - WS_W - DR_W) {dmm_term_r[WS_W+DR_W-1]}}, dmm_term_r};
  wire [SUM_W-1:0] dmm_add_r2 = {{(SUM_W - WS_W - DR2_W) {dmm_term_r2[WS_W+DR2_W-1]}}, dmm_term_r2};
  wire [SUM_W-1:0] dmm_add_t = {{(SUM_W - WS_W - R_W) {dmm_term_t[WS_W+R_W-1]}}, dmm_term_t};
  wire [SUM_W-1:0] dmm_add_rt = {{(SUM_W - WS_W - DRT_W) {dmm_term_rt[WS_W+DRT_W-1]}}, dmm_term_rt};
  wire [SUM_W-1:0] dmm_add_t2 = {{(SUM_W - WS_W - TT_W) {dmm_term_t2[WS_W+TT_W-1]}}, dmm_term_t2};

  wire [5:0] dmm_acc_busy;

  hvf_fit_acc #(
      .WIDTH(SUM_W)
  ) u_acc_w (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .add   (dmm_valid[LATENCY]),
      .addend(dmm_add_w),
      .busy  (dmm_acc_busy[0]),
      .sum   (sum_w)
  );

  hvf_fit_acc #(
      .WIDTH(SUM_W)
  ) u_acc_r (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .add   (dmm_valid[LATENCY]),
      .addend(dmm_add_r),
      .busy  (dmm_acc_busy[1]),
      .sum   (sum_wr)
  );

  hvf_fit_acc #(
      .WIDTH(SUM_W)
  ) u_acc_r2 (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .add   (dmm_valid[LATENCY]),
      .addend(dmm_add_r2),
      .busy  (dmm_acc_busy[2]),
      .sum   (sum_wr2)
  );

  hvf_fit_acc #(
      .WIDTH(SUM_W)
  ) u_acc_t (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .add   (dmm_valid[LATENCY]),
      .addend(dmm_add_t),
      .busy  (dmm_acc_busy[3]),
      .sum   (sum_wt)
  );

  hvf_fit_acc #(
      .WIDTH(SUM_W)
  ) u_acc_rt (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .add   (dmm_valid[LATENCY]),
      .addend(dmm_add_rt),
      .busy  (dmm_acc_busy[4]),
      .sum   (sum_wrt)
  );

  hvf_fit_acc #(
      .WIDTH(SUM_W)
  ) u_acc_t2 (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .add   (dmm_valid[LATENCY]),
      .addend(dmm_add_t2),
      .busy  (dmm_acc_busy[5]),
      .sum   (sum_wt2)
  );

  // pipeline occupancy, including the accumulate cycles
  reg dmm_busy;
  always @(*) begin
    dmm_busy = |dmm_acc_busy;
    for (stage = 1; stage <= LATENCY; stage = stage + 1) begin
      dmm_busy = dmm_busy | dmm_valid[stage];
    end
  end

  assign busy = dmm_busy;

endmodule
