module hvf_fifo #(
    parameter integer WIDTH       = 32,
    parameter integer DEPTH       = 4,
    parameter integer AFULL_LEVEL = DEPTH - 1,
    parameter integer PTR_WIDTH   = $clog2(DEPTH),
    parameter integer COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   push,
    input  wire [      WIDTH-1:0] push_data,
    input  wire                   pop,
    output wire [      WIDTH-1:0] pop_data,
    output wire                   full,
    output wire                   empty,
    output wire                   almost_full,
    output wire [COUNT_WIDTH-1:0] count
);

  localparam [COUNT_WIDTH-1:0] COUNT_FULL = DEPTH[COUNT_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] COUNT_AFULL = AFULL_LEVEL[COUNT_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] COUNT_ONE = 1;
  localparam [PTR_WIDTH-1:0] PTR_ONE = 1;

  reg  [      WIDTH-1:0] fifo_mem                           [0:DEPTH-1];
  reg  [  PTR_WIDTH-1:0] fifo_wr_ptr_q;
  reg  [  PTR_WIDTH-1:0] fifo_rd_ptr_q;
  reg  [COUNT_WIDTH-1:0] fifo_count_q;
  reg                    fifo_full_q;
  reg                    fifo_empty_q;
  reg                    fifo_afull_q;
  reg  [COUNT_WIDTH-1:0] fifo_count_next;

  wire                   fifo_push_ok = push & ~fifo_full_q;
  wire                   fifo_pop_ok = pop & ~fifo_empty_q;

  // next occupancy
  always @(*) begin
    case ({
      fifo_push_ok, fifo_pop_ok
    })
      2'b10:   fifo_count_next = fifo_count_q + COUNT_ONE;
      2'b01:   fifo_count_next = fifo_count_q - COUNT_ONE;
      default: fifo_count_next = fifo_count_q;
    endcase
  end

  // pointers and flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q <= {PTR_WIDTH{1'b0}};
      fifo_rd_ptr_q <= {PTR_WIDTH{1'b0}};
      fifo_count_q  <= {COUNT_WIDTH{1'b0}};
      fifo_full_q   <= 1'b0;
      fifo_empty_q  <= 1'b1;
      fifo_afull_q  <= 1'b0;
    end else begin
      if (fifo_push_ok) begin
        fifo_wr_ptr_q <= fifo_wr_ptr_q + PTR_ONE;
      end
      if (fifo_pop_ok) begin
        fifo_rd_ptr_q <= fifo_rd_ptr_q + PTR_ONE;
      end
      fifo_count_q <= fifo_count_next;
      fifo_full_q  <= (fifo_count_next == COUNT_FULL);
      fifo_empty_q <= (fifo_count_next == {COUNT_WIDTH{1'b0}});
      fifo_afull_q <= (fifo_count_next >= COUNT_AFULL);
    end
  end

  // storage
  always @(posedge clk) begin
    if (fifo_push_ok) begin
      fifo_mem[fifo_wr_ptr_q] <= push_data;
    end
  end

  assign pop_data    = fifo_mem[fifo_rd_ptr_q];
  assign full        = fifo_full_q;
  assign empty       = fifo_empty_q;
  assign almost_full = fifo_afull_q;
  assign count       = fifo_count_q;

endmodule
