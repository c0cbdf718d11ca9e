module hvf_skid #(
    parameter integer WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  // two entries taken in turn; the ready of the far side moves only the
  // pointers and valid bits, never the enables of the data registers, as it
  // is a port of the top in every use
  reg              skid_s_ready_q;
  reg  [      1:0] skid_valid_q;
  reg              skid_wr_q;
  reg              skid_rd_q;
  reg  [WIDTH-1:0] skid_data0_q;
  reg  [WIDTH-1:0] skid_data1_q;

  wire             skid_s_fire = s_valid & skid_s_ready_q;
  wire             skid_m_fire = m_ready & skid_valid_q[skid_rd_q];

  reg  [      1:0] skid_valid_next;
  always @(*) begin
    skid_valid_next = skid_valid_q;
    if (skid_m_fire) begin
      skid_valid_next[skid_rd_q] = 1'b0;
    end
    if (skid_s_fire) begin
      skid_valid_next[skid_wr_q] = 1'b1;
    end
  end

  // control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_s_ready_q <= 1'b0;
      skid_valid_q   <= 2'b00;
      skid_wr_q      <= 1'b0;
      skid_rd_q      <= 1'b0;
    end else begin
      skid_s_ready_q <= ~&skid_valid_next;
      skid_valid_q   <= skid_valid_next;
      if (skid_s_fire) begin
        skid_wr_q <= ~skid_wr_q;
      end
      if (skid_m_fire) begin
        skid_rd_q <= ~skid_rd_q;
      end
    end
  end

  // data
  always @(posedge clk) begin
    if (skid_s_fire & ~skid_wr_q) begin
      skid_data0_q <= s_data;
    end
    if (skid_s_fire & skid_wr_q) begin
      skid_data1_q <= s_data;
    end
  end

  assign s_ready = skid_s_ready_q;
  assign m_valid = |skid_valid_q;
  assign m_data  = skid_rd_q ? skid_data1_q : skid_data0_q;

endmodule
