module hvf_mask_arrival (
    clk,
    in_f,
    in_q,
    in_t,
    in_edge,
    in_w,
    in_linear,
    out_arrival
);

  // shared include files, not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer MUL_LAT = 3;
  localparam integer SCALED_W = HVF_WIN_W + 8;
  localparam integer TWICE_EDGE_W = HVF_EDGE_W + 1;
  localparam integer KPOS_W = (SCALED_W > TWICE_EDGE_W) ? SCALED_W : TWICE_EDGE_W;
  localparam integer K_W = KPOS_W + 1;
  localparam integer FMAG_W = HVF_F_W - 1;
  localparam integer KF_W = KPOS_W + FMAG_W;
  localparam integer LHS_W = HVF_T_W + 8;
  localparam integer CMP_W = (LHS_W > KF_W) ? LHS_W : KF_W;
  localparam integer CMP_LO_W = CMP_W / 2;
  localparam integer FLAG_W = 4;

  input wire clk;
  input wire [HVF_F_W-1:0] in_f;
  input wire [HVF_Q_W-1:0] in_q;
  input wire [HVF_T_W-1:0] in_t;
  input wire [HVF_EDGE_W-1:0] in_edge;
  input wire [HVF_WIN_W-1:0] in_w;
  input wire in_linear;
  output wire out_arrival;

  // margin term, magnitude of T and the measured conditions
  wire [K_W-1:0] arr_k = {{(K_W - SCALED_W) {1'b0}}, in_w, 8'd0} -
      {{(K_W - TWICE_EDGE_W) {1'b0}}, in_edge, 1'b0};
  wire arr_k_neg = arr_k[K_W-1];
  wire arr_t_neg = in_t[HVF_T_W-1];
  wire arr_w_one = (in_w == {{(HVF_WIN_W - 1) {1'b0}}, 1'b1});
  wire arr_w_two = (in_w == {{(HVF_WIN_W - 2) {1'b0}}, 2'b10});

  reg [KPOS_W-1:0] arr_kpos_s1;
  reg [FMAG_W-1:0] arr_fmag_s1;
  reg [HVF_T_W-1:0] arr_tabs_s1;
  reg [FLAG_W-1:0] arr_flags_s1;

  always @(posedge clk) begin
    arr_kpos_s1 <= arr_k_neg ? {KPOS_W{1'b0}} : arr_k[KPOS_W-1:0];
    arr_fmag_s1 <= in_f[FMAG_W-1:0];
    arr_tabs_s1 <= arr_t_neg ? (~in_t + 1'b1) : in_t;
    arr_flags_s1 <= {
      ~in_f[HVF_F_W-1] & (in_f[FMAG_W-1:0] != {FMAG_W{1'b0}}),
      in_q != {HVF_Q_W{1'b0}},
      arr_w_one | (in_linear & arr_w_two),
      arr_k_neg
    };
  end

  // (256 W - 2 E) F, taken only when F is positive
  wire [KF_W-1:0] arr_kf_s4;
  wire [HVF_T_W-1:0] arr_tabs_s4;
  wire [FLAG_W-1:0] arr_flags_s4;

  hvf_mask_mul #(
      .A_W(KPOS_W),
      .B_W(FMAG_W)
  ) u_mul_kf (
      .clk(clk),
      .a  (arr_kpos_s1),
      .b  (arr_fmag_s1),
      .p  (arr_kf_s4)
  );

  hvf_mask_delay #(
      .WIDTH (HVF_T_W + FLAG_W),
      .STAGES(MUL_LAT),
      .RESET (0)
  ) u_carry_s4 (
      .clk  (clk),
      .rst_n(1'b1),
      .d    ({arr_tabs_s1, arr_flags_s1}),
      .q    ({arr_tabs_s4, arr_flags_s4})
  );

  // 256 |T| against it, in halves
  wire [CMP_W-1:0] arr_lhs_s4 = {{(CMP_W - LHS_W) {1'b0}}, arr_tabs_s4, 8'd0};
  wire [CMP_W-1:0] arr_rhs_s4 = {{(CMP_W - KF_W) {1'b0}}, arr_kf_s4};
  reg arr_gt_hi_s5;
  reg arr_eq_hi_s5;
  reg arr_gt_lo_s5;
  reg [FLAG_W-1:0] arr_flags_s5;

  always @(posedge clk) begin
    arr_gt_hi_s5 <= arr_lhs_s4[CMP_W-1:CMP_LO_W] > arr_rhs_s4[CMP_W-1:CMP_LO_W];
    arr_eq_hi_s5 <= arr_lhs_s4[CMP_W-1:CMP_LO_W] == arr_rhs_s4[CMP_W-1:CMP_LO_W];
    arr_gt_lo_s5 <= arr_lhs_s4[CMP_LO_W-1:0] > arr_rhs_s4[CMP_LO_W-1:0];
    arr_flags_s5 <= arr_flags_s4;
  end

  // F > 0 and Q > 0, then W alone, a margin wider than the window, or the compare
  reg arr_arrival_s6;

  always @(posedge clk) begin
    arr_arrival_s6 <= arr_flags_s5[3] & arr_flags_s5[2] &
        (arr_flags_s5[1] | arr_flags_s5[0] | arr_gt_hi_s5 | (arr_eq_hi_s5 & arr_gt_lo_s5));
  end

  assign out_arrival = arr_arrival_s6;

endmodule
