module hvf_fifo_ram #(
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

  // the oldest words wait in a two-word output stage, the rest in the ram
  reg  [  PTR_WIDTH-1:0] fifo_wr_ptr_q;
  reg  [  PTR_WIDTH-1:0] fifo_rd_ptr_q;
  reg  [COUNT_WIDTH-1:0] fifo_ram_cnt_q;
  reg                    fifo_rd_busy_q;
  reg  [            1:0] fifo_out_cnt_q;
  reg  [      WIDTH-1:0] fifo_out0_q;
  reg  [      WIDTH-1:0] fifo_out1_q;
  reg  [COUNT_WIDTH-1:0] fifo_count_q;
  reg                    fifo_full_q;
  reg                    fifo_empty_q;
  reg                    fifo_afull_q;
  reg  [COUNT_WIDTH-1:0] fifo_count_next;
  reg  [COUNT_WIDTH-1:0] fifo_ram_cnt_next;
  wire [      WIDTH-1:0] fifo_rd_data;

  wire                   fifo_push_ok = push & ~fifo_full_q;
  wire                   fifo_pop_ok = pop & ~fifo_empty_q;

  // stage words kept, and those kept or arriving from the ram
  wire [            1:0] fifo_out_keep = fifo_out_cnt_q - {1'b0, fifo_pop_ok};
  wire [            1:0] fifo_out_held = fifo_out_keep + {1'b0, fifo_rd_busy_q};
  wire                   fifo_out_room = (fifo_out_held != 2'd2);
  wire                   fifo_ram_empty = (fifo_ram_cnt_q == {COUNT_WIDTH{1'b0}});

  // a push skips the ram while the ram is empty and the stage has room
  wire                   fifo_bypass = fifo_push_ok & fifo_ram_empty & fifo_out_room;
  wire                   fifo_ram_wen = fifo_push_ok & ~fifo_bypass;
  wire                   fifo_ram_ren = ~fifo_ram_empty & fifo_out_room;
  wire [      WIDTH-1:0] fifo_new_data = fifo_rd_busy_q ? fifo_rd_data : push_data;
  wire                   fifo_new_any = fifo_rd_busy_q | fifo_bypass;
  wire                   fifo_new_two = fifo_rd_busy_q & fifo_bypass;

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

  always @(*) begin
    case ({
      fifo_ram_wen, fifo_ram_ren
    })
      2'b10:   fifo_ram_cnt_next = fifo_ram_cnt_q + COUNT_ONE;
      2'b01:   fifo_ram_cnt_next = fifo_ram_cnt_q - COUNT_ONE;
      default: fifo_ram_cnt_next = fifo_ram_cnt_q;
    endcase
  end

  // pointers and flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q  <= {PTR_WIDTH{1'b0}};
      fifo_rd_ptr_q  <= {PTR_WIDTH{1'b0}};
      fifo_ram_cnt_q <= {COUNT_WIDTH{1'b0}};
      fifo_rd_busy_q <= 1'b0;
      fifo_out_cnt_q <= 2'd0;
      fifo_count_q   <= {COUNT_WIDTH{1'b0}};
      fifo_full_q    <= 1'b0;
      fifo_empty_q   <= 1'b1;
      fifo_afull_q   <= 1'b0;
    end else begin
      if (fifo_ram_wen) begin
        fifo_wr_ptr_q <= fifo_wr_ptr_q + PTR_ONE;
      end
      if (fifo_ram_ren) begin
        fifo_rd_ptr_q <= fifo_rd_ptr_q + PTR_ONE;
      end
      fifo_ram_cnt_q <= fifo_ram_cnt_next;
      fifo_rd_busy_q <= fifo_ram_ren;
      fifo_out_cnt_q <= fifo_out_held + {1'b0, fifo_bypass};
      fifo_count_q   <= fifo_count_next;
      fifo_full_q    <= (fifo_count_next == COUNT_FULL);
      fifo_empty_q   <= (fifo_count_next == {COUNT_WIDTH{1'b0}});
      fifo_afull_q   <= (fifo_count_next >= COUNT_AFULL);
    end
  end

  // output stage: kept words first, then the ram word, then the push
  always @(posedge clk) begin
    case (fifo_out_keep)
      2'd0: begin
        if (fifo_new_any) begin
          fifo_out0_q <= fifo_new_data;
        end
        if (fifo_new_two) begin
          fifo_out1_q <= push_data;
        end
      end
      2'd1: begin
        if (fifo_pop_ok) begin
          fifo_out0_q <= fifo_out1_q;
        end
        if (fifo_new_any) begin
          fifo_out1_q <= fifo_new_data;
        end
      end
      default: begin
      end
    endcase
  end

  // storage
  hvf_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .wen  (fifo_ram_wen),
      .waddr(fifo_wr_ptr_q),
      .wdata(push_data),
      .ren  (fifo_ram_ren),
      .raddr(fifo_rd_ptr_q),
      .rdata(fifo_rd_data)
  );

  assign pop_data    = fifo_out0_q;
  assign full        = fifo_full_q;
  assign empty       = fifo_empty_q;
  assign almost_full = fifo_afull_q;
  assign count       = fifo_count_q;

endmodule
