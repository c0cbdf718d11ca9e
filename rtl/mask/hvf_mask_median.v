module hvf_mask_median (
    clk,
    rst_n,
    in_valid,
    in_token,
    in_hist,
    in_n0,
    in_mult,
    out_valid,
    out_token,
    out_thr
);

  // shared include files, not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CNT_W = HVF_SBCH_W;
  localparam integer BIN_W = $clog2(HVF_HIST_BINS);
  localparam integer SHIFT_MAX = (HVF_HIST_BINS - 1) / 2 + HVF_HIST_OFFSET / 2 - 1;
  localparam integer THR_W = HVF_MULT_W + 2 + SHIFT_MAX;
  localparam integer SHIFT_W = $clog2(SHIFT_MAX + 1);
  localparam integer LEVELS = BIN_W;
  localparam integer HIST_W = HVF_HIST_BINS * CNT_W;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire in_token;
  input wire [HIST_W-1:0] in_hist;
  input wire [CNT_W-1:0] in_n0;
  input wire [HVF_MULT_W-1:0] in_mult;
  output wire out_valid;
  output wire out_token;
  output wire [THR_W-1:0] out_thr;

  // stage controls: valid, token, mult and target ride along
  localparam integer CTL_W = 1 + HVF_MULT_W + CNT_W;
  localparam integer STAGES = 6;

  reg  [ STAGES:0] med_valid_q;
  reg  [CTL_W-1:0] med_ctl_q                                                       [0:STAGES];
  wire [CNT_W-1:0] med_target_in = (in_n0 >> 1) + {{(CNT_W - 1) {1'b0}}, in_n0[0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      med_valid_q <= {(STAGES + 1) {1'b0}};
    end else begin
      med_valid_q <= {med_valid_q[STAGES-1:0], in_valid};
    end
  end

  integer stage;
  always @(posedge clk) begin
    med_ctl_q[0] <= {in_token, in_mult, med_target_in};
    for (stage = 1; stage <= STAGES; stage = stage + 1) begin
      med_ctl_q[stage] <= med_ctl_q[stage-1];
    end
  end

  // prefix sum over the bins, two levels per stage
  reg [HIST_W-1:0] med_sum_q[0:3];
  reg [HIST_W-1:0] med_lvl_a;
  reg [HIST_W-1:0] med_lvl_b;
  reg [HIST_W-1:0] med_next[1:3];
  integer part;
  integer bin;
  integer level;

  always @(posedge clk) begin
    med_sum_q[0] <= in_hist;
  end

  always @(*) begin
    med_lvl_a = {HIST_W{1'b0}};
    med_lvl_b = {HIST_W{1'b0}};
    for (part = 1; part <= 3; part = part + 1) begin
      med_lvl_a = med_sum_q[part-1];
      for (level = 2 * (part - 1); level < 2 * part; level = level + 1) begin
        med_lvl_b = med_lvl_a;
        for (bin = 0; bin < HVF_HIST_BINS; bin = bin + 1) begin
          if (level < LEVELS && bin >= (1 << level)) begin
            med_lvl_b[bin*CNT_W+:CNT_W] = med_lvl_a[bin*CNT_W+:CNT_W] +
                med_lvl_a[(bin-(1<<level))*CNT_W+:CNT_W];
          end
        end
        med_lvl_a = med_lvl_b;
      end
      med_next[part] = med_lvl_a;
    end
  end

  always @(posedge clk) begin
    med_sum_q[1] <= med_next[1];
    med_sum_q[2] <= med_next[2];
    med_sum_q[3] <= med_next[3];
  end

  // bins whose running count reaches half of the unmasked channels
  wire [CNT_W-1:0] med_target_s4 = med_ctl_q[3][CNT_W-1:0];
  reg [HVF_HIST_BINS-1:0] med_reach_s5;
  always @(posedge clk) begin
    for (bin = 0; bin < HVF_HIST_BINS; bin = bin + 1) begin
      med_reach_s5[bin] <= (med_sum_q[3][bin*CNT_W+:CNT_W] >= med_target_s4);
    end
  end

  // lowest such bin
  reg [BIN_W-1:0] med_bin_s5;
  reg [BIN_W-1:0] med_bin_s6;
  always @(*) begin
    med_bin_s5 = {BIN_W{1'b1}};
    for (bin = HVF_HIST_BINS - 1; bin >= 0; bin = bin - 1) begin
      if (med_reach_s5[bin]) med_bin_s5 = bin[BIN_W-1:0];
    end
  end

  always @(posedge clk) begin
    med_bin_s6 <= med_bin_s5;
  end

  // threshold MASK_MULT * M with M = (2 + m mod 2) << (m / 2 + offset / 2 - 1)
  localparam integer SHIFT_BASE_INT = HVF_HIST_OFFSET / 2 - 1;
  localparam [SHIFT_W-1:0] SHIFT_BASE = SHIFT_BASE_INT[SHIFT_W-1:0];
  wire [HVF_MULT_W-1:0] med_mult_s6 = med_ctl_q[5][CNT_W+:HVF_MULT_W];
  wire [HVF_MULT_W+1:0] med_scaled_s6 = {1'b0, med_mult_s6, 1'b0} +
      (med_bin_s6[0] ? {2'b00, med_mult_s6} : {(HVF_MULT_W + 2) {1'b0}});
  wire [SHIFT_W-1:0] med_shift_s6 = {{(SHIFT_W - BIN_W + 1) {1'b0}}, med_bin_s6[BIN_W-1:1]} +
      SHIFT_BASE;
  reg [THR_W-1:0] med_thr_s7;

  always @(posedge clk) begin
    med_thr_s7 <= {{(THR_W - HVF_MULT_W - 2) {1'b0}}, med_scaled_s6} << med_shift_s6;
  end

  assign out_valid = med_valid_q[STAGES];
  assign out_token = med_ctl_q[STAGES][CTL_W-1];
  assign out_thr   = med_thr_s7;

endmodule
