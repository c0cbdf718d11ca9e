module hvf_ingest_wr_chk #(
    parameter int OUT_W       = 7,
    parameter int LIVE_W      = 6,
    parameter int OUTSTANDING = 64,
    parameter int LIVE_MAX    = 28,
    parameter int ROW_W       = 50,
    parameter int BEAM_W      = 5,
    parameter int GEN_W       = 8,
    parameter int BEAMS       = 32
) (
    input logic              clk,
    input logic              rst_n,
    input logic [ OUT_W-1:0] wr_out_q,
    input logic [LIVE_W-1:0] wr_live_q,
    input logic              wr_b_fire,
    input logic              wr_bq_empty,
    input logic              wr_rq_empty,
    input logic              wr_b_row_end,
    input logic              wr_slot_free,
    input logic              wr_wq_empty,
    input logic              wr_row_start,
    input logic [ ROW_W-1:0] wr_row,
    input logic              wr_rq_pop,
    input logic [ ROW_W-1:0] wr_rq_head
);

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) int'(wr_out_q) <= OUTSTANDING)
  else $error("%m: %0d write bursts outstanding", wr_out_q);

  a_live_rows :
  assert property (@(posedge clk) disable iff (!rst_n) int'(wr_live_q) <= LIVE_MAX)
  else $error("%m: %0d rows in flight", wr_live_q);

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) wr_b_fire |-> !wr_bq_empty)
  else $error("%m: write response with no burst outstanding");

  a_row_known :
  assert property (@(posedge clk) disable iff (!rst_n) wr_b_row_end |-> !wr_rq_empty)
  else $error("%m: last response of a row with no row outstanding");

  // rows started and without their last response, per beam and generation
  localparam int GENS = 1 << GEN_W;

  int open_rows[BEAMS][GENS];
  int open_beam[BEAMS];
  logic [BEAM_W-1:0] start_beam;
  logic [GEN_W-1:0] start_gen;
  logic [BEAM_W-1:0] done_beam;
  logic [GEN_W-1:0] done_gen;
  logic older_open;

  assign start_beam = wr_row[ROW_W-1-:BEAM_W];
  assign start_gen  = wr_row[ROW_W-1-BEAM_W-:GEN_W];
  assign done_beam  = wr_rq_head[ROW_W-1-:BEAM_W];
  assign done_gen   = wr_rq_head[ROW_W-1-BEAM_W-:GEN_W];
  assign older_open = open_beam[start_beam] != open_rows[start_beam][start_gen];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < BEAMS; b++) begin
        open_beam[b] <= 0;
        for (int g = 0; g < GENS; g++) open_rows[b][g] <= 0;
      end
    end else begin
      if (wr_row_start && wr_rq_pop && start_beam == done_beam) begin
        if (start_gen != done_gen) begin
          open_rows[start_beam][start_gen] <= open_rows[start_beam][start_gen] + 1;
          open_rows[done_beam][done_gen]   <= open_rows[done_beam][done_gen] - 1;
        end
      end else begin
        if (wr_row_start) begin
          open_beam[start_beam] <= open_beam[start_beam] + 1;
          open_rows[start_beam][start_gen] <= open_rows[start_beam][start_gen] + 1;
        end
        if (wr_rq_pop) begin
          open_beam[done_beam] <= open_beam[done_beam] - 1;
          open_rows[done_beam][done_gen] <= open_rows[done_beam][done_gen] - 1;
        end
      end
    end
  end

  // a row waits for every write of its beam started under another generation
  a_gen_fence :
  assert property (@(posedge clk) disable iff (!rst_n) wr_row_start |-> !older_open)
  else
    $error(
        "%m: beam %0d generation %0d row started with %0d rows of another generation open",
        start_beam,
        start_gen,
        open_beam[start_beam] - open_rows[start_beam][start_gen]
    );

  c_gen_fence :
  cover property (@(posedge clk) disable iff (!rst_n) !wr_wq_empty && older_open);

  c_full_window :
  cover property (@(posedge clk) disable iff (!rst_n) int'(wr_out_q) == OUTSTANDING);
  c_free :
  cover property (@(posedge clk) disable iff (!rst_n) wr_slot_free);

endmodule
