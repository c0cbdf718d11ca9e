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

  reg              skid_s_ready_q;
  reg              skid_m_valid_q;
  reg  [WIDTH-1:0] skid_m_data_q;
  reg              skid_spare_valid_q;
  reg  [WIDTH-1:0] skid_spare_data_q;

  wire             skid_s_fire = s_valid & skid_s_ready_q;
  wire             skid_m_free = m_ready | ~skid_m_valid_q;
  wire             skid_spare_valid_next = ~skid_m_free & (skid_spare_valid_q | skid_s_fire);

  // control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_s_ready_q     <= 1'b0;
      skid_m_valid_q     <= 1'b0;
      skid_spare_valid_q <= 1'b0;
    end else begin
      skid_s_ready_q     <= ~skid_spare_valid_next;
      skid_spare_valid_q <= skid_spare_valid_next;
      if (skid_m_free) begin
        skid_m_valid_q <= skid_spare_valid_q | skid_s_fire;
      end
    end
  end

  // data
  always @(posedge clk) begin
    if (skid_m_free) begin
      if (skid_spare_valid_q) begin
        skid_m_data_q <= skid_spare_data_q;
      end else if (skid_s_fire) begin
        skid_m_data_q <= s_data;
      end
    end else if (skid_s_fire) begin
      skid_spare_data_q <= s_data;
    end
  end

  assign s_ready = skid_s_ready_q;
  assign m_valid = skid_m_valid_q;
  assign m_data  = skid_m_data_q;

endmodule
