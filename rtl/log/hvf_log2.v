module hvf_log2 #(
    parameter integer IN_W = 96
) (
    clk,
    rst_n,
    in_valid,
    in_data,
    out_valid,
    out_data,
    out_fine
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
  output wire [HVF_LOG_W-1:0] out_data;
  output wire [HVF_Y_W-1:0] out_fine;

  localparam integer EXP_W = $clog2(IN_W);
  localparam integer FRAC_W = 21;
  localparam integer SEG_W = 5;
  localparam integer OFFSET_W = FRAC_W - SEG_W;
  localparam integer OFFSET_HI_W = 12;
  localparam integer C0_W = 26;
  localparam integer C1_W = 18;
  localparam integer C2_W = 14;
  localparam integer SQUARE_W = 2 * OFFSET_HI_W;
  localparam integer SQUARE_HI_W = 12;
  localparam integer P1_W = C1_W + OFFSET_W;
  localparam integer P2_W = C2_W + SQUARE_HI_W;
  localparam integer SUM_W = C0_W + 2;
  // product alignment to the c0 scale of 2^-26
  localparam integer P1_SHIFT = 12;
  localparam integer P2_SHIFT = 10;
  localparam integer ROUND_SHIFT = C0_W - HVF_LOG_FRAC;
  localparam [SUM_W-1:0] ROUND_HALF = 1 << (ROUND_SHIFT - 1);
  localparam integer FINE_SHIFT = C0_W - HVF_Y_FRAC;
  localparam [SUM_W-1:0] FINE_HALF = 1 << (FINE_SHIFT - 1);
  localparam integer EXP_TOP_INT = IN_W - 1;
  localparam [EXP_W-1:0] EXP_TOP = EXP_TOP_INT[EXP_W-1:0];
  localparam integer PAD_W = IN_W + FRAC_W;
  // inputs near 2^128 round up to 128, one past the signed range
  localparam integer SATURATE = (IN_W >= (1 << (HVF_LOG_W - HVF_LOG_FRAC - 1))) ? 1 : 0;
  localparam [HVF_LOG_W-1:0] RESULT_MAX = {1'b0, {(HVF_LOG_W - 1) {1'b1}}};
  localparam [HVF_Y_W-1:0] FINE_MAX = {1'b0, {(HVF_Y_W - 1) {1'b1}}};

  reg                       log2_valid_s1;
  reg     [       IN_W-1:0] log2_data_s1;
  reg     [      EXP_W-1:0] log2_exp_s1;
  reg                       log2_valid_s2;
  reg     [      EXP_W-1:0] log2_exp_s2;
  reg     [     FRAC_W-1:0] log2_frac_s2;
  reg                       log2_valid_s3;
  reg     [      EXP_W-1:0] log2_exp_s3;
  reg     [       C0_W-1:0] log2_c0_s3;
  reg     [       C1_W-1:0] log2_c1_s3;
  reg     [       C2_W-1:0] log2_c2_s3;
  reg     [   OFFSET_W-1:0] log2_offset_s3;
  reg     [SQUARE_HI_W-1:0] log2_square_s3;
  reg                       log2_valid_s4;
  reg     [      EXP_W-1:0] log2_exp_s4;
  reg     [       C0_W-1:0] log2_c0_s4;
  // low bits are truncated
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [       P1_W-1:0] log2_p1_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  // low bits are truncated
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [       P2_W-1:0] log2_p2_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                       log2_valid_s5;
  reg     [  HVF_LOG_W-1:0] log2_result_s5;
  reg     [    HVF_Y_W-1:0] log2_fine_s5;

  // leading one
  reg     [      EXP_W-1:0] log2_lead;
  integer                   bit_index;
  always @(*) begin
    log2_lead = {EXP_W{1'b0}};
    for (bit_index = 0; bit_index < IN_W; bit_index = bit_index + 1) begin
      if (in_data[bit_index]) begin
        log2_lead = bit_index[EXP_W-1:0];
      end
    end
  end

  // normalize
  wire [      PAD_W-1:0] log2_padded = {log2_data_s1, {FRAC_W{1'b0}}};
  wire [      EXP_W-1:0] log2_shift = EXP_TOP - log2_exp_s1;
  // low bits are truncated
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      PAD_W-1:0] log2_normal = log2_padded << log2_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  // segment table and offset square
  wire [       C0_W-1:0] log2_c0;
  wire [       C1_W-1:0] log2_c1;
  wire [       C2_W-1:0] log2_c2;
  wire [OFFSET_HI_W-1:0] log2_offset_hi = log2_frac_s2[OFFSET_W-1-:OFFSET_HI_W];
  // low bits are truncated
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   SQUARE_W-1:0] log2_square = log2_offset_hi * log2_offset_hi;
  /* verilator lint_on UNUSEDSIGNAL */

  hvf_log2_rom u_rom (
      .seg(log2_frac_s2[FRAC_W-1-:SEG_W]),
      .c0 (log2_c0),
      .c1 (log2_c1),
      .c2 (log2_c2)
  );

  // sum and round
  wire [      SUM_W-1:0] log2_sum = {2'b00, log2_c0_s4} +
      {{(SUM_W - P1_W + P1_SHIFT) {1'b0}}, log2_p1_s4[P1_W-1:P1_SHIFT]} -
      {{(SUM_W - P2_W + P2_SHIFT) {1'b0}}, log2_p2_s4[P2_W-1:P2_SHIFT]};
  // low bits are truncated
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] log2_rounded = log2_sum + ROUND_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [HVF_LOG_W-1:0] log2_frac_out = {
    {(HVF_LOG_W - SUM_W + ROUND_SHIFT) {1'b0}}, log2_rounded[SUM_W-1:ROUND_SHIFT]
  };
  wire [HVF_LOG_W-1:0] log2_int_out = {
    {(HVF_LOG_W - HVF_LOG_FRAC - EXP_W) {1'b0}}, log2_exp_s4, {HVF_LOG_FRAC{1'b0}}
  };

  // the same sum rounded to the fraction bits of y
  // low bits are truncated
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] log2_rounded_fine = log2_sum + FINE_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [HVF_Y_W-1:0] log2_frac_fine = {
    {(HVF_Y_W - SUM_W + FINE_SHIFT) {1'b0}}, log2_rounded_fine[SUM_W-1:FINE_SHIFT]
  };
  wire [HVF_Y_W-1:0] log2_int_fine = {
    {(HVF_Y_W - HVF_Y_FRAC - EXP_W) {1'b0}}, log2_exp_s4, {HVF_Y_FRAC{1'b0}}
  };

  wire [HVF_LOG_W-1:0] log2_result = log2_int_out + log2_frac_out;
  wire [HVF_Y_W-1:0] log2_fine = log2_int_fine + log2_frac_fine;
  wire log2_over = (SATURATE != 0) & log2_result[HVF_LOG_W-1];
  wire log2_fine_over = (SATURATE != 0) & log2_fine[HVF_Y_W-1];

  // valid chain
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log2_valid_s1 <= 1'b0;
      log2_valid_s2 <= 1'b0;
      log2_valid_s3 <= 1'b0;
      log2_valid_s4 <= 1'b0;
      log2_valid_s5 <= 1'b0;
    end else begin
      log2_valid_s1 <= in_valid;
      log2_valid_s2 <= log2_valid_s1;
      log2_valid_s3 <= log2_valid_s2;
      log2_valid_s4 <= log2_valid_s3;
      log2_valid_s5 <= log2_valid_s4;
    end
  end

  // datapath
  always @(posedge clk) begin
    log2_data_s1   <= in_data;
    log2_exp_s1    <= log2_lead;

    log2_exp_s2    <= log2_exp_s1;
    log2_frac_s2   <= log2_normal[PAD_W-2-:FRAC_W];

    log2_exp_s3    <= log2_exp_s2;
    log2_c0_s3     <= log2_c0;
    log2_c1_s3     <= log2_c1;
    log2_c2_s3     <= log2_c2;
    log2_offset_s3 <= log2_frac_s2[OFFSET_W-1:0];
    log2_square_s3 <= log2_square[SQUARE_W-1-:SQUARE_HI_W];

    log2_exp_s4    <= log2_exp_s3;
    log2_c0_s4     <= log2_c0_s3;
    log2_p1_s4     <= log2_c1_s3 * log2_offset_s3;
    log2_p2_s4     <= log2_c2_s3 * log2_square_s3;

    log2_result_s5 <= log2_over ? RESULT_MAX : log2_result;
    log2_fine_s5   <= log2_fine_over ? FINE_MAX : log2_fine;
  end

  assign out_valid = log2_valid_s5;
  assign out_data  = log2_result_s5;
  assign out_fine  = log2_fine_s5;

endmodule
