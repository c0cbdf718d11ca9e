module hvf_common_ram_1p_chk #(
    parameter int WIDTH      = 32,
    parameter int DEPTH      = 256,
    parameter int ADDR_WIDTH = $clog2(DEPTH)
) (
    input logic                  clk,
    input logic                  en,
    input logic                  we,
    input logic [ADDR_WIDTH-1:0] addr
);

  initial begin
    a_addr_width :
    assert ((1 << ADDR_WIDTH) >= DEPTH)
    else $error("%m: ADDR_WIDTH %0d too narrow for DEPTH %0d", ADDR_WIDTH, DEPTH);
  end

  // the ram has no reset, so its enable must be known from the first clock on
  a_en_known :
  assert property (@(posedge clk) !$isunknown(en))
  else $error("%m: en is unknown");

  a_access_known :
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}))
  else $error("%m: we or addr unknown during an access");

  a_addr_range :
  assert property (@(posedge clk) en |-> int'(addr) < DEPTH)
  else $error("%m: address %0d beyond depth %0d", addr, DEPTH);

endmodule
