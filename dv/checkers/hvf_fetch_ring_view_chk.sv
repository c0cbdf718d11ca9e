module hvf_fetch_ring_view_chk #(
    parameter int BEAM_W     = 5,
    parameter int SEQ_W      = 32,
    parameter int GEN_W      = 8,
    parameter int RANGE_OP_W = 2,
    parameter int RANGE_W    = 5,
    parameter int BEAMS      = 32,
    parameter int RANGES     = 32
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   ing_bc_valid,
    input logic [     BEAM_W-1:0] ing_bc_beam,
    input logic                   ing_bc_started,
    input logic [      SEQ_W-1:0] ing_bc_issued,
    input logic [      SEQ_W-1:0] ing_bc_committed,
    input logic [      SEQ_W-1:0] ing_bc_oldest,
    input logic [      SEQ_W-1:0] ing_bc_gen_start,
    input logic [ RANGE_OP_W-1:0] ing_bc_range_op,
    input logic [    RANGE_W-1:0] ing_bc_range_idx,
    input logic [      SEQ_W-1:0] ing_bc_range_first,
    input logic [      SEQ_W-1:0] ing_bc_range_last,
    input logic                   ing_bc_range_clear,
    input logic [      BEAMS-1:0] rv_started,
    input logic [BEAMS*SEQ_W-1:0] rv_issued,
    input logic [BEAMS*GEN_W-1:0] rv_gen,
    input logic [     RANGES-1:0] rv_range_valid
);

  localparam logic [RANGE_OP_W-1:0] OP_ADD = 1;
  localparam logic [RANGE_OP_W-1:0] OP_RETIRE = 2;

  function automatic logic newer_or_same(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = a - b;
    return !diff[SEQ_W-1];
  endfunction

  // broadcast protocol
  a_bc_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ing_bc_valid))
  else $error("%m: ing_bc_valid is unknown");

  a_bc_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) ing_bc_valid |-> !$isunknown(
      {ing_bc_beam, ing_bc_started, ing_bc_range_op, ing_bc_range_idx}
  ))
  else $error("%m: broadcast fields unknown");

  a_bc_op_defined :
  assert property (@(posedge clk) disable iff (!rst_n) ing_bc_valid |-> ing_bc_range_op <= OP_RETIRE)
  else $error("%m: undefined range operation %0d", ing_bc_range_op);

  a_bc_committed_order :
  assert property (@(posedge clk) disable iff (!rst_n) ing_bc_valid && ing_bc_started |->
      newer_or_same(
      ing_bc_issued, ing_bc_committed
  ))
  else $error("%m: committed %0d newer than issued %0d", ing_bc_committed, ing_bc_issued);

  a_bc_oldest_order :
  assert property (@(posedge clk) disable iff (!rst_n) ing_bc_valid && ing_bc_started |->
      newer_or_same(
      ing_bc_oldest, ing_bc_gen_start
  ))
  else $error("%m: oldest valid %0d older than gen_start %0d", ing_bc_oldest, ing_bc_gen_start);

  a_bc_range_order :
  assert property (@(posedge clk) disable iff (!rst_n) ing_bc_valid && ing_bc_range_op == OP_ADD |->
      newer_or_same(
      ing_bc_range_last, ing_bc_range_first
  ))
  else $error("%m: range %0d to %0d is reversed", ing_bc_range_first, ing_bc_range_last);

  a_bc_clear_alone :
  assert property (@(posedge clk) disable iff (!rst_n) ing_bc_valid && ing_bc_range_clear |->
      ing_bc_range_op == '0)
  else $error("%m: range clear with range operation %0d", ing_bc_range_op);

  // view follows the broadcast one cycle later
  a_view_started :
  assert property (@(posedge clk) disable iff (!rst_n) ing_bc_valid |=> rv_started[$past(
      ing_bc_beam
  )] == $past(
      ing_bc_started
  ))
  else $error("%m: started of beam %0d not taken", $past(ing_bc_beam));

  a_view_issued :
  assert property (@(posedge clk) disable iff (!rst_n) ing_bc_valid |=> rv_issued[$past(
      ing_bc_beam
  )*SEQ_W+:SEQ_W] == $past(
      ing_bc_issued
  ))
  else $error("%m: issued of beam %0d not taken", $past(ing_bc_beam));

  a_view_range_add :
  assert property (@(posedge clk) disable iff (!rst_n) ing_bc_valid && ing_bc_range_op == OP_ADD |=>
      rv_range_valid[$past(
      ing_bc_range_idx
  )])
  else $error("%m: range entry %0d not added", $past(ing_bc_range_idx));

  a_view_range_retire :
  assert property (@(posedge clk) disable iff (!rst_n) ing_bc_valid && ing_bc_range_op == OP_RETIRE
      |=> !rv_range_valid[$past(
      ing_bc_range_idx
  )])
  else $error("%m: range entry %0d not retired", $past(ing_bc_range_idx));

  a_view_range_clear :
  assert property (@(posedge clk) disable iff (!rst_n) ing_bc_valid && ing_bc_range_clear |=>
      rv_range_valid == '0)
  else $error("%m: range entries %h left after a clear", rv_range_valid);

  a_view_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !ing_bc_valid |=> $stable(
      rv_started
  ) && $stable(
      rv_issued
  ) && $stable(
      rv_gen
  ) && $stable(
      rv_range_valid
  ))
  else $error("%m: view changed without an event");

  a_view_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rv_started, rv_issued, rv_gen, rv_range_valid}
  ))
  else $error("%m: view holds unknown bits");

  c_range_retire :
  cover property (@(posedge clk) disable iff (!rst_n) ing_bc_valid && ing_bc_range_op == OP_RETIRE);

endmodule
