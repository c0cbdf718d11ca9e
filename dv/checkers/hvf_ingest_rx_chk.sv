module hvf_ingest_rx_chk #(
    parameter int BUF_ROWS  = 4,
    parameter int BUF_ROW_W = 2
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [ BUF_ROWS-1:0] ing_buf_busy_q,
    input logic                 ing_dec_buffered,
    input logic [BUF_ROW_W-1:0] ing_buf_pick,
    input logic                 wr_slot_free,
    input logic [BUF_ROW_W-1:0] wr_slot_free_idx,
    input logic                 ing_ctx_nobuf_q,
    input logic                 ing_end_row,
    input logic                 ing_dec_valid_d2,
    input logic                 ing_dec_valid_d1
);

  a_pick_free :
  assert property (@(posedge clk) disable iff (!rst_n) ing_dec_buffered |->
      !ing_buf_busy_q[ing_buf_pick])
  else $error("%m: buffer row %0d taken twice", ing_buf_pick);

  a_free_busy :
  assert property (@(posedge clk) disable iff (!rst_n) wr_slot_free |->
      ing_buf_busy_q[wr_slot_free_idx])
  else $error("%m: free of idle buffer row %0d", wr_slot_free_idx);

  a_one_ticket :
  assert property (@(posedge clk) disable iff (!rst_n) !(ing_ctx_nobuf_q && ing_end_row))
  else $error("%m: two tickets in one cycle");

  // decisions are at least three cycles apart, which the state reads rely on
  a_decision_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) !(ing_dec_valid_d1 && ing_dec_valid_d2))
  else $error("%m: back-to-back sequence decisions");

  c_nobuf :
  cover property (@(posedge clk) disable iff (!rst_n) ing_ctx_nobuf_q);
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) &ing_buf_busy_q);

endmodule
