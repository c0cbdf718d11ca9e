module hvf_common_reset_sync_chk (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n,
    input logic port_rdy
);

  localparam int HISTORY = 3;

  logic reset_seen;
  int   edges = 0;

  // reset asserted at any time since the previous edge, however short
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end else begin
      reset_seen <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (edges < HISTORY) edges <= edges + 1;
  end

  a_assert_async :
  assert property (@(posedge clk) edges != 0 && !rst_n |-> !rst_sync_n)
  else $error("%m: output released while reset is asserted");

  // released exactly when reset was high two edges back and stayed high since
  a_release_exact :
  assert property (@(posedge clk) edges == HISTORY |-> rst_sync_n == ($past(
      rst_n, 2
  ) && !$past(
      reset_seen
  ) && !reset_seen))
  else $error("%m: output %b does not follow the two-edge release", rst_sync_n);

  // the ports' copy of the last stage equals it at every edge
  a_port_rdy :
  assert property (@(posedge clk) port_rdy == rst_sync_n)
  else $error("%m: port ready %b differs from the synchronized reset", port_rdy);

endmodule
