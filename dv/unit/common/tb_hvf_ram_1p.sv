module tb_hvf_ram_1p;

  localparam int CONFIGS = 17;
  localparam int RANDOM_OPS = 4000;
  localparam int ARRAY_BITS_MAX = 4096;

  // block sizes at 1,024, 4,096 and 8,192 channels, plus odd depths
  function automatic int cfg_depth(input int index);
    int depths[CONFIGS] = '{
        512,
        1024,
        128,
        1024,
        2048,
        256,
        512,
        1024,
        128,
        2048,
        4096,
        512,
        128,
        256,
        32,
        768,
        3072
    };
    return depths[index];
  endfunction

  function automatic int cfg_width(input int index);
    int widths[CONFIGS] = '{
        256,
        256,
        256,
        96,
        96,
        96,
        128,
        128,
        128,
        16,
        16,
        16,
        32,
        32,
        32,
        128,
        16
    };
    return widths[index];
  endfunction

  logic               clk = 1'b0;
  logic [CONFIGS-1:0] done;
  int                 errors = 0;

  always #5 clk = ~clk;

  for (genvar index = 0; index < CONFIGS; index++) begin : g_cfg
    localparam int DEPTH = cfg_depth(index);
    localparam int WIDTH = cfg_width(index);
    localparam int ADDR_WIDTH = $clog2(DEPTH);
    localparam int RANDOM_WIDTH = (WIDTH + 31) / 32 * 32;
`ifdef HVF_ASAP7_MACROS
    localparam int EXPECT_MACROS = int'(DEPTH * WIDTH > ARRAY_BITS_MAX);
`else
    localparam int EXPECT_MACROS = 0;
`endif

    logic                  en = 1'b0;
    logic                  we = 1'b0;
    logic [ADDR_WIDTH-1:0] addr = '0;
    logic [     WIDTH-1:0] wdata = '0;
    logic [     WIDTH-1:0] rdata;

    logic [     WIDTH-1:0] model                  [DEPTH];
    logic [     WIDTH-1:0] expect_data            [    2];
    logic                  expect_valid           [    2] = '{1'b0, 1'b0};
    logic [     WIDTH-1:0] last_read;
    logic                  last_read_valid = 1'b0;
    int                    cycle = 0;
    int                    reads_checked = 0;

    hvf_ram_1p #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) dut (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    function automatic logic [WIDTH-1:0] random_word();
      logic [RANDOM_WIDTH-1:0] word;
      for (int part = 0; part < RANDOM_WIDTH / 32; part++) word[part*32+:32] = $urandom;
      return word[WIDTH-1:0];
    endfunction

    initial begin
      if (dut.USE_MACROS != EXPECT_MACROS) begin
        errors++;
        $error("%0dx%0d: macro path %0d, expected %0d", DEPTH, WIDTH, dut.USE_MACROS,
               EXPECT_MACROS);
      end
    end

    // rdata seen at an edge answers the access issued two edges before
    always @(posedge clk) begin
      logic                  next_en;
      logic                  next_we;
      logic [ADDR_WIDTH-1:0] next_addr;
      logic [     WIDTH-1:0] next_wdata;

      if (expect_valid[1]) begin
        reads_checked++;
        if (rdata !== expect_data[1]) begin
          errors++;
          $error("%0dx%0d: rdata %h, expected %h", DEPTH, WIDTH, rdata, expect_data[1]);
        end
      end
      expect_valid[1] = expect_valid[0];
      expect_data[1] = expect_data[0];

      // write every word, read every word, then random traffic
      next_wdata = random_word();
      if (cycle < DEPTH) begin
        next_en   = 1'b1;
        next_we   = 1'b1;
        next_addr = ADDR_WIDTH'(cycle);
      end else if (cycle < 2 * DEPTH) begin
        next_en   = 1'b1;
        next_we   = 1'b0;
        next_addr = ADDR_WIDTH'(cycle - DEPTH);
      end else if (cycle < 2 * DEPTH + RANDOM_OPS) begin
        next_en   = ($urandom % 4) != 0;
        next_we   = ($urandom % 2) != 0;
        next_addr = ADDR_WIDTH'($urandom % DEPTH);
      end else begin
        next_en   = 1'b0;
        next_we   = 1'b0;
        next_addr = '0;
      end

      // rdata holds through idle cycles and is unspecified after a write
      if (next_en && !next_we) begin
        last_read       = model[next_addr];
        last_read_valid = 1'b1;
      end else if (next_en && next_we) begin
        model[next_addr] = next_wdata;
        last_read_valid  = 1'b0;
      end
      expect_valid[0] = last_read_valid;
      expect_data[0]  = last_read;

      en    <= next_en;
      we    <= next_we;
      addr  <= next_addr;
      wdata <= next_wdata;
      cycle++;
    end

    assign done[index] = (cycle > 2 * DEPTH + RANDOM_OPS + 2);

    final begin
      $display("%0dx%0d: %0d reads checked", DEPTH, WIDTH, reads_checked);
      if (reads_checked < DEPTH) begin
        $error("%0dx%0d: only %0d reads checked", DEPTH, WIDTH, reads_checked);
      end
    end
  end

  initial begin
    wait (&done);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
