module hvf_cfg_tbl_chk #(
    parameter integer DLY_AW  = 10,
    parameter integer DLY_W   = 96,
    parameter integer LF_AW   = 9,
    parameter integer LF_W    = 128,
    parameter integer GAIN_AW = 9,
    parameter integer GAIN_W  = 16,
    parameter integer MASK_AW = 7,
    parameter integer MASK_W  = 32
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 dly_const_rd_en,
    input logic                 dly_const_rd_bank,
    input logic                 msk_tbl_rd_en,
    input logic                 msk_tbl_rd_bank,
    input logic                 eng_ram_en,
    input logic                 eng_bank,
    input logic                 eng_delay,
    input logic                 eng_idle,
    input logic [          1:0] dly_en,
    input logic [          1:0] dly_we,
    input logic [ 2*DLY_AW-1:0] dly_addr,
    input logic [    DLY_W-1:0] dly_wdata,
    input logic [          1:0] lf_en,
    input logic [          1:0] lf_we,
    input logic [  2*LF_AW-1:0] lf_addr,
    input logic [     LF_W-1:0] lf_wdata,
    input logic [          1:0] gain_en,
    input logic [          1:0] gain_we,
    input logic [2*GAIN_AW-1:0] gain_addr,
    input logic [   GAIN_W-1:0] gain_wdata,
    input logic [          1:0] mask_en,
    input logic [          1:0] mask_we,
    input logic [2*MASK_AW-1:0] mask_addr,
    input logic [   MASK_W-1:0] mask_wdata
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

  // a macro write enable only rides on its chip enable
  a_write_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((dly_we & ~dly_en) | (lf_we & ~lf_en) | (gain_we & ~gain_en) | (mask_we & ~mask_en)) == 2'b00)
  else $error("%m: table write enable without its chip enable");

  // writes come from the engine's steps after an access is accepted, never from the
  // accept cycle, whose terms a reset can raise
  a_write_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dly_we | lf_we | gain_we | mask_we) != 2'b00 |-> !eng_idle)
  else $error("%m: table write in the engine's accept cycle");

  // the tables keep their contents over a reset, so a reset that falls between two
  // edges must leave the address and data of a macro whose write enable is high
  // as they were until the edge, when the macro may still see the enable
  time  fall_time;
  time  edge_time;
  logic fall_writing;

  always @(negedge rst_n) begin
    fall_time    = $time;
    fall_writing = (dly_we | lf_we | gain_we | mask_we) != 2'b00;
  end

  always @(posedge clk) begin
    edge_time <= $time;
  end

  hvf_cfg_tbl_hold_chk #(
      .TABLE("delay"),
      .AW   (DLY_AW),
      .DW   (DLY_W)
  ) u_delay_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .we       (dly_we),
      .addr     (dly_addr),
      .wdata    (dly_wdata),
      .fall_time(fall_time),
      .edge_time(edge_time)
  );

  hvf_cfg_tbl_hold_chk #(
      .TABLE("log-frequency"),
      .AW   (LF_AW),
      .DW   (LF_W)
  ) u_logfreq_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .we       (lf_we),
      .addr     (lf_addr),
      .wdata    (lf_wdata),
      .fall_time(fall_time),
      .edge_time(edge_time)
  );

  hvf_cfg_tbl_hold_chk #(
      .TABLE("gain"),
      .AW   (GAIN_AW),
      .DW   (GAIN_W)
  ) u_gain_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .we       (gain_we),
      .addr     (gain_addr),
      .wdata    (gain_wdata),
      .fall_time(fall_time),
      .edge_time(edge_time)
  );

  hvf_cfg_tbl_hold_chk #(
      .TABLE("mask"),
      .AW   (MASK_AW),
      .DW   (MASK_W)
  ) u_mask_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .we       (mask_we),
      .addr     (mask_addr),
      .wdata    (mask_wdata),
      .fall_time(fall_time),
      .edge_time(edge_time)
  );

  // resets that met a table write, counted for the testbench
  int unsigned resets_in_write;
  logic        rst_seen_q;
  initial resets_in_write = 0;
  always @(posedge clk) begin
    rst_seen_q <= rst_n;
    if (rst_seen_q === 1'b1 && rst_n === 1'b0 && fall_time > edge_time && fall_writing) begin
      resets_in_write <= resets_in_write + 1;
    end
  end

endmodule
