module hvf_cov_plan_issue (
    input logic clk,
    input logic rst_n,
    input logic emit,
    input logic token,
    input logic last_burst,
    input logic at_last_block
);

  // a burst at the ring end with more of the span to come
  c_plan_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) emit && !token && at_last_block && !last_burst);

endmodule
