module hvf_fit_root #(
    parameter integer MANT_W = 26,
    parameter integer EXP_W  = 12,
    parameter integer OUT_W  = 32
) (
    clk,
    rst_n,
    in_valid,
    in_value,
    out_valid,
    out_value
);

  // shared include files, not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FP_W = 1 + EXP_W + MANT_W;
  localparam integer LOG_W = HVF_LOG_FRAC + EXP_W + 2;
  localparam integer HALF_W = LOG_W - 1;
  localparam integer LOG_DELAY = 5;
  localparam integer MANT_TOP_INT = MANT_W - 1;
  localparam [EXP_W-1:0] MANT_TOP = MANT_TOP_INT[EXP_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [FP_W-1:0] in_value;
  output wire out_valid;
  output wire [OUT_W-1:0] out_value;

  // square root as exp2(log2(v) / 2); zero and negative values give zero
  reg rt_valid_s1;
  reg rt_zero_s1;
  reg [EXP_W-1:0] rt_exp_s1;
  reg [MANT_W-1:0] rt_mant_s1;
  reg rt_zero_d[1:LOG_DELAY];
  reg [EXP_W-1:0] rt_exp_d[1:LOG_DELAY];
  reg rt_valid_half;
  reg rt_zero_half;
  reg [HALF_W-1:0] rt_half;
  reg rt_zero_e[1:3];

  integer stage;

  wire rt_log_valid;
  wire [HVF_LOG_W-1:0] rt_log_mant;

  /* verilator lint_off PINCONNECTEMPTY */
  hvf_log2 #(
      .IN_W(MANT_W)
  ) u_log2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rt_valid_s1),
      .in_data  (rt_mant_s1),
      .out_valid(rt_log_valid),
      .out_data (rt_log_mant),
      .out_fine ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // log2 v = log2 m + e - 25, halved
  wire signed [EXP_W:0] rt_exp_unbiased = $signed(
      {rt_exp_d[LOG_DELAY][EXP_W-1], rt_exp_d[LOG_DELAY]}
  ) - $signed(
      {1'b0, MANT_TOP}
  );
  // the halving drops the lowest bit
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [LOG_W-1:0] rt_log = $signed(
      {{(LOG_W - HVF_LOG_W) {1'b0}}, rt_log_mant}
  ) + $signed(
      {rt_exp_unbiased, {HVF_LOG_FRAC{1'b0}}}
  );
  /* verilator lint_on UNUSEDSIGNAL */

  wire rt_exp_valid;
  wire [HVF_WM_W-1:0] rt_root_mant;
  wire [EXP_W-1:0] rt_root_exp;

  hvf_exp2 #(
      .IN_W (HALF_W),
      .EXP_W(EXP_W)
  ) u_exp2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rt_valid_half),
      .in_data  (rt_half),
      .out_valid(rt_exp_valid),
      .out_mant (rt_root_mant),
      .out_exp  (rt_root_exp)
  );

  // back to a floating value, then to 16 fraction bits
  wire [MANT_W-1:0] rt_root_wide = {rt_root_mant, {(MANT_W - HVF_WM_W) {1'b0}}};
  wire [  FP_W-1:0] rt_root_fp = rt_zero_e[3] ? {FP_W{1'b0}} : {1'b0, rt_root_exp, rt_root_wide};

  /* verilator lint_off PINCONNECTEMPTY */
  hvf_fit_fromfp #(
      .MANT_W(MANT_W),
      .EXP_W (EXP_W),
      .OUT_W (OUT_W),
      .TAG_W (1)
  ) u_fromfp (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (rt_exp_valid),
      .in_tag     (1'b0),
      .in_value   (rt_root_fp),
      .in_frac    (5'd16),
      .in_unsigned(1'b1),
      .out_valid  (out_valid),
      .out_tag    (),
      .out_value  (out_value)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_valid_s1   <= 1'b0;
      rt_valid_half <= 1'b0;
    end else begin
      rt_valid_s1   <= in_valid;
      rt_valid_half <= rt_log_valid;
    end
  end

  always @(posedge clk) begin
    rt_zero_s1   <= in_value[FP_W-1] | ~|in_value[MANT_W-1:0];
    rt_exp_s1    <= in_value[MANT_W+:EXP_W];
    rt_mant_s1   <= in_value[MANT_W-1:0];
    rt_zero_d[1] <= rt_zero_s1;
    rt_exp_d[1]  <= rt_exp_s1;
    for (stage = 2; stage <= LOG_DELAY; stage = stage + 1) begin
      rt_zero_d[stage] <= rt_zero_d[stage-1];
      rt_exp_d[stage]  <= rt_exp_d[stage-1];
    end
    rt_zero_half <= rt_zero_d[LOG_DELAY];
    rt_half      <= rt_log[LOG_W-1:1];
    rt_zero_e[1] <= rt_zero_half;
    rt_zero_e[2] <= rt_zero_e[1];
    rt_zero_e[3] <= rt_zero_e[2];
  end

endmodule
