module hvf_cov_plan_setup (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic overlap
);

  // a span that meets an invalid range
  c_plan_gap :
  cover property (@(posedge clk) disable iff (!rst_n) valid && overlap);

endmodule
