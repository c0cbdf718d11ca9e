module hvf_log_slice_sum #(
    parameter integer SLICES  = 8,
    parameter integer SLICE_W = 16,
    parameter integer TERM_W  = 48,
    parameter integer SUM_W   = 128
) (
    clk,
    in_terms,
    out_sum
);

  localparam integer LO_W = SUM_W - SUM_W / 2;
  localparam integer HI_W = SUM_W - LO_W;
  localparam integer LO_SUM_W = LO_W + $clog2(SLICES);

  input wire clk;
  input wire [SLICES*TERM_W-1:0] in_terms;
  output wire [SUM_W-1:0] out_sum;

  // Term i is signed and weighs 2^(SLICE_W i). The sum is taken modulo 2^SUM_W, where the
  // caller's result always lies, and is split at LO_W so that the low half carries into the
  // high half a cycle later.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SUM_W+TERM_W-1:0] sum_term_ext;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [SUM_W-1:0] sum_term_wide;
  reg [LO_SUM_W-1:0] sum_lo;
  reg [SLICES*HI_W-1:0] sum_hi;
  integer slice;

  always @(*) begin
    sum_lo = {LO_SUM_W{1'b0}};
    sum_hi = {(SLICES * HI_W) {1'b0}};
    for (slice = 0; slice < SLICES; slice = slice + 1) begin
      sum_term_ext = {{SUM_W{in_terms[slice*TERM_W+TERM_W-1]}},
                      in_terms[slice*TERM_W+:TERM_W]} << (slice * SLICE_W);
      sum_term_wide = sum_term_ext[SUM_W-1:0];
      sum_lo = sum_lo + {{(LO_SUM_W - LO_W) {1'b0}}, sum_term_wide[LO_W-1:0]};
      sum_hi[slice*HI_W+:HI_W] = sum_term_wide[SUM_W-1:LO_W];
    end
  end

  reg [LO_SUM_W-1:0] sum_lo_q;
  reg [SLICES*HI_W-1:0] sum_hi_q;
  reg [HI_W-1:0] sum_hi_total;
  integer high_slice;

  always @(*) begin
    sum_hi_total = {{(HI_W - LO_SUM_W + LO_W) {1'b0}}, sum_lo_q[LO_SUM_W-1:LO_W]};
    for (high_slice = 0; high_slice < SLICES; high_slice = high_slice + 1) begin
      sum_hi_total = sum_hi_total + sum_hi_q[high_slice*HI_W+:HI_W];
    end
  end

  reg [SUM_W-1:0] sum_q;

  always @(posedge clk) begin
    sum_lo_q <= sum_lo;
    sum_hi_q <= sum_hi;
    sum_q    <= {sum_hi_total, sum_lo_q[LO_W-1:0]};
  end

  assign out_sum = sum_q;

endmodule
