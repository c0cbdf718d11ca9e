module hvf_mask_mul #(
    parameter integer A_W = 16,
    parameter integer B_W = 32,
    parameter integer PIECE_W = 16,
    parameter integer SIGNED_B = 0
) (
    clk,
    a,
    b,
    p
);

  // b is cut into PIECE_W-bit pieces, at most four
  localparam integer PIECES = (B_W + PIECE_W - 1) / PIECE_W;
  localparam integer B_PAD_W = 4 * PIECE_W;
  localparam integer PP_W = A_W + PIECE_W;
  localparam integer PAIR_W = PP_W + PIECE_W;
  localparam integer P_W = A_W + B_W;

  input wire clk;
  input wire [A_W-1:0] a;
  input wire [B_W-1:0] b;
  output wire [P_W-1:0] p;

  // a width that needs a fifth piece stops elaboration on a missing module
  generate
    if (PIECES > 4) begin : g_too_wide
      hvf_mask_mul_b_wider_than_four_pieces u_check ();
    end
  endgenerate

  // A signed b is extended over all four pieces and its top piece is taken as signed. The
  // sums below then wrap to the two's complement product.
  // the sign and the top product go unused when b is unsigned
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      mul_b_sign = (SIGNED_B != 0) & b[B_W-1];
  wire        [B_PAD_W-1:0] mul_b_pad = {{(B_PAD_W - B_W) {mul_b_sign}}, b};
  wire signed [      A_W:0] mul_a_signed = {1'b0, a};
  wire signed [PIECE_W-1:0] mul_top_signed = mul_b_pad[3*PIECE_W+:PIECE_W];
  wire signed [     PP_W:0] mul_top_pp = mul_a_signed * mul_top_signed;
  /* verilator lint_on UNUSEDSIGNAL */

  // partial products
  reg         [   PP_W-1:0] mul_pp_s1                                       [0:3];
  integer                   piece;
  always @(posedge clk) begin
    for (piece = 0; piece < 4; piece = piece + 1) begin
      if (SIGNED_B != 0 && piece == 3) begin
        mul_pp_s1[piece] <= mul_top_pp[PP_W-1:0];
      end else if (piece < PIECES || SIGNED_B != 0) begin
        mul_pp_s1[piece] <= a * mul_b_pad[piece*PIECE_W+:PIECE_W];
      end else begin
        mul_pp_s1[piece] <= {PP_W{1'b0}};
      end
    end
  end

  // pairs; the low piece of each pair passes through
  reg [PAIR_W-1:0] mul_lo_s2;
  reg [PAIR_W-1:0] mul_hi_s2;
  always @(posedge clk) begin
    mul_lo_s2 <= {{PIECE_W{1'b0}}, mul_pp_s1[0]} + {mul_pp_s1[1], {PIECE_W{1'b0}}};
    mul_hi_s2 <= {{PIECE_W{1'b0}}, mul_pp_s1[2]} + {mul_pp_s1[3], {PIECE_W{1'b0}}};
  end

  // formed at the width of four pieces, the bits above P_W stay zero
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PAIR_W+2*PIECE_W-1:0] mul_p_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  always @(posedge clk) begin
    mul_p_s3 <= {{(2 * PIECE_W) {1'b0}}, mul_lo_s2} + {mul_hi_s2, {(2 * PIECE_W) {1'b0}}};
  end

  assign p = mul_p_s3[P_W-1:0];

endmodule
