module hvf_ram_1p #(
    parameter integer WIDTH      = 32,
    parameter integer DEPTH      = 256,
    parameter integer ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire                  clk,
    input  wire                  en,
    input  wire                  we,
    input  wire [ADDR_WIDTH-1:0] addr,
    input  wire [     WIDTH-1:0] wdata,
    output wire [     WIDTH-1:0] rdata
);

`ifdef HVF_ASAP7_MACROS
  localparam integer ARRAY_BITS_MAX = 4096;
  localparam integer USE_MACROS = (WIDTH * DEPTH > ARRAY_BITS_MAX) ? 1 : 0;
`else
  localparam integer USE_MACROS = 0;
`endif

  `include "hvf_ram_macros.vh"

  localparam integer MACRO_KIND = macro_pick(0, 7, DEPTH, WIDTH);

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

      wire [    PAD_ADDR_WIDTH-1:0] ram_addr_pad;
      wire [         PAD_WIDTH-1:0] ram_wdata_pad;
      wire [         ROW_WIDTH-1:0] ram_row;
      wire [   TILE_ADDR_WIDTH-1:0] ram_tile_addr;
      reg  [         ROW_WIDTH-1:0] ram_row_q;

      // the padding bits of the last column are written as zero and never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [MUX_ROWS*PAD_WIDTH-1:0] ram_rd_tiles;
      /* verilator lint_on UNUSEDSIGNAL */

      if (PAD_ADDR_WIDTH > ADDR_WIDTH) begin : g_addr_pad
        assign ram_addr_pad = {{(PAD_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, addr};
      end else begin : g_addr_full
        assign ram_addr_pad = addr;
      end

      if (PAD_WIDTH > WIDTH) begin : g_wdata_pad
        assign ram_wdata_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, wdata};
      end else begin : g_wdata_full
        assign ram_wdata_pad = wdata;
      end

      assign ram_row       = ram_addr_pad[PAD_ADDR_WIDTH-1:TILE_ADDR_WIDTH];
      assign ram_tile_addr = ram_addr_pad[TILE_ADDR_WIDTH-1:0];

      // tiles
      genvar row;
      genvar col;
      for (row = ROWS; row < MUX_ROWS; row = row + 1) begin : g_mux_pad
        assign ram_rd_tiles[row*PAD_WIDTH+:PAD_WIDTH] = {PAD_WIDTH{1'b0}};
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_WIDTH-1:0] ROW_ID = row;
        wire ram_ce = en & (ram_row == ROW_ID);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [TILE_WIDTH-1:0] tile_wdata = ram_wdata_pad[col*TILE_WIDTH+:TILE_WIDTH];
          wire [TILE_WIDTH-1:0] tile_rdata;

          case (MACRO_KIND)
            0: begin : g_fakeram7_256x256
              fakeram7_256x256 u_macro (
                  .clk    (clk),
                  .ce_in  (ram_ce),
                  .we_in  (we),
                  .addr_in(ram_tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            1: begin : g_fakeram7_64x256
              fakeram7_64x256 u_macro (
                  .clk    (clk),
                  .ce_in  (ram_ce),
                  .we_in  (we),
                  .addr_in(ram_tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            2: begin : g_fakeram_256x128
              fakeram_256x128 u_macro (
                  .clk    (clk),
                  .ce_in  (ram_ce),
                  .we_in  (we),
                  .addr_in(ram_tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            3: begin : g_fakeram_256x64
              fakeram_256x64 u_macro (
                  .clk    (clk),
                  .ce_in  (ram_ce),
                  .we_in  (we),
                  .addr_in(ram_tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            4: begin : g_fakeram7_256x34
              fakeram7_256x34 u_macro (
                  .clk    (clk),
                  .ce_in  (ram_ce),
                  .we_in  (we),
                  .addr_in(ram_tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            5: begin : g_fakeram7_128x64
              fakeram7_128x64 u_macro (
                  .clk    (clk),
                  .ce_in  (ram_ce),
                  .we_in  (we),
                  .addr_in(ram_tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            6: begin : g_fakeram7_256x32
              fakeram7_256x32 u_macro (
                  .clk    (clk),
                  .ce_in  (ram_ce),
                  .we_in  (we),
                  .addr_in(ram_tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            default:
            begin : g_fakeram_512x8
              fakeram_512x8 u_macro (
                  .clk    (clk),
                  .ce_in  (ram_ce),
                  .we_in  (we),
                  .addr_in(ram_tile_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
          endcase

          assign ram_rd_tiles[row*PAD_WIDTH+col*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;
        end
      end

      // row of the last read, so rdata holds through idle cycles as the macros do
      always @(posedge clk) begin
        if (en && !we) begin
          ram_row_q <= ram_row;
        end
      end

      assign rdata = ram_rd_tiles[ram_row_q*PAD_WIDTH+:WIDTH];

    end else begin : g_array
      reg [WIDTH-1:0] ram_mem[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata_q;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            ram_mem[addr] <= wdata;
          end else begin
            ram_rdata_q <= ram_mem[addr];
          end
        end
      end

      assign rdata = ram_rdata_q;
    end
  endgenerate

endmodule
