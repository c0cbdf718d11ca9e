module hvf_fetch_rob_chk #(
    parameter int ROB_W      = 5,
    parameter int ENTRIES    = 32,
    parameter int POOLCNT_W  = 7,
    parameter int POOL_WORDS = 64,
    parameter int B32_W      = 6
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 fch_al_valid,
    input logic                 fch_rob_room,
    input logic [      ROB_W:0] fch_count_q,
    input logic [POOLCNT_W-1:0] fch_credits_q,
    input logic                 fch_fire_o0,
    input logic                 fch_data_o0,
    input logic                 fch_token_o0,
    input logic                 fch_take_o0,
    input logic [    B32_W-1:0] fch_b32_o0,
    input logic [  ENTRIES-1:0] fch_done_q,
    input logic [    ROB_W-1:0] fch_head_q
);

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fch_count_q) <= ENTRIES)
  else $error("%m: %0d entries held", fch_count_q);

  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n) fch_al_valid |-> int'(fch_count_q) < ENTRIES)
  else $error("%m: allocation with the buffer full");

  a_credits :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fch_credits_q) <= POOL_WORDS)
  else $error("%m: %0d credits held, above the pool", fch_credits_q);

  // a token takes one credit, a data subband b32
  logic [B32_W-1:0] cost;
  assign cost = fch_token_o0 ? B32_W'(1) : fch_b32_o0;

  a_credit_take :
  assert property (@(posedge clk) disable iff (!rst_n) fch_take_o0 |->
      fch_credits_q >= POOLCNT_W'(cost) && cost != '0)
  else $error("%m: %0d credits taken with %0d held", cost, fch_credits_q);

  a_token_credit :
  assert property (@(posedge clk) disable iff (!rst_n) fch_fire_o0 && fch_token_o0 |-> fch_take_o0)
  else $error("%m: token released without its credit");

  a_release_done :
  assert property (@(posedge clk) disable iff (!rst_n) fch_fire_o0 && fch_data_o0 |->
      fch_done_q[fch_head_q])
  else $error("%m: entry %0d released before its data", fch_head_q);

  c_no_room :
  cover property (@(posedge clk) disable iff (!rst_n) !fch_rob_room);

  c_credit_wait :
  cover property (@(posedge clk) disable iff (!rst_n) int'(fch_credits_q) < int'(fch_b32_o0));

  c_token_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      fch_count_q != '0 && fch_token_o0 && fch_credits_q == '0);

endmodule
