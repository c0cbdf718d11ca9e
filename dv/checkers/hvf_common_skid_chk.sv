module hvf_common_skid_chk #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data
);

  localparam int SLOTS = 2;

  int occupancy;

  // words held, counted from the two handshakes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy <= 0;
    end else begin
      occupancy <= occupancy + int'(s_valid && s_ready) - int'(m_valid && m_ready);
    end
  end

  hvf_hs_chk #(
      .WIDTH     (WIDTH),
      .DATA_KNOWN(1'b0)
  ) u_in_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_valid),
      .ready(s_ready),
      .data (s_data)
  );

  hvf_hs_chk #(
      .WIDTH     (WIDTH),
      .DATA_KNOWN(1'b0)
  ) u_out_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_valid),
      .ready(m_ready),
      .data (m_data)
  );

  a_occupancy_range :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy >= 0 && occupancy <= SLOTS)
  else $error("%m: occupancy %0d", occupancy);

  a_valid_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid == (occupancy != 0))
  else $error("%m: m_valid %b with %0d words held", m_valid, occupancy);

  a_ready_only_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) s_ready |-> occupancy != SLOTS)
  else $error("%m: s_ready with both slots held");

  // ready rises one cycle after reset ends
  a_ready_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && occupancy != SLOTS |-> s_ready)
  else $error("%m: s_ready low with %0d words held", occupancy);

  // a reset held from time zero clears the flops only at the first edge, so skip it
  bit chk_after_first_edge = 1'b0;
  always @(posedge clk) chk_after_first_edge <= 1'b1;

  a_ready_low_in_reset :
  assert property (@(posedge clk) chk_after_first_edge && !rst_n |-> !s_ready && !m_valid)
  else $error("%m: transfer possible during reset");

endmodule
