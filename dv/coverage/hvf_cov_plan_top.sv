module hvf_cov_plan_top (
    input logic clk,
    input logic rst_n,
    input logic cand_take,
    input logic cand_dm_max,
    input logic job_take,
    input logic job_dm_zero
);

  // dm corners
  c_plan_dm_zero :
  cover property (@(posedge clk) disable iff (!rst_n) job_take && job_dm_zero);
  c_plan_dm_code_max :
  cover property (@(posedge clk) disable iff (!rst_n) cand_take && cand_dm_max);

endmodule
