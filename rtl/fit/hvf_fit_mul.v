module hvf_fit_mul #(
    parameter integer A_W = 32,
    parameter integer B_W = 18
) (
    input  wire                      clk,
    input  wire signed [    A_W-1:0] multiplicand,
    input  wire signed [    B_W-1:0] multiplier,
    output wire signed [A_W+B_W-1:0] result
);

  localparam integer LOW_W = 16;
  localparam integer HIGH_W = A_W - LOW_W;
  localparam integer P_W = A_W + B_W;

  // two partial products, then their sum
  reg signed [LOW_W+B_W:0] mul_low_s1;
  reg signed [HIGH_W+B_W-1:0] mul_high_s1;
  reg signed [P_W-1:0] mul_sum_s2;

  wire signed [LOW_W:0] mul_a_low = {1'b0, multiplicand[LOW_W-1:0]};
  wire signed [HIGH_W-1:0] mul_a_high = multiplicand[A_W-1:LOW_W];
  wire signed [P_W-1:0] mul_low_ext = {
    {(P_W - LOW_W - B_W - 1) {mul_low_s1[LOW_W+B_W]}}, mul_low_s1
  };
  wire signed [P_W-1:0] mul_high_ext = {mul_high_s1, {LOW_W{1'b0}}};

  always @(posedge clk) begin
    mul_low_s1  <= mul_a_low * multiplier;
    mul_high_s1 <= mul_a_high * multiplier;
    mul_sum_s2  <= mul_high_ext + mul_low_ext;
  end

  assign result = mul_sum_s2;

endmodule
