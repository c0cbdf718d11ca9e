module hvf_reset_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_sync_n
);

  localparam integer STAGES = 2;

  reg [STAGES-1:0] rst_sync_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_sync_q <= {STAGES{1'b0}};
    end else begin
      rst_sync_q <= {rst_sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_sync_n = rst_sync_q[STAGES-1];

endmodule
