module hvf_fit_fpdiv #(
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
    busy,
    out_valid,
    out_tag,
    out_value
);

  localparam integer FP_W = 1 + EXP_W + MANT_W;
  localparam integer QUO_W = MANT_W + 1;
  localparam integer STEP_W = $clog2(QUO_W + 1);
  localparam integer QUO_STEPS = QUO_W;
  localparam [STEP_W-1:0] STEP_LAST = QUO_STEPS[STEP_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [TAG_W-1:0] in_tag;
  input wire [FP_W-1:0] in_a;
  input wire [FP_W-1:0] in_b;
  output wire busy;
  output wire out_valid;
  output wire [TAG_W-1:0] out_tag;
  output wire [FP_W-1:0] out_value;

  // restoring division, one quotient bit per cycle
  reg fpd_busy_q;
  reg fpd_done_q;
  reg [STEP_W-1:0] fpd_step_q;
  reg [TAG_W-1:0] fpd_tag_q;
  reg fpd_sign_q;
  reg fpd_zero_q;
  reg [EXP_W-1:0] fpd_exp_q;
  reg [MANT_W-1:0] fpd_divisor_q;
  reg [MANT_W:0] fpd_rem_q;
  // the top quotient bit is read from the next value
  /* verilator lint_off UNUSEDSIGNAL */
  reg [QUO_W-1:0] fpd_quo_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [FP_W-1:0] fpd_value_q;

  wire [MANT_W:0] fpd_trial = fpd_rem_q - {1'b0, fpd_divisor_q};
  wire fpd_bit = ~fpd_trial[MANT_W];
  // the remainder stays below the divisor
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MANT_W:0] fpd_rem_next = fpd_bit ? fpd_trial : fpd_rem_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QUO_W-1:0] fpd_quo_next = {fpd_quo_q[QUO_W-2:0], fpd_bit};
  wire fpd_last = (fpd_step_q == STEP_LAST - 1'b1);

  // a quotient below two drops one place
  wire fpd_top = fpd_quo_next[QUO_W-1];
  wire [MANT_W-1:0] fpd_mant = fpd_top ? fpd_quo_next[QUO_W-1:1] : fpd_quo_next[MANT_W-1:0];
  wire [EXP_W-1:0] fpd_exp = fpd_exp_q - {{(EXP_W - 1) {1'b0}}, ~fpd_top};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fpd_busy_q <= 1'b0;
      fpd_done_q <= 1'b0;
      fpd_step_q <= {STEP_W{1'b0}};
    end else begin
      fpd_done_q <= fpd_busy_q & fpd_last;
      if (in_valid & ~fpd_busy_q) begin
        fpd_busy_q <= 1'b1;
        fpd_step_q <= {STEP_W{1'b0}};
      end else if (fpd_busy_q) begin
        fpd_step_q <= fpd_step_q + 1'b1;
        if (fpd_last) begin
          fpd_busy_q <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid & ~fpd_busy_q) begin
      fpd_tag_q     <= in_tag;
      fpd_sign_q    <= in_a[FP_W-1] ^ in_b[FP_W-1];
      fpd_zero_q    <= ~|in_a[MANT_W-1:0] | ~|in_b[MANT_W-1:0];
      fpd_exp_q     <= in_a[MANT_W+:EXP_W] - in_b[MANT_W+:EXP_W];
      fpd_divisor_q <= in_b[MANT_W-1:0];
      fpd_rem_q     <= {1'b0, in_a[MANT_W-1:0]};
      fpd_quo_q     <= {QUO_W{1'b0}};
    end else if (fpd_busy_q) begin
      fpd_rem_q <= {fpd_rem_next[MANT_W-1:0], 1'b0};
      fpd_quo_q <= fpd_quo_next;
      if (fpd_last) begin
        fpd_value_q <= fpd_zero_q ? {FP_W{1'b0}} : {fpd_sign_q, fpd_exp, fpd_mant};
      end
    end
  end

  assign busy      = fpd_busy_q;
  assign out_valid = fpd_done_q;
  assign out_tag   = fpd_tag_q;
  assign out_value = fpd_value_q;

endmodule
