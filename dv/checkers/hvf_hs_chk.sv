module hvf_hs_chk #(
    parameter int WIDTH      = 1,
    parameter bit DATA_KNOWN = 1'b1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] data
);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("%m: valid is unknown");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ready))
  else $error("%m: ready is unknown");

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else $error("%m: valid dropped before ready");

  a_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(data))
  else $error("%m: payload changed before ready");

  if (DATA_KNOWN) begin : g_data_known
    a_data_known :
    assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(data))
    else $error("%m: payload is unknown while valid");
  end

  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) valid && !ready);

  c_transfer :
  cover property (@(posedge clk) disable iff (!rst_n) valid && ready);

endmodule
