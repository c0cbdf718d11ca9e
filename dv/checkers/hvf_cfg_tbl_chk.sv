module hvf_cfg_tbl_chk (
    input logic clk,
    input logic rst_n,
    input logic dly_const_rd_en,
    input logic dly_const_rd_bank,
    input logic msk_tbl_rd_en,
    input logic msk_tbl_rd_bank,
    input logic eng_ram_en,
    input logic eng_bank,
    input logic eng_delay
);

  // the read ports win the ram, so they must never meet a register access on one bank
  a_delay_port_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      dly_const_rd_en && eng_ram_en && eng_delay |-> dly_const_rd_bank != eng_bank)
  else $error("%m: delay read port and register access on bank %0d", eng_bank);

  a_mask_port_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      msk_tbl_rd_en && eng_ram_en && !eng_delay |-> msk_tbl_rd_bank != eng_bank)
  else $error("%m: mask read port and register access on bank %0d", eng_bank);

  a_ports_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {dly_const_rd_en, msk_tbl_rd_en}
  ))
  else $error("%m: read port enable unknown");

endmodule
