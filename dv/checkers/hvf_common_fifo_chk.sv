module hvf_common_fifo_chk #(
    parameter int WIDTH       = 32,
    parameter int DEPTH       = 4,
    parameter int AFULL_LEVEL = DEPTH - 1,
    parameter int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push,
    input logic                   pop,
    input logic                   full,
    input logic                   empty,
    input logic                   almost_full,
    input logic [COUNT_WIDTH-1:0] count
);

  initial begin
    a_depth_pow2 :
    assert (DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
    else $error("%m: DEPTH %0d is not a power of two of at least 2", DEPTH);
    a_afull_range :
    assert (AFULL_LEVEL >= 1 && AFULL_LEVEL <= DEPTH)
    else $error("%m: AFULL_LEVEL %0d outside 1..%0d", AFULL_LEVEL, DEPTH);
  end

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push, pop}))
  else $error("%m: push or pop is unknown");

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("%m: push while full");

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("%m: pop while empty");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> int'(count) == int'($past(
      count
  )) + int'($past(
      push && !full
  )) - int'($past(
      pop && !empty
  )))
  else $error("%m: count %0d does not follow push and pop", count);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH)
  else $error("%m: count %0d above depth", count);

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full == (int'(count) == DEPTH))
  else $error("%m: full %b with count %0d", full, count);

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (count == '0))
  else $error("%m: empty %b with count %0d", empty, count);

  a_afull_flag :
  assert property (@(posedge clk) disable iff (!rst_n) almost_full == (int'(count) >= AFULL_LEVEL))
  else $error("%m: almost_full %b with count %0d", almost_full, count);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) full);

  c_push_pop_full :
  cover property (@(posedge clk) disable iff (!rst_n) full && pop);

endmodule
