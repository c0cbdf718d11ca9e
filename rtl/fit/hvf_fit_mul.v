module hvf_fit_mul #(
    parameter integer A_W = 32,
    parameter integer B_W = 18
) (
    input  wire                      clk,
    input  wire signed [    A_W-1:0] multiplicand,
    input  wire signed [    B_W-1:0] multiplier,
    output wire signed [A_W+B_W-1:0] result
);

  // the wider operand is split in halves, so that each partial product and
  // its carry chain are as short as the narrower operand allows
  localparam integer P_W = A_W + B_W;
  localparam integer WIDE_W = (A_W >= B_W) ? A_W : B_W;
  localparam integer NARROW_W = P_W - WIDE_W;
  localparam integer LOW_W = WIDE_W / 2;
  localparam integer HIGH_W = WIDE_W - LOW_W;

  wire signed [WIDE_W-1:0] mul_wide;
  wire signed [NARROW_W-1:0] mul_narrow;

  generate
    if (A_W >= B_W) begin : g_split_a
      assign mul_wide   = multiplicand;
      assign mul_narrow = multiplier;
    end else begin : g_split_b
      assign mul_wide   = multiplier;
      assign mul_narrow = multiplicand;
    end
  endgenerate

  // two partial products, then their sum
  reg signed [LOW_W+NARROW_W:0] mul_low_s1;
  reg signed [HIGH_W+NARROW_W-1:0] mul_high_s1;
  reg signed [P_W-1:0] mul_sum_s2;

  wire signed [LOW_W:0] mul_w_low = {1'b0, mul_wide[LOW_W-1:0]};
  wire signed [HIGH_W-1:0] mul_w_high = mul_wide[WIDE_W-1:LOW_W];
  wire signed [P_W-1:0] mul_low_ext = {
    {(HIGH_W - 1) {mul_low_s1[LOW_W+NARROW_W]}}, mul_low_s1
  };
  wire signed [P_W-1:0] mul_high_ext = {mul_high_s1, {LOW_W{1'b0}}};

  always @(posedge clk) begin
    mul_low_s1  <= mul_w_low * mul_narrow;
    mul_high_s1 <= mul_w_high * mul_narrow;
    mul_sum_s2  <= mul_high_ext + mul_low_ext;
  end

  assign result = mul_sum_s2;

endmodule
