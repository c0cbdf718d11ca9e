module hvf_cov_plan_intake #(
    parameter int DM_W    = 16,
    parameter int CONST_W = 24,
    parameter int SPAN_W  = 28,
    parameter int LIMIT_W = 18
) (
    input logic               clk,
    input logic               rst_n,
    input logic [        5:3] load,
    input logic               full,
    input logic               valid_s5,
    input logic [CONST_W-1:0] cmax_s2,
    input logic [   DM_W-1:0] dm_s5,
    input logic [ SPAN_W-1:0] span_s5,
    input logic [LIMIT_W-1:0] limit_s5,
    input logic               passes_s5
);

  // c_max follows the candidate to stage 5
  logic [CONST_W-1:0] cmax_s3;
  logic [CONST_W-1:0] cmax_s4;
  logic [CONST_W-1:0] cmax_s5;

  always_ff @(posedge clk) begin
    if (load[3]) cmax_s3 <= cmax_s2;
    if (load[4]) cmax_s4 <= cmax_s3;
    if (load[5]) cmax_s5 <= cmax_s4;
  end

  // largest delay of this dm code and of the next, from the specification's formula
  longint delay_this;
  longint delay_next;
  longint limit;
  assign delay_this = (longint'(dm_s5) * longint'(cmax_s5) + 64'd524288) >>> 20;
  assign delay_next = ((longint'(dm_s5) + 1) * longint'(cmax_s5) + 64'd524288) >>> 20;
  assign limit = longint'($signed(limit_s5));

  // the largest dm the ring holds: this code fits, the next would not
  c_plan_dm_max_admitted :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_s5 && passes_s5 && dm_s5 != '0 && longint'(span_s5) <= limit &&
      longint'(span_s5) - delay_this + delay_next > limit);

  // every intake stage full and none moving
  c_plan_intake_full :
  cover property (@(posedge clk) disable iff (!rst_n) full);

endmodule
