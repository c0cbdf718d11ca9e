module hvf_common_ram_1r1w_chk #(
    parameter int WIDTH      = 32,
    parameter int DEPTH      = 64,
    parameter int ADDR_WIDTH = $clog2(DEPTH)
) (
    input logic                  clk,
    input logic                  wen,
    input logic [ADDR_WIDTH-1:0] waddr,
    input logic                  ren,
    input logic [ADDR_WIDTH-1:0] raddr
);

  initial begin
    a_addr_width :
    assert ((1 << ADDR_WIDTH) >= DEPTH)
    else $error("%m: ADDR_WIDTH %0d too narrow for DEPTH %0d", ADDR_WIDTH, DEPTH);
  end

  // the ram has no reset, so its enables must be known from the first clock on
  a_enables_known :
  assert property (@(posedge clk) !$isunknown({wen, ren}))
  else $error("%m: wen or ren is unknown");

  a_waddr_known :
  assert property (@(posedge clk) wen |-> !$isunknown(waddr))
  else $error("%m: waddr unknown during a write");

  a_raddr_known :
  assert property (@(posedge clk) ren |-> !$isunknown(raddr))
  else $error("%m: raddr unknown during a read");

  a_waddr_range :
  assert property (@(posedge clk) wen |-> int'(waddr) < DEPTH)
  else $error("%m: write address %0d beyond depth %0d", waddr, DEPTH);

  a_raddr_range :
  assert property (@(posedge clk) ren |-> int'(raddr) < DEPTH)
  else $error("%m: read address %0d beyond depth %0d", raddr, DEPTH);

  c_same_address :
  cover property (@(posedge clk) wen && ren && waddr == raddr);

endmodule
