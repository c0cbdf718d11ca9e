module hvf_fit_tofp #(
    parameter integer IN_W   = 96,
    parameter integer MANT_W = 26,
    parameter integer EXP_W  = 12,
    parameter integer TAG_W  = 5
) (
    clk,
    rst_n,
    in_valid,
    in_tag,
    in_value,
    in_lsb,
    out_valid,
    out_tag,
    out_value
);

  localparam integer FP_W = 1 + EXP_W + MANT_W;
  localparam integer LEAD_W = $clog2(IN_W);
  localparam integer LEAD_TOP_INT = IN_W - 1;
  localparam [LEAD_W-1:0] LEAD_TOP = LEAD_TOP_INT[LEAD_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [TAG_W-1:0] in_tag;
  input wire [IN_W-1:0] in_value;
  input wire [EXP_W-1:0] in_lsb;
  output wire out_valid;
  output wire [TAG_W-1:0] out_tag;
  output wire [FP_W-1:0] out_value;

  reg tfp_valid_s1;
  reg tfp_valid_s2;
  reg tfp_valid_s3;
  reg [TAG_W-1:0] tfp_tag_s1;
  reg [TAG_W-1:0] tfp_tag_s2;
  reg [TAG_W-1:0] tfp_tag_s3;
  reg tfp_sign_s1;
  reg tfp_sign_s2;
  reg [IN_W-1:0] tfp_mag_s1;
  reg [IN_W-1:0] tfp_mag_s2;
  reg [EXP_W-1:0] tfp_lsb_s1;
  reg [EXP_W-1:0] tfp_lsb_s2;
  reg [LEAD_W-1:0] tfp_lead_s2;
  reg tfp_zero_s2;
  reg [FP_W-1:0] tfp_value_s3;

  // magnitude
  wire tfp_negative = in_value[IN_W-1];
  wire [IN_W-1:0] tfp_magnitude = tfp_negative ? ~in_value + 1'b1 : in_value;

  // leading one
  reg [LEAD_W-1:0] tfp_lead;
  integer bit_index;
  always @(*) begin
    tfp_lead = {LEAD_W{1'b0}};
    for (bit_index = 0; bit_index < IN_W; bit_index = bit_index + 1) begin
      if (tfp_mag_s1[bit_index]) begin
        tfp_lead = bit_index[LEAD_W-1:0];
      end
    end
  end

  // normalize
  wire [LEAD_W-1:0] tfp_shift = LEAD_TOP - tfp_lead_s2;
  // low bits are truncated
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  IN_W-1:0] tfp_norm = tfp_mag_s2 << tfp_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ EXP_W-1:0] tfp_exp = tfp_lsb_s2 + {{(EXP_W - LEAD_W) {1'b0}}, tfp_lead_s2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tfp_valid_s1 <= 1'b0;
      tfp_valid_s2 <= 1'b0;
      tfp_valid_s3 <= 1'b0;
    end else begin
      tfp_valid_s1 <= in_valid;
      tfp_valid_s2 <= tfp_valid_s1;
      tfp_valid_s3 <= tfp_valid_s2;
    end
  end

  always @(posedge clk) begin
    tfp_tag_s1   <= in_tag;
    tfp_sign_s1  <= tfp_negative;
    tfp_mag_s1   <= tfp_magnitude;
    tfp_lsb_s1   <= in_lsb;

    tfp_tag_s2   <= tfp_tag_s1;
    tfp_sign_s2  <= tfp_sign_s1;
    tfp_mag_s2   <= tfp_mag_s1;
    tfp_lsb_s2   <= tfp_lsb_s1;
    tfp_lead_s2  <= tfp_lead;
    tfp_zero_s2  <= ~|tfp_mag_s1;

    tfp_tag_s3   <= tfp_tag_s2;
    tfp_value_s3 <= tfp_zero_s2 ? {FP_W{1'b0}} : {tfp_sign_s2, tfp_exp, tfp_norm[IN_W-1-:MANT_W]};
  end

  assign out_valid = tfp_valid_s3;
  assign out_tag   = tfp_tag_s3;
  assign out_value = tfp_value_s3;

endmodule
