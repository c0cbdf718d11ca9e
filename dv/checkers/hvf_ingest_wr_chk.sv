module hvf_ingest_wr_chk #(
    parameter int OUT_W       = 7,
    parameter int LIVE_W      = 6,
    parameter int OUTSTANDING = 64,
    parameter int LIVE_MAX    = 28
) (
    input logic              clk,
    input logic              rst_n,
    input logic [ OUT_W-1:0] wr_out_q,
    input logic [LIVE_W-1:0] wr_live_q,
    input logic              m_axi_bvalid,
    input logic              wr_bq_empty,
    input logic              wr_rq_empty,
    input logic              wr_b_row_end,
    input logic              wr_slot_free
);

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) int'(wr_out_q) <= OUTSTANDING)
  else $error("%m: %0d write bursts outstanding", wr_out_q);

  a_live_rows :
  assert property (@(posedge clk) disable iff (!rst_n) int'(wr_live_q) <= LIVE_MAX)
  else $error("%m: %0d rows in flight", wr_live_q);

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> !wr_bq_empty)
  else $error("%m: write response with no burst outstanding");

  a_row_known :
  assert property (@(posedge clk) disable iff (!rst_n) wr_b_row_end |-> !wr_rq_empty)
  else $error("%m: last response of a row with no row outstanding");

  c_full_window :
  cover property (@(posedge clk) disable iff (!rst_n) int'(wr_out_q) == OUTSTANDING);
  c_free :
  cover property (@(posedge clk) disable iff (!rst_n) wr_slot_free);

endmodule
