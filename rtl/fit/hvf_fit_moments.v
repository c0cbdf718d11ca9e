module hvf_fit_moments (
    clk,
    rst_n,
    clear,
    in_valid,
    in_used,
    in_wm,
    in_we,
    in_x,
    in_y,
    weight_max,
    dx_shift,
    centre_x,
    centre_y,
    coef_alpha,
    coef_beta,
    coef_gamma,
    busy,
    sum_w,
    sum_wx,
    sum_wx2,
    sum_wx3,
    sum_wx4,
    sum_wr,
    sum_wxr,
    sum_wx2r,
    sum_wr2
);

  // shared include files, not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // formats: weight integer, dx 14 fraction bits, dx^2 28, residual 20,
  // higher powers and products 32
  localparam integer WEIGHT_W = 32;
  localparam integer WEIGHT_GUARD = WEIGHT_W - HVF_WM_W;
  localparam integer DX_W = 18;
  localparam integer COEF_W = 32;
  localparam integer DY_W = 30;
  localparam integer R_W = 29;
  localparam integer T1_W = COEF_W + DX_W;
  localparam integer T2_W = 37;
  localparam integer T3_W = T2_W + DX_W;
  localparam integer RSUM_W = 42;
  localparam integer DX2_W = 33;
  localparam integer DXR_W = 43;
  localparam integer RR_W = 50;
  localparam integer DX3_W = 39;
  localparam integer DX4_W = 41;
  localparam integer DX2R_W = 45;
  localparam integer WS_W = WEIGHT_W + 1;
  localparam integer SUM_W = 96;
  localparam integer LATENCY = 13;
  localparam integer GAP_LIMIT_INT = WEIGHT_W - 1;
  localparam [HVF_WE_W-1:0] GAP_LIMIT = GAP_LIMIT_INT[HVF_WE_W-1:0];
  localparam [RSUM_W-1:0] R_MAX = {{(RSUM_W - R_W + 1) {1'b0}}, {(R_W - 1) {1'b1}}};
  localparam [RSUM_W-1:0] R_MIN = ~R_MAX + 1'b1;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire in_valid;
  input wire in_used;
  input wire [HVF_WM_W-1:0] in_wm;
  input wire [HVF_WE_W-1:0] in_we;
  input wire [HVF_LF_W-1:0] in_x;
  input wire [HVF_Y_W-1:0] in_y;
  input wire [HVF_WE_W-1:0] weight_max;
  input wire [3:0] dx_shift;
  input wire [DX_W-1:0] centre_x;
  input wire [DY_W-1:0] centre_y;
  input wire [COEF_W-1:0] coef_alpha;
  input wire [COEF_W-1:0] coef_beta;
  input wire [COEF_W-1:0] coef_gamma;
  output wire busy;
  output wire [SUM_W-1:0] sum_w;
  output wire [SUM_W-1:0] sum_wx;
  output wire [SUM_W-1:0] sum_wx2;
  output wire [SUM_W-1:0] sum_wx3;
  output wire [SUM_W-1:0] sum_wx4;
  output wire [SUM_W-1:0] sum_wr;
  output wire [SUM_W-1:0] sum_wxr;
  output wire [SUM_W-1:0] sum_wx2r;
  output wire [SUM_W-1:0] sum_wr2;

  integer stage;

  // weight aligned to the largest exponent of the job
  wire signed [HVF_WE_W:0] mom_gap = $signed(
      {weight_max[HVF_WE_W-1], weight_max}
  ) - $signed(
      {in_we[HVF_WE_W-1], in_we}
  );
  wire mom_gap_far = (mom_gap[HVF_WE_W-1:0] > GAP_LIMIT) | mom_gap[HVF_WE_W];
  wire [WEIGHT_W-1:0] mom_weight_full = {in_wm, {WEIGHT_GUARD{1'b0}}};
  wire [WEIGHT_W-1:0] mom_weight = (~in_used | mom_gap_far) ? {WEIGHT_W{1'b0}} :
      mom_weight_full >> mom_gap[4:0];

  // centring, then scaling by a power of two that brings the largest
  // distance of the job near the top of the format
  wire signed [DX_W-1:0] mom_dx_centred = $signed(
      {{(DX_W - HVF_LF_W) {in_x[HVF_LF_W-1]}}, in_x}
  ) - $signed(
      centre_x
  );
  wire signed [DX_W-1:0] mom_dx = mom_dx_centred <<< dx_shift;
  wire signed [DY_W-1:0] mom_dy = $signed(
      {{(DY_W - HVF_Y_W) {in_y[HVF_Y_W-1]}}, in_y}
  ) - $signed(
      centre_y
  );

  // delay lines, index by stage
  reg mom_valid[1:LATENCY];
  reg [WEIGHT_W-1:0] mom_weight_d[1:11];
  reg signed [DX_W-1:0] mom_dx_d[1:11];
  reg signed [DY_W-1:0] mom_dy_d[1:6];
  reg signed [R_W-1:0] mom_r_d[7:11];
  reg signed [DX2_W-1:0] mom_dx2_d[10:11];
  reg signed [DXR_W-1:0] mom_dxr_d[10:11];
  reg signed [RR_W-1:0] mom_rr_d[10:11];
  reg signed [T2_W-1:0] mom_t2_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= LATENCY; stage = stage + 1) begin
        mom_valid[stage] <= 1'b0;
      end
    end else begin
      mom_valid[1] <= in_valid;
      for (stage = 2; stage <= LATENCY; stage = stage + 1) begin
        mom_valid[stage] <= mom_valid[stage-1];
      end
    end
  end

  // residual about the current fit, r = dy - alpha - dx (beta + gamma dx)
  // low product bits are truncated throughout
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [T1_W-1:0] mom_t1_prod;
  wire signed [T3_W-1:0] mom_t3_prod;
  wire signed [T1_W-15:0] mom_t1 = mom_t1_prod[T1_W-1:14];
  wire signed [T3_W-15:0] mom_t3 = mom_t3_prod[T3_W-1:14];
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [T2_W-1:0] mom_t2 = $signed(
      {{(T2_W - COEF_W) {coef_beta[COEF_W-1]}}, coef_beta}
  ) + $signed(
      {{(T2_W - T1_W + 14) {mom_t1[T1_W-15]}}, mom_t1}
  );
  wire signed [RSUM_W-1:0] mom_dy_ext = {{(RSUM_W - DY_W) {mom_dy_d[6][DY_W-1]}}, mom_dy_d[6]};
  wire signed [RSUM_W-1:0] mom_alpha_ext = {{(RSUM_W - COEF_W) {coef_alpha[COEF_W-1]}}, coef_alpha};
  wire signed [RSUM_W-1:0] mom_t3_ext = {{(RSUM_W - T3_W + 14) {mom_t3[T3_W-15]}}, mom_t3};
  wire signed [RSUM_W-1:0] mom_rsum = mom_dy_ext - mom_alpha_ext - mom_t3_ext;
  wire mom_r_high = (mom_rsum > $signed(R_MAX));
  wire mom_r_low = (mom_rsum < $signed(R_MIN));
  wire signed [R_W-1:0] mom_r = mom_r_high ? {1'b0, {(R_W - 1) {1'b1}}} :
      (mom_r_low ? {1'b1, {(R_W - 2) {1'b0}}, 1'b1} : mom_rsum[R_W-1:0]);

  hvf_fit_mul #(
      .A_W(COEF_W),
      .B_W(DX_W)
  ) u_mul_t1 (
      .clk   (clk),
      .multiplicand(coef_gamma),
      .multiplier(mom_dx_d[1]),
      .result(mom_t1_prod)
  );

  hvf_fit_mul #(
      .A_W(T2_W),
      .B_W(DX_W)
  ) u_mul_t3 (
      .clk   (clk),
      .multiplicand(mom_t2_s4),
      .multiplier(mom_dx_d[4]),
      .result(mom_t3_prod)
  );

  // powers of dx and products with r
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [2*DX_W-1:0] mom_dx2_prod;
  wire signed [DX_W+R_W-1:0] mom_dxr_prod;
  wire signed [2*R_W-1:0] mom_rr_prod;
  wire signed [DX2_W+DX_W-1:0] mom_dx3_prod;
  wire signed [2*DX2_W-1:0] mom_dx4_prod;
  wire signed [DX2_W+R_W-1:0] mom_dx2r_prod;
  wire signed [DX2_W-1:0] mom_dx2 = mom_dx2_prod[DX2_W-1:0];
  wire signed [DXR_W-1:0] mom_dxr = mom_dxr_prod[DXR_W+1:2];
  wire signed [RR_W-1:0] mom_rr = mom_rr_prod[RR_W+7:8];
  wire signed [DX3_W-1:0] mom_dx3 = mom_dx3_prod[DX3_W+9:10];
  wire signed [DX4_W-1:0] mom_dx4 = mom_dx4_prod[DX4_W+23:24];
  wire signed [DX2R_W-1:0] mom_dx2r = mom_dx2r_prod[DX2R_W+15:16];
  /* verilator lint_on UNUSEDSIGNAL */

  hvf_fit_mul #(
      .A_W(DX_W),
      .B_W(DX_W)
  ) u_mul_dx2 (
      .clk   (clk),
      .multiplicand(mom_dx_d[7]),
      .multiplier(mom_dx_d[7]),
      .result(mom_dx2_prod)
  );

  hvf_fit_mul #(
      .A_W(R_W),
      .B_W(DX_W)
  ) u_mul_dxr (
      .clk   (clk),
      .multiplicand(mom_r_d[7]),
      .multiplier(mom_dx_d[7]),
      .result(mom_dxr_prod)
  );

  hvf_fit_mul #(
      .A_W(R_W),
      .B_W(R_W)
  ) u_mul_rr (
      .clk   (clk),
      .multiplicand(mom_r_d[7]),
      .multiplier(mom_r_d[7]),
      .result(mom_rr_prod)
  );

  hvf_fit_mul #(
      .A_W(DX2_W),
      .B_W(DX_W)
  ) u_mul_dx3 (
      .clk   (clk),
      .multiplicand(mom_dx2),
      .multiplier(mom_dx_d[9]),
      .result(mom_dx3_prod)
  );

  hvf_fit_mul #(
      .A_W(DX2_W),
      .B_W(DX2_W)
  ) u_mul_dx4 (
      .clk   (clk),
      .multiplicand(mom_dx2),
      .multiplier(mom_dx2),
      .result(mom_dx4_prod)
  );

  hvf_fit_mul #(
      .A_W(DX2_W),
      .B_W(R_W)
  ) u_mul_dx2r (
      .clk   (clk),
      .multiplicand(mom_dx2),
      .multiplier(mom_r_d[9]),
      .result(mom_dx2r_prod)
  );

  // weighted terms
  wire signed [WS_W-1:0] mom_ws = {1'b0, mom_weight_d[11]};
  wire signed [WS_W+DX_W-1:0] mom_term_x;
  wire signed [WS_W+DX2_W-1:0] mom_term_x2;
  wire signed [WS_W+DX3_W-1:0] mom_term_x3;
  wire signed [WS_W+DX4_W-1:0] mom_term_x4;
  wire signed [WS_W+R_W-1:0] mom_term_r;
  wire signed [WS_W+DXR_W-1:0] mom_term_xr;
  wire signed [WS_W+DX2R_W-1:0] mom_term_x2r;
  wire signed [WS_W+RR_W-1:0] mom_term_rr;
  reg [WEIGHT_W-1:0] mom_term_w_s12;
  reg [WEIGHT_W-1:0] mom_term_w_s13;

  hvf_fit_mul #(
      .A_W(WS_W),
      .B_W(DX_W)
  ) u_mul_wx (
      .clk   (clk),
      .multiplicand(mom_ws),
      .multiplier(mom_dx_d[11]),
      .result(mom_term_x)
  );

  hvf_fit_mul #(
      .A_W(WS_W),
      .B_W(DX2_W)
  ) u_mul_wx2 (
      .clk   (clk),
      .multiplicand(mom_ws),
      .multiplier(mom_dx2_d[11]),
      .result(mom_term_x2)
  );

  hvf_fit_mul #(
      .A_W(WS_W),
      .B_W(DX3_W)
  ) u_mul_wx3 (
      .clk   (clk),
      .multiplicand(mom_ws),
      .multiplier(mom_dx3),
      .result(mom_term_x3)
  );

  hvf_fit_mul #(
      .A_W(WS_W),
      .B_W(DX4_W)
  ) u_mul_wx4 (
      .clk   (clk),
      .multiplicand(mom_ws),
      .multiplier(mom_dx4),
      .result(mom_term_x4)
  );

  hvf_fit_mul #(
      .A_W(WS_W),
      .B_W(R_W)
  ) u_mul_wr (
      .clk   (clk),
      .multiplicand(mom_ws),
      .multiplier(mom_r_d[11]),
      .result(mom_term_r)
  );

  hvf_fit_mul #(
      .A_W(WS_W),
      .B_W(DXR_W)
  ) u_mul_wxr (
      .clk   (clk),
      .multiplicand(mom_ws),
      .multiplier(mom_dxr_d[11]),
      .result(mom_term_xr)
  );

  hvf_fit_mul #(
      .A_W(WS_W),
      .B_W(DX2R_W)
  ) u_mul_wx2r (
      .clk   (clk),
      .multiplicand(mom_ws),
      .multiplier(mom_dx2r),
      .result(mom_term_x2r)
  );

  hvf_fit_mul #(
      .A_W(WS_W),
      .B_W(RR_W)
  ) u_mul_wrr (
      .clk   (clk),
      .multiplicand(mom_ws),
      .multiplier(mom_rr_d[11]),
      .result(mom_term_rr)
  );

  // datapath registers
  always @(posedge clk) begin
    mom_weight_d[1] <= mom_weight;
    mom_dx_d[1]     <= mom_dx;
    mom_dy_d[1]     <= mom_dy;
    for (stage = 2; stage <= 11; stage = stage + 1) begin
      mom_weight_d[stage] <= mom_weight_d[stage-1];
      mom_dx_d[stage]     <= mom_dx_d[stage-1];
    end
    for (stage = 2; stage <= 6; stage = stage + 1) begin
      mom_dy_d[stage] <= mom_dy_d[stage-1];
    end
    mom_t2_s4  <= mom_t2;
    mom_r_d[7] <= mom_r;
    for (stage = 8; stage <= 11; stage = stage + 1) begin
      mom_r_d[stage] <= mom_r_d[stage-1];
    end
    mom_dx2_d[10]  <= mom_dx2;
    mom_dxr_d[10]  <= mom_dxr;
    mom_rr_d[10]   <= mom_rr;
    mom_dx2_d[11]  <= mom_dx2_d[10];
    mom_dxr_d[11]  <= mom_dxr_d[10];
    mom_rr_d[11]   <= mom_rr_d[10];
    mom_term_w_s12 <= mom_weight_d[11];
    mom_term_w_s13 <= mom_term_w_s12;
  end

  // exact accumulation
  wire [SUM_W-1:0] mom_add_w = {{(SUM_W - WEIGHT_W) {1'b0}}, mom_term_w_s13};
  wire [SUM_W-1:0] mom_add_x = {{(SUM_W - WS_W - DX_W) {mom_term_x[WS_W+DX_W-1]}}, mom_term_x};
  wire [SUM_W-1:0] mom_add_x2 = {{(SUM_W - WS_W - DX2_W) {mom_term_x2[WS_W+DX2_W-1]}}, mom_term_x2};
  wire [SUM_W-1:0] mom_add_x3 = {{(SUM_W - WS_W - DX3_W) {mom_term_x3[WS_W+DX3_W-1]}}, mom_term_x3};
  wire [SUM_W-1:0] mom_add_x4 = {{(SUM_W - WS_W - DX4_W) {mom_term_x4[WS_W+DX4_W-1]}}, mom_term_x4};
  wire [SUM_W-1:0] mom_add_r = {{(SUM_W - WS_W - R_W) {mom_term_r[WS_W+R_W-1]}}, mom_term_r};
  wire [SUM_W-1:0] mom_add_xr = {{(SUM_W - WS_W - DXR_W) {mom_term_xr[WS_W+DXR_W-1]}}, mom_term_xr};
  wire [SUM_W-1:0] mom_add_x2r = {
    {(SUM_W - WS_W - DX2R_W) {mom_term_x2r[WS_W+DX2R_W-1]}}, mom_term_x2r
  };
  wire [SUM_W-1:0] mom_add_rr = {{(SUM_W - WS_W - RR_W) {mom_term_rr[WS_W+RR_W-1]}}, mom_term_rr};

  wire [8:0] mom_acc_busy;

  hvf_fit_acc #(
      .WIDTH(SUM_W)
  ) u_acc_w (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .add   (mom_valid[LATENCY]),
      .addend(mom_add_w),
      .busy  (mom_acc_busy[0]),
      .sum   (sum_w)
  );

  hvf_fit_acc #(
      .WIDTH(SUM_W)
  ) u_acc_x (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .add   (mom_valid[LATENCY]),
      .addend(mom_add_x),
      .busy  (mom_acc_busy[1]),
      .sum   (sum_wx)
  );

  hvf_fit_acc #(
      .WIDTH(SUM_W)
  ) u_acc_x2 (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .add   (mom_valid[LATENCY]),
      .addend(mom_add_x2),
      .busy  (mom_acc_busy[2]),
      .sum   (sum_wx2)
  );

  hvf_fit_acc #(
      .WIDTH(SUM_W)
  ) u_acc_x3 (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .add   (mom_valid[LATENCY]),
      .addend(mom_add_x3),
      .busy  (mom_acc_busy[3]),
      .sum   (sum_wx3)
  );

  hvf_fit_acc #(
      .WIDTH(SUM_W)
  ) u_acc_x4 (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .add   (mom_valid[LATENCY]),
      .addend(mom_add_x4),
      .busy  (mom_acc_busy[4]),
      .sum   (sum_wx4)
  );

  hvf_fit_acc #(
      .WIDTH(SUM_W)
  ) u_acc_r (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .add   (mom_valid[LATENCY]),
      .addend(mom_add_r),
      .busy  (mom_acc_busy[5]),
      .sum   (sum_wr)
  );

  hvf_fit_acc #(
      .WIDTH(SUM_W)
  ) u_acc_xr (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .add   (mom_valid[LATENCY]),
      .addend(mom_add_xr),
      .busy  (mom_acc_busy[6]),
      .sum   (sum_wxr)
  );

  hvf_fit_acc #(
      .WIDTH(SUM_W)
  ) u_acc_x2r (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .add   (mom_valid[LATENCY]),
      .addend(mom_add_x2r),
      .busy  (mom_acc_busy[7]),
      .sum   (sum_wx2r)
  );

  hvf_fit_acc #(
      .WIDTH(SUM_W)
  ) u_acc_rr (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .add   (mom_valid[LATENCY]),
      .addend(mom_add_rr),
      .busy  (mom_acc_busy[8]),
      .sum   (sum_wr2)
  );

  // pipeline occupancy, including the accumulate cycles
  reg mom_busy;
  always @(*) begin
    mom_busy = |mom_acc_busy;
    for (stage = 1; stage <= LATENCY; stage = stage + 1) begin
      mom_busy = mom_busy | mom_valid[stage];
    end
  end

  assign busy = mom_busy;

endmodule
