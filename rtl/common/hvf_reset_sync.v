module hvf_reset_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_sync_n,
    output wire port_rdy
);

  // two stages: the first may go metastable at release, the second drives the
  // reset tree
  reg rst_meta_q;
  reg rst_sync_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_meta_q <= 1'b0;
      rst_sync_q <= 1'b0;
    end else begin
      rst_meta_q <= 1'b1;
      rst_sync_q <= rst_meta_q;
    end
  end

  assign rst_sync_n = rst_sync_q;

  // copy of the last stage for the always-ready ports, off the reset tree;
  // held inverted so synthesis does not merge it back into the last stage
  reg port_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_busy_q <= 1'b1;
    end else begin
      port_busy_q <= ~rst_meta_q;
    end
  end

  assign port_rdy = ~port_busy_q;

endmodule
