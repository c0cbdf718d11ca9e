module hvf_cov_plan_epoch (
    input logic clk,
    input logic rst_n,
    input logic request,
    input logic both_refs
);

  c_plan_switch_both_refs :
  cover property (@(posedge clk) disable iff (!rst_n) request && both_refs);

endmodule
