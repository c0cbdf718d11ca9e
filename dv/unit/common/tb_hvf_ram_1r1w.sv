module tb_hvf_ram_1r1w;

  localparam int CONFIGS = 13;
  localparam int RANDOM_OPS = 4000;
  localparam int ARRAY_BITS_MAX = 4096;

  // block sizes from 32 to 256 words, plus odd depths and a small array
  function automatic int cfg_depth(input int index);
    int depths[CONFIGS] = '{128, 32, 256, 256, 64, 32, 256, 64, 128, 96, 48, 200, 16};
    return depths[index];
  endfunction

  function automatic int cfg_width(input int index);
    int widths[CONFIGS] = '{512, 512, 512, 256, 256, 2048, 2048, 2048, 2048, 256, 2048, 100, 64};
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

    logic                  wen = 1'b0;
    logic [ADDR_WIDTH-1:0] waddr = '0;
    logic [     WIDTH-1:0] wdata = '0;
    logic                  ren = 1'b0;
    logic [ADDR_WIDTH-1:0] raddr = '0;
    logic [     WIDTH-1:0] rdata;

    logic [     WIDTH-1:0] model                  [DEPTH];
    logic [     WIDTH-1:0] expect_data            [    2];
    logic                  expect_valid           [    2] = '{1'b0, 1'b0};
    logic [     WIDTH-1:0] last_read;
    logic                  last_read_valid = 1'b0;
    int                    cycle = 0;
    int                    reads_checked = 0;
    int                    collisions = 0;

    hvf_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) dut (
        .clk  (clk),
        .wen  (wen),
        .waddr(waddr),
        .wdata(wdata),
        .ren  (ren),
        .raddr(raddr),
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

    // rdata seen at an edge answers the read issued two edges before
    always @(posedge clk) begin
      logic                  next_wen;
      logic [ADDR_WIDTH-1:0] next_waddr;
      logic                  next_ren;
      logic [ADDR_WIDTH-1:0] next_raddr;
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

      // write every word, then read each word while rewriting it, then random traffic
      next_wdata = random_word();
      if (cycle < DEPTH) begin
        next_wen   = 1'b1;
        next_waddr = ADDR_WIDTH'(cycle);
        next_ren   = 1'b0;
        next_raddr = '0;
      end else if (cycle < 2 * DEPTH) begin
        next_wen   = 1'b1;
        next_waddr = ADDR_WIDTH'(cycle - DEPTH);
        next_ren   = 1'b1;
        next_raddr = ADDR_WIDTH'(cycle - DEPTH);
      end else if (cycle < 2 * DEPTH + RANDOM_OPS) begin
        next_wen   = ($urandom % 2) != 0;
        next_waddr = ADDR_WIDTH'($urandom % DEPTH);
        next_ren   = ($urandom % 3) != 0;
        next_raddr = ($urandom % 4) == 0 ? next_waddr : ADDR_WIDTH'($urandom % DEPTH);
      end else begin
        next_wen   = 1'b0;
        next_waddr = '0;
        next_ren   = 1'b0;
        next_raddr = '0;
      end

      // a read of the word being written returns the old word
      if (next_ren) begin
        last_read       = model[next_raddr];
        last_read_valid = 1'b1;
        if (next_wen && next_waddr == next_raddr) collisions++;
      end
      if (next_wen) model[next_waddr] = next_wdata;
      expect_valid[0] = last_read_valid;
      expect_data[0]  = last_read;

      wen   <= next_wen;
      waddr <= next_waddr;
      wdata <= next_wdata;
      ren   <= next_ren;
      raddr <= next_raddr;
      cycle++;
    end

    assign done[index] = (cycle > 2 * DEPTH + RANDOM_OPS + 2);

    final begin
      $display("%0dx%0d: %0d reads checked, %0d on the word being written", DEPTH, WIDTH,
               reads_checked, collisions);
      if (collisions < DEPTH) begin
        $error("%0dx%0d: only %0d reads of the word being written", DEPTH, WIDTH, collisions);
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
