module hvf_ram_1r1w #(
    parameter integer WIDTH      = 32,
    parameter integer DEPTH      = 64,
    parameter integer ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire                  clk,
    input  wire                  wen,
    input  wire [ADDR_WIDTH-1:0] waddr,
    input  wire [     WIDTH-1:0] wdata,
    input  wire                  ren,
    input  wire [ADDR_WIDTH-1:0] raddr,
    output wire [     WIDTH-1:0] rdata
);

`ifdef HVF_ASAP7_MACROS
  localparam integer ARRAY_BITS_MAX = 4096;
  localparam integer USE_MACROS = (WIDTH * DEPTH > ARRAY_BITS_MAX) ? 1 : 0;
`else
  localparam integer USE_MACROS = 0;
`endif

  `include "hvf_ram_macros.vh"

  localparam integer MACRO_KIND = macro_pick(8, 9, DEPTH, WIDTH);

  generate
    if (USE_MACROS != 0) begin : g_macro
      localparam integer TILE_DEPTH = macro_depth(MACRO_KIND);
      localparam integer TILE_WIDTH = macro_width(MACRO_KIND);
      localparam integer TILE_ADDR_WIDTH = $clog2(TILE_DEPTH);
      localparam integer ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam integer COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam integer ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam integer PAD_ADDR_WIDTH = TILE_ADDR_WIDTH + ROW_WIDTH;
      localparam integer PAD_WIDTH = COLS * TILE_WIDTH;
      localparam integer MUX_ROWS = 1 << ROW_WIDTH;

      wire [    PAD_ADDR_WIDTH-1:0] ram_waddr_pad;
      wire [    PAD_ADDR_WIDTH-1:0] ram_raddr_pad;
      wire [         PAD_WIDTH-1:0] ram_wdata_pad;
      wire [         ROW_WIDTH-1:0] ram_wrow;
      wire [         ROW_WIDTH-1:0] ram_rrow;
      wire [   TILE_ADDR_WIDTH-1:0] ram_tile_waddr;
      wire [   TILE_ADDR_WIDTH-1:0] ram_tile_raddr;
      reg  [         ROW_WIDTH-1:0] ram_rrow_q;

      // the padding bits of the last column are written as zero and never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [MUX_ROWS*PAD_WIDTH-1:0] ram_rd_tiles;
      /* verilator lint_on UNUSEDSIGNAL */

      if (PAD_ADDR_WIDTH > ADDR_WIDTH) begin : g_addr_pad
        assign ram_waddr_pad = {{(PAD_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, waddr};
        assign ram_raddr_pad = {{(PAD_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, raddr};
      end else begin : g_addr_full
        assign ram_waddr_pad = waddr;
        assign ram_raddr_pad = raddr;
      end

      if (PAD_WIDTH > WIDTH) begin : g_wdata_pad
        assign ram_wdata_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, wdata};
      end else begin : g_wdata_full
        assign ram_wdata_pad = wdata;
      end

      assign ram_wrow       = ram_waddr_pad[PAD_ADDR_WIDTH-1:TILE_ADDR_WIDTH];
      assign ram_rrow       = ram_raddr_pad[PAD_ADDR_WIDTH-1:TILE_ADDR_WIDTH];
      assign ram_tile_waddr = ram_waddr_pad[TILE_ADDR_WIDTH-1:0];
      assign ram_tile_raddr = ram_raddr_pad[TILE_ADDR_WIDTH-1:0];

      // tiles
      genvar row;
      genvar col;
      for (row = ROWS; row < MUX_ROWS; row = row + 1) begin : g_mux_pad
        assign ram_rd_tiles[row*PAD_WIDTH+:PAD_WIDTH] = {PAD_WIDTH{1'b0}};
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_WIDTH-1:0] ROW_ID = row;
        wire ram_wen = wen & (ram_wrow == ROW_ID);
        wire ram_ren = ren & (ram_rrow == ROW_ID);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [TILE_WIDTH-1:0] tile_wdata = ram_wdata_pad[col*TILE_WIDTH+:TILE_WIDTH];
          wire [TILE_WIDTH-1:0] tile_rdata;

          case (MACRO_KIND)
            8: begin : g_fakeregfile_64x64
              fakeregfile_64x64 u_macro (
                  .wclk     (clk),
                  .rclk     (clk),
                  .wen_in   (ram_wen),
                  .waddr_in (ram_tile_waddr),
                  .wdata_in (tile_wdata),
                  .wmask_in ({TILE_WIDTH{1'b1}}),
                  .ren_in   (ram_ren),
                  .raddr_in (ram_tile_raddr),
                  .rdata_out(tile_rdata)
              );
            end
            default:
            begin : g_fakeregfile_32x46
              fakeregfile_32x46 u_macro (
                  .wclk     (clk),
                  .rclk     (clk),
                  .wen_in   (ram_wen),
                  .waddr_in (ram_tile_waddr),
                  .wdata_in (tile_wdata),
                  .wmask_in ({TILE_WIDTH{1'b1}}),
                  .ren_in   (ram_ren),
                  .raddr_in (ram_tile_raddr),
                  .rdata_out(tile_rdata)
              );
            end
          endcase

          assign ram_rd_tiles[row*PAD_WIDTH+col*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;
        end
      end

      // row of the last read, so rdata holds through idle cycles as the macros do
      always @(posedge clk) begin
        if (ren) begin
          ram_rrow_q <= ram_rrow;
        end
      end

      assign rdata = ram_rd_tiles[ram_rrow_q*PAD_WIDTH+:WIDTH];

    end else begin : g_array
      reg [WIDTH-1:0] ram_mem[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata_q;

      // a read of the address being written returns the old word
      always @(posedge clk) begin
        if (wen) begin
          ram_mem[waddr] <= wdata;
        end
        if (ren) begin
          ram_rdata_q <= ram_mem[raddr];
        end
      end

      assign rdata = ram_rdata_q;
    end
  endgenerate

endmodule
