module hvf_ingest_ranges_chk #(
    parameter int ENTRIES = 32,
    parameter int IDX_W   = 5,
    parameter int CNT_W   = 6
) (
    input logic               clk,
    input logic               rst_n,
    input logic               rt_add,
    input logic               rt_retire,
    input logic               rt_clear,
    input logic [  IDX_W-1:0] rt_retire_idx,
    input logic [ENTRIES-1:0] rt_valid_q,
    input logic [  CNT_W-1:0] rt_used_q,
    input logic [  IDX_W-1:0] rt_rank_q    [ENTRIES]
);

  a_one_op :
  assert property (@(posedge clk) disable iff (!rst_n) !(rt_add && rt_retire))
  else $error("%m: add and retire in one cycle");

  a_clear_alone :
  assert property (@(posedge clk) disable iff (!rst_n) rt_clear |-> !rt_add && !rt_retire)
  else $error("%m: add or retire with a clear");

  a_add_room :
  assert property (@(posedge clk) disable iff (!rst_n) rt_add |-> !(&rt_valid_q))
  else $error("%m: add to a full table");

  a_retire_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rt_retire |-> rt_valid_q[rt_retire_idx])
  else $error("%m: retire of free entry %0d", rt_retire_idx);

  a_used_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(rt_used_q) == $countones(rt_valid_q))
  else $error("%m: used count %0d, %0d entries valid", rt_used_q, $countones(rt_valid_q));

  // ranks of valid entries are a permutation of 0 to used - 1
  logic ranks_ok;
  always_comb begin
    logic [ENTRIES-1:0] seen;
    seen = '0;
    ranks_ok = 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      if (rt_valid_q[e]) begin
        if (int'(rt_rank_q[e]) >= int'(rt_used_q) || seen[rt_rank_q[e]]) ranks_ok = 1'b0;
        seen[rt_rank_q[e]] = 1'b1;
      end
    end
  end

  a_ranks :
  assert property (@(posedge clk) disable iff (!rst_n) ranks_ok)
  else $error("%m: entry ages are not a permutation");

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) &rt_valid_q);

endmodule
