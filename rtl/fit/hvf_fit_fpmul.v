module hvf_fit_fpmul #(
    parameter integer MANT_W = 26,
    parameter integer EXP_W  = 12,
    parameter integer TAG_W  = 5
) (
    clk,
    rst_n,
    in_valid,
    in_tag,
    in_a,
    in_b,
    out_valid,
    out_tag,
    out_value
);

  localparam integer FP_W = 1 + EXP_W + MANT_W;
  localparam integer HALF_W = MANT_W / 2;
  localparam integer PROD_W = 2 * MANT_W;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [TAG_W-1:0] in_tag;
  input wire [FP_W-1:0] in_a;
  input wire [FP_W-1:0] in_b;
  output wire out_valid;
  output wire [TAG_W-1:0] out_tag;
  output wire [FP_W-1:0] out_value;

  wire fpm_sign_a = in_a[FP_W-1];
  wire fpm_sign_b = in_b[FP_W-1];
  wire [EXP_W-1:0] fpm_exp_a = in_a[MANT_W+:EXP_W];
  wire [EXP_W-1:0] fpm_exp_b = in_b[MANT_W+:EXP_W];
  wire [MANT_W-1:0] fpm_mant_a = in_a[MANT_W-1:0];
  wire [MANT_W-1:0] fpm_mant_b = in_b[MANT_W-1:0];

  reg fpm_valid_s1;
  reg fpm_valid_s2;
  reg fpm_valid_s3;
  reg [TAG_W-1:0] fpm_tag_s1;
  reg [TAG_W-1:0] fpm_tag_s2;
  reg [TAG_W-1:0] fpm_tag_s3;
  reg fpm_sign_s1;
  reg fpm_sign_s2;
  reg fpm_zero_s1;
  reg fpm_zero_s2;
  reg [EXP_W-1:0] fpm_exp_s1;
  reg [EXP_W-1:0] fpm_exp_s2;
  reg [MANT_W+HALF_W-1:0] fpm_low_s1;
  reg [PROD_W-HALF_W-1:0] fpm_high_s1;
  reg [PROD_W-1:0] fpm_prod_s2;
  reg [FP_W-1:0] fpm_value_s3;

  // normalize by at most one place; low bits are truncated
  wire fpm_top = fpm_prod_s2[PROD_W-1];
  wire [MANT_W-1:0] fpm_mant_norm = fpm_top ? fpm_prod_s2[PROD_W-1-:MANT_W] :
      fpm_prod_s2[PROD_W-2-:MANT_W];
  wire [EXP_W-1:0] fpm_exp_norm = fpm_exp_s2 + {{(EXP_W - 1) {1'b0}}, fpm_top};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fpm_valid_s1 <= 1'b0;
      fpm_valid_s2 <= 1'b0;
      fpm_valid_s3 <= 1'b0;
    end else begin
      fpm_valid_s1 <= in_valid;
      fpm_valid_s2 <= fpm_valid_s1;
      fpm_valid_s3 <= fpm_valid_s2;
    end
  end

  always @(posedge clk) begin
    fpm_tag_s1 <= in_tag;
    fpm_sign_s1 <= fpm_sign_a ^ fpm_sign_b;
    fpm_zero_s1 <= ~|fpm_mant_a | ~|fpm_mant_b;
    fpm_exp_s1 <= fpm_exp_a + fpm_exp_b;
    fpm_low_s1 <= fpm_mant_a * fpm_mant_b[HALF_W-1:0];
    fpm_high_s1 <= fpm_mant_a * fpm_mant_b[MANT_W-1:HALF_W];

    fpm_tag_s2 <= fpm_tag_s1;
    fpm_sign_s2 <= fpm_sign_s1;
    fpm_zero_s2 <= fpm_zero_s1;
    fpm_exp_s2 <= fpm_exp_s1;
    fpm_prod_s2  <= {fpm_high_s1, {HALF_W{1'b0}}} + {{(PROD_W - MANT_W - HALF_W) {1'b0}}, fpm_low_s1};

    fpm_tag_s3 <= fpm_tag_s2;
    fpm_value_s3 <= fpm_zero_s2 ? {FP_W{1'b0}} : {fpm_sign_s2, fpm_exp_norm, fpm_mant_norm};
  end

  assign out_valid = fpm_valid_s3;
  assign out_tag   = fpm_tag_s3;
  assign out_value = fpm_value_s3;

endmodule
