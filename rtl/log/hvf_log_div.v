module hvf_log_div #(
    parameter integer NUM_W = 75,
    parameter integer DEN_W = 63
) (
    clk,
    in_num,
    in_neg,
    in_den,
    out_tau
);

  // shared include files, not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire [NUM_W-1:0] in_num;
  input wire in_neg;
  input wire [DEN_W-1:0] in_den;
  output wire [HVF_TAU_W-1:0] out_tau;

  localparam integer MANT_W = 24;
  localparam integer REM_W = MANT_W + 1;
  localparam integer QUOT_W = 28;
  localparam integer STEP_BITS = 4;
  localparam integer STEPS = QUOT_W / STEP_BITS;
  localparam integer NUM_EXP_W = $clog2(NUM_W);
  localparam integer DEN_EXP_W = $clog2(DEN_W);
  localparam integer NUM_PAD_W = NUM_W + MANT_W;
  localparam integer DEN_PAD_W = DEN_W + MANT_W;
  localparam integer NUM_TOP_INT = NUM_W - 1;
  localparam integer DEN_TOP_INT = DEN_W - 1;
  localparam [NUM_EXP_W-1:0] NUM_TOP = NUM_TOP_INT[NUM_EXP_W-1:0];
  localparam [DEN_EXP_W-1:0] DEN_TOP = DEN_TOP_INT[DEN_EXP_W-1:0];

  // the quotient q = floor(2^(QUOT_W-1) num_m / den_m) lies in [2^(QUOT_W-2), 2^QUOT_W),
  // and 2^(TAU_FRAC+1) tau = q 2^(e_num - e_den + TAU_FRAC + 1 - QUOT_W), one bit kept for rounding
  localparam integer LEFT_W = HVF_TAU_W + 1 - QUOT_W;
  localparam integer WIDE_W = QUOT_W + LEFT_W;
  localparam integer SHIFT_W = $clog2(NUM_W + DEN_W + WIDE_W) + 2;
  localparam integer SHIFT_BASE = LEFT_W + QUOT_W - HVF_TAU_FRAC - 1;
  localparam [HVF_TAU_W-2:0] MAG_MAX = {(HVF_TAU_W - 1) {1'b1}};

  // leading ones
  reg [NUM_EXP_W-1:0] div_num_lead;
  reg [DEN_EXP_W-1:0] div_den_lead;
  integer num_bit;
  integer den_bit;

  always @(*) begin
    div_num_lead = {NUM_EXP_W{1'b0}};
    for (num_bit = 0; num_bit < NUM_W; num_bit = num_bit + 1) begin
      if (in_num[num_bit]) begin
        div_num_lead = num_bit[NUM_EXP_W-1:0];
      end
    end
  end

  always @(*) begin
    div_den_lead = {DEN_EXP_W{1'b0}};
    for (den_bit = 0; den_bit < DEN_W; den_bit = den_bit + 1) begin
      if (in_den[den_bit]) begin
        div_den_lead = den_bit[DEN_EXP_W-1:0];
      end
    end
  end

  reg [NUM_W-1:0] div_num_s1;
  reg [DEN_W-1:0] div_den_s1;
  reg [NUM_EXP_W-1:0] div_num_exp_s1;
  reg [DEN_EXP_W-1:0] div_den_exp_s1;
  reg div_neg_s1;

  always @(posedge clk) begin
    div_num_s1     <= in_num;
    div_den_s1     <= in_den;
    div_num_exp_s1 <= div_num_lead;
    div_den_exp_s1 <= div_den_lead;
    div_neg_s1     <= in_neg;
  end

  // normalize to MANT_W bits, the bits below are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_PAD_W-1:0] div_num_normal = {div_num_s1, {MANT_W{1'b0}}} << (NUM_TOP - div_num_exp_s1);
  wire [DEN_PAD_W-1:0] div_den_normal = {div_den_s1, {MANT_W{1'b0}}} << (DEN_TOP - div_den_exp_s1);
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [SHIFT_W-1:0] div_shift = SHIFT_BASE[SHIFT_W-1:0] -
      {{(SHIFT_W - NUM_EXP_W) {1'b0}}, div_num_exp_s1} +
      {{(SHIFT_W - DEN_EXP_W) {1'b0}}, div_den_exp_s1};

  reg [REM_W-1:0] div_rem_s2;
  reg [MANT_W-1:0] div_den_s2;
  reg [SHIFT_W-1:0] div_shift_s2;
  reg div_neg_s2;

  always @(posedge clk) begin
    div_rem_s2   <= {1'b0, div_num_normal[NUM_PAD_W-1-:MANT_W]};
    div_den_s2   <= div_den_normal[DEN_PAD_W-1-:MANT_W];
    div_shift_s2 <= div_shift;
    div_neg_s2   <= div_neg_s1;
  end

  // restoring division, STEP_BITS quotient bits per stage
  wire [(STEPS+1)*REM_W-1:0] div_rem_chain;
  wire [(STEPS+1)*MANT_W-1:0] div_den_chain;
  wire [(STEPS+1)*QUOT_W-1:0] div_quot_chain;
  wire [(STEPS+1)*SHIFT_W-1:0] div_shift_chain;
  wire [STEPS:0] div_neg_chain;

  assign div_rem_chain[REM_W-1:0] = div_rem_s2;
  assign div_den_chain[MANT_W-1:0] = div_den_s2;
  assign div_quot_chain[QUOT_W-1:0] = {QUOT_W{1'b0}};
  assign div_shift_chain[SHIFT_W-1:0] = div_shift_s2;
  assign div_neg_chain[0] = div_neg_s2;

  genvar step;
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_step
      reg [REM_W-1:0] rem_next;
      reg [QUOT_W-1:0] quot_next;
      reg [REM_W:0] difference;
      reg [REM_W-1:0] rem_q;
      reg [MANT_W-1:0] den_q;
      reg [QUOT_W-1:0] quot_q;
      reg [SHIFT_W-1:0] shift_q;
      reg neg_q;
      integer bit_index;

      always @(*) begin
        rem_next  = div_rem_chain[step*REM_W+:REM_W];
        quot_next = div_quot_chain[step*QUOT_W+:QUOT_W];
        for (bit_index = 0; bit_index < STEP_BITS; bit_index = bit_index + 1) begin
          difference = {1'b0, rem_next} - {2'b00, div_den_chain[step*MANT_W+:MANT_W]};
          quot_next  = {quot_next[QUOT_W-2:0], ~difference[REM_W]};
          if (!difference[REM_W]) begin
            rem_next = difference[REM_W-1:0];
          end
          rem_next = {rem_next[REM_W-2:0], 1'b0};
        end
      end

      always @(posedge clk) begin
        rem_q   <= rem_next;
        den_q   <= div_den_chain[step*MANT_W+:MANT_W];
        quot_q  <= quot_next;
        shift_q <= div_shift_chain[step*SHIFT_W+:SHIFT_W];
        neg_q   <= div_neg_chain[step];
      end

      assign div_rem_chain[(step+1)*REM_W+:REM_W] = rem_q;
      assign div_den_chain[(step+1)*MANT_W+:MANT_W] = den_q;
      assign div_quot_chain[(step+1)*QUOT_W+:QUOT_W] = quot_q;
      assign div_shift_chain[(step+1)*SHIFT_W+:SHIFT_W] = shift_q;
      assign div_neg_chain[step+1] = neg_q;
    end
  endgenerate

  // the last remainder is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REM_W-1:0] div_rem_last = div_rem_chain[STEPS*REM_W+:REM_W];
  wire [MANT_W-1:0] div_den_last = div_den_chain[STEPS*MANT_W+:MANT_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QUOT_W-1:0] div_quot = div_quot_chain[STEPS*QUOT_W+:QUOT_W];
  wire signed [SHIFT_W-1:0] div_shift_last = div_shift_chain[STEPS*SHIFT_W+:SHIFT_W];
  wire div_neg_last = div_neg_chain[STEPS];

  // align with one rounding bit
  wire [WIDE_W-1:0] div_wide = {div_quot, {LEFT_W{1'b0}}};
  wire div_over = div_shift_last < 0;

  reg [WIDE_W-1:0] div_aligned_s3;
  reg div_over_s3;
  reg div_neg_s3;

  always @(posedge clk) begin
    div_aligned_s3 <= div_wide >> div_shift_last;
    div_over_s3    <= div_over;
    div_neg_s3     <= div_neg_last;
  end

  // round and saturate the magnitude
  // the rounding bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WIDE_W-1:0] div_rounded = div_aligned_s3 + {{(WIDE_W - 1) {1'b0}}, 1'b1};
  /* verilator lint_on UNUSEDSIGNAL */
  wire div_big = |div_rounded[WIDE_W-1:HVF_TAU_W];

  reg [HVF_TAU_W-2:0] div_mag_s4;
  reg div_neg_s4;

  always @(posedge clk) begin
    div_mag_s4 <= (div_over_s3 | div_big) ? MAG_MAX : div_rounded[HVF_TAU_W-1:1];
    div_neg_s4 <= div_neg_s3;
  end

  // sign
  reg [HVF_TAU_W-1:0] div_tau_s5;

  always @(posedge clk) begin
    div_tau_s5 <= div_neg_s4 ? -{1'b0, div_mag_s4} : {1'b0, div_mag_s4};
  end

  assign out_tau = div_tau_s5;

endmodule
