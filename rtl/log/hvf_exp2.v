module hvf_exp2 #(
    parameter integer IN_W  = 26,
    parameter integer EXP_W = 8
) (
    clk,
    rst_n,
    in_valid,
    in_data,
    out_valid,
    out_mant,
    out_exp
);

  // shared include files, not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [IN_W-1:0] in_data;
  output wire out_valid;
  output wire [HVF_WM_W-1:0] out_mant;
  output wire [EXP_W-1:0] out_exp;

  localparam integer FRAC_W = HVF_LOG_FRAC;
  localparam integer INT_W = IN_W - FRAC_W;
  localparam integer SEG_W = 5;
  localparam integer OFFSET_W = FRAC_W - SEG_W;
  localparam integer C0_W = 27;
  localparam integer C1_W = 18;
  localparam integer C2_W = 14;
  localparam integer SQUARE_W = 2 * OFFSET_W;
  localparam integer P1_W = C1_W + OFFSET_W;
  localparam integer P2_W = C2_W + SQUARE_W;
  localparam integer SUM_W = C0_W + 1;
  // product alignment to the c0 scale of 2^-26
  localparam integer P1_SHIFT = 7;
  localparam integer P2_SHIFT = 20;
  localparam integer ROUND_SHIFT = 26 - (HVF_WM_W - 1);
  localparam [SUM_W-1:0] ROUND_HALF = 1 << (ROUND_SHIFT - 1);
  localparam integer ROUNDED_W = SUM_W - ROUND_SHIFT;
  localparam signed [INT_W-1:0] EXP_MAX = (1 << (EXP_W - 1)) - 1;
  localparam signed [INT_W-1:0] EXP_MIN = -(1 << (EXP_W - 1));
  localparam [HVF_WM_W-1:0] MANT_ONE = 1 << (HVF_WM_W - 1);
  localparam [HVF_WM_W-1:0] MANT_MAX = {HVF_WM_W{1'b1}};

  reg                       exp2_valid_s1;
  reg signed [   INT_W-1:0] exp2_int_s1;
  reg        [    C0_W-1:0] exp2_c0_s1;
  reg        [    C1_W-1:0] exp2_c1_s1;
  reg        [    C2_W-1:0] exp2_c2_s1;
  reg        [OFFSET_W-1:0] exp2_offset_s1;
  reg        [SQUARE_W-1:0] exp2_square_s1;
  reg                       exp2_valid_s2;
  reg signed [   INT_W-1:0] exp2_int_s2;
  reg        [    C0_W-1:0] exp2_c0_s2;
  // low bits are truncated
  /* verilator lint_off UNUSEDSIGNAL */
  reg        [    P1_W-1:0] exp2_p1_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  // low bits are truncated
  /* verilator lint_off UNUSEDSIGNAL */
  reg        [    P2_W-1:0] exp2_p2_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                       exp2_valid_s3;
  reg        [HVF_WM_W-1:0] exp2_mant_s3;
  reg        [   EXP_W-1:0] exp2_exp_s3;

  // segment table
  wire       [    C0_W-1:0] exp2_c0;
  wire       [    C1_W-1:0] exp2_c1;
  wire       [    C2_W-1:0] exp2_c2;
  wire       [OFFSET_W-1:0] exp2_offset = in_data[OFFSET_W-1:0];

  hvf_exp2_rom u_rom (
      .seg(in_data[FRAC_W-1-:SEG_W]),
      .c0 (exp2_c0),
      .c1 (exp2_c1),
      .c2 (exp2_c2)
  );

  // sum, round and carry into the exponent
  wire       [    SUM_W-1:0] exp2_sum = {1'b0, exp2_c0_s2} +
      {{(SUM_W - P1_W + P1_SHIFT) {1'b0}}, exp2_p1_s2[P1_W-1:P1_SHIFT]} +
      {{(SUM_W - P2_W + P2_SHIFT) {1'b0}}, exp2_p2_s2[P2_W-1:P2_SHIFT]};
  // low bits are truncated
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] exp2_rounded_full = exp2_sum + ROUND_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  // low bits are truncated
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ROUNDED_W-1:0] exp2_rounded = exp2_rounded_full[SUM_W-1:ROUND_SHIFT];
  /* verilator lint_on UNUSEDSIGNAL */
  wire exp2_carry = exp2_rounded[HVF_WM_W];
  wire signed [INT_W-1:0] exp2_int_final = exp2_int_s2 + {{(INT_W - 1) {1'b0}}, exp2_carry};
  wire exp2_over = exp2_int_final > EXP_MAX;
  wire exp2_under = exp2_int_s2 < EXP_MIN;

  // valid chain
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp2_valid_s1 <= 1'b0;
      exp2_valid_s2 <= 1'b0;
      exp2_valid_s3 <= 1'b0;
    end else begin
      exp2_valid_s1 <= in_valid;
      exp2_valid_s2 <= exp2_valid_s1;
      exp2_valid_s3 <= exp2_valid_s2;
    end
  end

  // datapath
  always @(posedge clk) begin
    exp2_int_s1    <= in_data[IN_W-1:FRAC_W];
    exp2_c0_s1     <= exp2_c0;
    exp2_c1_s1     <= exp2_c1;
    exp2_c2_s1     <= exp2_c2;
    exp2_offset_s1 <= exp2_offset;
    exp2_square_s1 <= exp2_offset * exp2_offset;

    exp2_int_s2    <= exp2_int_s1;
    exp2_c0_s2     <= exp2_c0_s1;
    exp2_p1_s2     <= exp2_c1_s1 * exp2_offset_s1;
    exp2_p2_s2     <= exp2_c2_s1 * exp2_square_s1;

    if (exp2_over) begin
      exp2_mant_s3 <= MANT_MAX;
      exp2_exp_s3  <= EXP_MAX[EXP_W-1:0];
    end else if (exp2_under) begin
      exp2_mant_s3 <= MANT_ONE;
      exp2_exp_s3  <= EXP_MIN[EXP_W-1:0];
    end else if (exp2_carry) begin
      exp2_mant_s3 <= MANT_ONE;
      exp2_exp_s3  <= exp2_int_final[EXP_W-1:0];
    end else begin
      exp2_mant_s3 <= exp2_rounded[HVF_WM_W-1:0];
      exp2_exp_s3  <= exp2_int_final[EXP_W-1:0];
    end
  end

  assign out_valid = exp2_valid_s3;
  assign out_mant  = exp2_mant_s3;
  assign out_exp   = exp2_exp_s3;

endmodule
