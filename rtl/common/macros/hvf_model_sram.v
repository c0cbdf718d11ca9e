module hvf_model_sram #(
    parameter integer DEPTH      = 256,
    parameter integer WIDTH      = 32,
    parameter integer ADDR_WIDTH = $clog2(DEPTH)
) (
    input  wire                  clk,
    input  wire                  ce_in,
    input  wire                  we_in,
    input  wire [ADDR_WIDTH-1:0] addr_in,
    input  wire [     WIDTH-1:0] wd_in,
    output reg  [     WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] model_mem[0:DEPTH-1];

  // the output keeps the last read word through write and idle cycles
  always @(posedge clk) begin
    if (ce_in === 1'bx || (ce_in && ^{we_in, addr_in} === 1'bx)) begin
      $error("%m: unknown control: ce_in %b we_in %b addr_in %h", ce_in, we_in, addr_in);
    end else if (ce_in) begin
      if (we_in) begin
        model_mem[addr_in] <= wd_in;
      end else begin
        rd_out <= model_mem[addr_in];
      end
    end
  end

endmodule
