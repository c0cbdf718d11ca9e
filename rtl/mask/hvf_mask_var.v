module hvf_mask_var (
    clk,
    n_in,
    s2_in,
    s1_in,
    v_out
);

  // shared include files, not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NS2_W = HVF_N_W + HVF_SQS_W;
  localparam integer S1SQ_W = 2 * HVF_OFS_W;

  input wire clk;
  input wire [HVF_N_W-1:0] n_in;
  input wire [HVF_SQS_W-1:0] s2_in;
  input wire [HVF_OFS_W-1:0] s1_in;
  output wire [HVF_V_W-1:0] v_out;

  wire [ NS2_W-1:0] var_ns2_s3;
  wire [S1SQ_W-1:0] var_s1sq_s3;

  // short pieces keep each partial product short
  hvf_mask_mul #(
      .A_W    (HVF_N_W),
      .B_W    (HVF_SQS_W),
      .PIECE_W(8)
  ) u_ns2 (
      .clk(clk),
      .a  (n_in),
      .b  (s2_in),
      .p  (var_ns2_s3)
  );

  hvf_mask_mul #(
      .A_W    (HVF_OFS_W),
      .B_W    (HVF_OFS_W),
      .PIECE_W(8)
  ) u_s1sq (
      .clk(clk),
      .a  (s1_in),
      .b  (s1_in),
      .p  (var_s1sq_s3)
  );

  // N*S2 >= S1^2 for any set of N samples, so V fits unsigned and the top bits are zero
  localparam integer DIFF_W = (NS2_W > S1SQ_W) ? NS2_W : S1SQ_W;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DIFF_W-1:0] var_diff_s3 = {{(DIFF_W - NS2_W) {1'b0}}, var_ns2_s3} -
      {{(DIFF_W - S1SQ_W) {1'b0}}, var_s1sq_s3};
  /* verilator lint_on UNUSEDSIGNAL */
  reg [HVF_V_W-1:0] var_v_s4;

  always @(posedge clk) begin
    var_v_s4 <= var_diff_s3[HVF_V_W-1:0];
  end

  assign v_out = var_v_s4;

endmodule
