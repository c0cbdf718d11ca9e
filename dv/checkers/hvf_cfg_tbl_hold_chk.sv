module hvf_cfg_tbl_hold_chk #(
    parameter string  TABLE = "table",
    parameter integer AW    = 8,
    parameter integer DW    = 32
) (
    input logic            clk,
    input logic            rst_n,
    input logic [     1:0] we,
    input logic [2*AW-1:0] addr,
    input logic [  DW-1:0] wdata,
    input time             fall_time,
    input time             edge_time
);

  // pins as they stood before the reset cleared any register
  logic [     1:0] fall_we;
  logic [2*AW-1:0] fall_addr;
  logic [  DW-1:0] fall_wdata;

  always @(negedge rst_n) begin
    fall_we    = we;
    fall_addr  = addr;
    fall_wdata = wdata;
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    a_held_at_reset :
    assert property (@(posedge clk) $fell(rst_n) && (fall_time > edge_time) && fall_we[bank]
        |-> !$isunknown(fall_addr[bank*AW+:AW]) &&
        addr[bank*AW+:AW] === fall_addr[bank*AW+:AW] && wdata === fall_wdata)
    else
      $error(
          "%m: %s table of bank %0d moved under its write enable at a reset: address %h data %h, before %h %h",
          TABLE,
          bank,
          $sampled(addr[bank*AW+:AW]),
          $sampled(wdata),
          fall_addr[bank*AW+:AW],
          fall_wdata
      );
  end

endmodule
