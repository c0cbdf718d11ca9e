module hvf_model_regfile #(
    parameter integer DEPTH      = 64,
    parameter integer WIDTH      = 64,
    parameter integer ADDR_WIDTH = $clog2(DEPTH)
) (
    input  wire                  wclk,
    input  wire                  wen_in,
    input  wire [ADDR_WIDTH-1:0] waddr_in,
    input  wire [     WIDTH-1:0] wdata_in,
    input  wire [     WIDTH-1:0] wmask_in,
    input  wire                  rclk,
    input  wire                  ren_in,
    input  wire [ADDR_WIDTH-1:0] raddr_in,
    output reg  [     WIDTH-1:0] rdata_out
);

  reg [WIDTH-1:0] model_mem[0:DEPTH-1];

  always @(posedge wclk) begin
    if (wen_in === 1'bx || (wen_in && ^waddr_in === 1'bx)) begin
      $error("%m: unknown write control: wen_in %b waddr_in %h", wen_in, waddr_in);
    end else if (wen_in) begin
      model_mem[waddr_in] <= (model_mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // a read of the address being written returns the old word
  always @(posedge rclk) begin
    if (ren_in === 1'bx || (ren_in && ^raddr_in === 1'bx)) begin
      $error("%m: unknown read control: ren_in %b raddr_in %h", ren_in, raddr_in);
    end else if (ren_in) begin
      rdata_out <= model_mem[raddr_in];
    end
  end

endmodule
