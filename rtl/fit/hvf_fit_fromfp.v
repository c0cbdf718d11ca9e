module hvf_fit_fromfp #(
    parameter integer MANT_W = 26,
    parameter integer EXP_W  = 12,
    parameter integer OUT_W  = 32,
    parameter integer FRAC_W = 5,
    parameter integer TAG_W  = 4
) (
    clk,
    rst_n,
    in_valid,
    in_tag,
    in_value,
    in_frac,
    in_unsigned,
    out_valid,
    out_tag,
    out_value
);

  localparam integer FP_W = 1 + EXP_W + MANT_W;
  localparam integer SHIFT_W = EXP_W + 1;
  localparam integer WIDE_W = OUT_W + 1;
  localparam integer LEFT_SIGNED_INT = OUT_W - MANT_W - 1;
  localparam integer LEFT_UNSIGNED_INT = OUT_W - MANT_W;
  localparam integer RIGHT_FAR_INT = MANT_W + 1;
  localparam integer MANT_TOP_INT = MANT_W - 1;
  localparam signed [SHIFT_W-1:0] LEFT_SIGNED = LEFT_SIGNED_INT[SHIFT_W-1:0];
  localparam signed [SHIFT_W-1:0] LEFT_UNSIGNED = LEFT_UNSIGNED_INT[SHIFT_W-1:0];
  localparam signed [SHIFT_W-1:0] RIGHT_FAR = RIGHT_FAR_INT[SHIFT_W-1:0];
  localparam signed [SHIFT_W-1:0] MANT_TOP = MANT_TOP_INT[SHIFT_W-1:0];
  localparam [OUT_W-1:0] SIGNED_MAX = {1'b0, {(OUT_W - 1) {1'b1}}};
  localparam [OUT_W-1:0] SIGNED_MIN = {1'b1, {(OUT_W - 2) {1'b0}}, 1'b1};
  localparam [OUT_W-1:0] UNSIGNED_MAX = {OUT_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [TAG_W-1:0] in_tag;
  input wire [FP_W-1:0] in_value;
  input wire [FRAC_W-1:0] in_frac;
  input wire in_unsigned;
  output wire out_valid;
  output wire [TAG_W-1:0] out_tag;
  output wire [OUT_W-1:0] out_value;

  reg ffp_valid_s1;
  reg ffp_valid_s2;
  reg [TAG_W-1:0] ffp_tag_s1;
  reg [TAG_W-1:0] ffp_tag_s2;
  reg ffp_sign_s1;
  reg ffp_zero_s1;
  reg ffp_unsigned_s1;
  reg [MANT_W-1:0] ffp_mant_s1;
  reg signed [SHIFT_W-1:0] ffp_shift_s1;
  reg [OUT_W-1:0] ffp_value_s2;

  // place of the binary point relative to the mantissa
  wire signed [SHIFT_W-1:0] ffp_exp = {in_value[FP_W-2], in_value[MANT_W+:EXP_W]};
  wire signed [SHIFT_W-1:0] ffp_shift = ffp_exp - MANT_TOP + $signed(
      {{(SHIFT_W - FRAC_W) {1'b0}}, in_frac}
  );

  // left shift saturates, right shift rounds half up
  wire ffp_left = ~ffp_shift_s1[SHIFT_W-1];
  wire ffp_over = ffp_left & (ffp_shift_s1 > (ffp_unsigned_s1 ? LEFT_UNSIGNED : LEFT_SIGNED));
  wire [SHIFT_W-1:0] ffp_right_amount = -ffp_shift_s1;
  wire ffp_right_far = ~ffp_left & (ffp_shift_s1 < -RIGHT_FAR);
  wire [WIDE_W-1:0] ffp_mant_wide = {{(WIDE_W - MANT_W) {1'b0}}, ffp_mant_s1};
  wire [WIDE_W-1:0] ffp_left_value = ffp_mant_wide << ffp_shift_s1[SHIFT_W-2:0];
  wire [WIDE_W-1:0] ffp_half_value = {ffp_mant_wide[WIDE_W-2:0], 1'b0} >> ffp_right_amount;
  // the rounding bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WIDE_W-1:0] ffp_half_round = ffp_half_value + 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WIDE_W-1:0] ffp_right_value = {1'b0, ffp_half_round[WIDE_W-1:1]};
  // saturation is decided from the shift amount
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WIDE_W-1:0] ffp_magnitude = ffp_right_far ? {WIDE_W{1'b0}} :
      (ffp_left ? ffp_left_value : ffp_right_value);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OUT_W-1:0] ffp_negated = ~ffp_magnitude[OUT_W-1:0] + 1'b1;

  reg [OUT_W-1:0] ffp_result;
  always @(*) begin
    if (ffp_zero_s1) begin
      ffp_result = {OUT_W{1'b0}};
    end else if (ffp_unsigned_s1) begin
      if (ffp_sign_s1) begin
        ffp_result = {OUT_W{1'b0}};
      end else if (ffp_over) begin
        ffp_result = UNSIGNED_MAX;
      end else begin
        ffp_result = ffp_magnitude[OUT_W-1:0];
      end
    end else if (ffp_over) begin
      ffp_result = ffp_sign_s1 ? SIGNED_MIN : SIGNED_MAX;
    end else begin
      ffp_result = ffp_sign_s1 ? ffp_negated : ffp_magnitude[OUT_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ffp_valid_s1 <= 1'b0;
      ffp_valid_s2 <= 1'b0;
    end else begin
      ffp_valid_s1 <= in_valid;
      ffp_valid_s2 <= ffp_valid_s1;
    end
  end

  always @(posedge clk) begin
    ffp_tag_s1      <= in_tag;
    ffp_sign_s1     <= in_value[FP_W-1];
    ffp_zero_s1     <= ~|in_value[MANT_W-1:0];
    ffp_unsigned_s1 <= in_unsigned;
    ffp_mant_s1     <= in_value[MANT_W-1:0];
    ffp_shift_s1    <= ffp_shift;

    ffp_tag_s2      <= ffp_tag_s1;
    ffp_value_s2    <= ffp_result;
  end

  assign out_valid = ffp_valid_s2;
  assign out_tag   = ffp_tag_s2;
  assign out_value = ffp_value_s2;

endmodule
