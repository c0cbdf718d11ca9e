module hvf_fit_fpadd #(
    parameter integer MANT_W = 26,
    parameter integer EXP_W  = 12,
    parameter integer TAG_W  = 5
) (
    clk,
    rst_n,
    in_valid,
    in_tag,
    in_subtract,
    in_a,
    in_b,
    out_valid,
    out_tag,
    out_value
);

  localparam integer FP_W = 1 + EXP_W + MANT_W;
  localparam integer GUARD_W = 3;
  localparam integer SUM_W = MANT_W + GUARD_W + 1;
  localparam integer LEAD_W = $clog2(SUM_W);
  localparam integer LEAD_TOP_INT = SUM_W - 1;
  localparam [LEAD_W-1:0] LEAD_TOP = LEAD_TOP_INT[LEAD_W-1:0];
  localparam [EXP_W-1:0] GAP_FAR = SUM_W[EXP_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [TAG_W-1:0] in_tag;
  input wire in_subtract;
  input wire [FP_W-1:0] in_a;
  input wire [FP_W-1:0] in_b;
  output wire out_valid;
  output wire [TAG_W-1:0] out_tag;
  output wire [FP_W-1:0] out_value;

  // operands, the subtrahend with its sign flipped
  wire fpa_sign_a = in_a[FP_W-1];
  wire fpa_sign_b = in_b[FP_W-1] ^ in_subtract;
  wire signed [EXP_W-1:0] fpa_exp_a = in_a[MANT_W+:EXP_W];
  wire signed [EXP_W-1:0] fpa_exp_b = in_b[MANT_W+:EXP_W];
  wire [MANT_W-1:0] fpa_mant_a = in_a[MANT_W-1:0];
  wire [MANT_W-1:0] fpa_mant_b = in_b[MANT_W-1:0];
  wire fpa_zero_a = ~|fpa_mant_a;
  wire fpa_zero_b = ~|fpa_mant_b;

  // larger magnitude first; a zero operand is always the smaller
  wire fpa_b_larger = ~fpa_zero_b & (fpa_zero_a | (fpa_exp_b > fpa_exp_a) |
      ((fpa_exp_b == fpa_exp_a) & (fpa_mant_b > fpa_mant_a)));

  reg fpa_valid_s1;
  reg fpa_valid_s2;
  reg fpa_valid_s3;
  reg fpa_valid_s4;
  reg [TAG_W-1:0] fpa_tag_s1;
  reg [TAG_W-1:0] fpa_tag_s2;
  reg [TAG_W-1:0] fpa_tag_s3;
  reg [TAG_W-1:0] fpa_tag_s4;
  reg fpa_sign_s1;
  reg fpa_sign_s2;
  reg fpa_sign_s3;
  reg fpa_differ_s1;
  reg fpa_differ_s2;
  reg [EXP_W-1:0] fpa_exp_s1;
  reg [EXP_W-1:0] fpa_exp_s2;
  reg [EXP_W-1:0] fpa_exp_s3;
  reg [MANT_W-1:0] fpa_big_s1;
  reg [MANT_W-1:0] fpa_small_s1;
  reg [EXP_W-1:0] fpa_gap_s1;
  reg fpa_small_zero_s1;
  reg [SUM_W-1:0] fpa_big_s2;
  reg [SUM_W-1:0] fpa_small_s2;
  reg [SUM_W-1:0] fpa_sum_s3;
  reg [FP_W-1:0] fpa_value_s4;

  // alignment
  wire [SUM_W-1:0] fpa_small_ext = {1'b0, fpa_small_s1, {GUARD_W{1'b0}}};
  wire fpa_gap_far = (fpa_gap_s1 >= GAP_FAR) | fpa_small_zero_s1;
  wire [SUM_W-1:0] fpa_small_aligned = fpa_gap_far ? {SUM_W{1'b0}} : fpa_small_ext >> fpa_gap_s1;

  // leading one of the sum
  reg [LEAD_W-1:0] fpa_lead;
  integer bit_index;
  always @(*) begin
    fpa_lead = {LEAD_W{1'b0}};
    for (bit_index = 0; bit_index < SUM_W; bit_index = bit_index + 1) begin
      if (fpa_sum_s3[bit_index]) begin
        fpa_lead = bit_index[LEAD_W-1:0];
      end
    end
  end

  // renormalize; the leading one goes to the top, low bits are truncated
  wire [LEAD_W-1:0] fpa_shift = LEAD_TOP - fpa_lead;
  // low bits are truncated
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] fpa_norm = fpa_sum_s3 << fpa_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EXP_W-1:0] fpa_exp_norm = fpa_exp_s3 + {{(EXP_W - 1) {1'b0}}, 1'b1} -
      {{(EXP_W - LEAD_W) {1'b0}}, fpa_shift};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fpa_valid_s1 <= 1'b0;
      fpa_valid_s2 <= 1'b0;
      fpa_valid_s3 <= 1'b0;
      fpa_valid_s4 <= 1'b0;
    end else begin
      fpa_valid_s1 <= in_valid;
      fpa_valid_s2 <= fpa_valid_s1;
      fpa_valid_s3 <= fpa_valid_s2;
      fpa_valid_s4 <= fpa_valid_s3;
    end
  end

  always @(posedge clk) begin
    fpa_tag_s1 <= in_tag;
    fpa_sign_s1 <= fpa_b_larger ? fpa_sign_b : fpa_sign_a;
    fpa_differ_s1 <= fpa_sign_a ^ fpa_sign_b;
    fpa_exp_s1 <= fpa_b_larger ? fpa_exp_b : fpa_exp_a;
    fpa_big_s1 <= fpa_b_larger ? fpa_mant_b : fpa_mant_a;
    fpa_small_s1 <= fpa_b_larger ? fpa_mant_a : fpa_mant_b;
    fpa_gap_s1 <= fpa_b_larger ? fpa_exp_b - fpa_exp_a : fpa_exp_a - fpa_exp_b;
    fpa_small_zero_s1 <= fpa_b_larger ? fpa_zero_a : fpa_zero_b;

    fpa_tag_s2 <= fpa_tag_s1;
    fpa_sign_s2 <= fpa_sign_s1;
    fpa_differ_s2 <= fpa_differ_s1;
    fpa_exp_s2 <= fpa_exp_s1;
    fpa_big_s2 <= {1'b0, fpa_big_s1, {GUARD_W{1'b0}}};
    fpa_small_s2 <= fpa_small_aligned;

    fpa_tag_s3 <= fpa_tag_s2;
    fpa_sign_s3 <= fpa_sign_s2;
    fpa_exp_s3 <= fpa_exp_s2;
    fpa_sum_s3 <= fpa_differ_s2 ? fpa_big_s2 - fpa_small_s2 : fpa_big_s2 + fpa_small_s2;

    fpa_tag_s4 <= fpa_tag_s3;
    fpa_value_s4      <= (~|fpa_sum_s3) ? {FP_W{1'b0}} :
        {fpa_sign_s3, fpa_exp_norm, fpa_norm[SUM_W-1-:MANT_W]};
  end

  assign out_valid = fpa_valid_s4;
  assign out_tag   = fpa_tag_s4;
  assign out_value = fpa_value_s4;

endmodule
