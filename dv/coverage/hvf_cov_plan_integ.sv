module hvf_cov_plan_integ (
    input logic clk,
    input logic rst_n,
    input logic forward
);

  // state written one cycle before its next read
  c_plan_onebeat_b2b :
  cover property (@(posedge clk) disable iff (!rst_n) forward);

endmodule
