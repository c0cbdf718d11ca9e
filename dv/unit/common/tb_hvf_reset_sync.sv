module tb_hvf_reset_sync;

  localparam int PULSES = 300;

  logic clk = 1'b0;
  logic rst_n;
  logic rst_sync_n;
  logic port_rdy;
  int   errors = 0;

  always #5 clk = ~clk;

  hvf_reset_sync dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n),
      .port_rdy  (port_rdy)
  );

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  // the ports' copy of the last stage follows it in every cycle and at once in reset
  always @(rst_sync_n or port_rdy) begin
    #0.1;
    if (port_rdy !== rst_sync_n) fail("port ready differs from the synchronized reset");
  end

  // reset goes low away from the clock edge and must reach the output at once
  task automatic assert_reset();
    repeat (1 + $urandom % 8) #1;
    rst_n = 1'b0;
    #0.5;
    if (rst_sync_n !== 1'b0) fail("output not asserted asynchronously");
  endtask

  // called at a falling edge, so the release stays clear of the rising one
  task automatic release_reset();
    repeat (1 + $urandom % 4) #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (rst_sync_n !== 1'b0) fail("output released after one edge");
    @(posedge clk);
    #1;
    if (rst_sync_n !== 1'b1) fail("output not released after two edges");
  endtask

  // a falling edge before the first clock edge starts every asynchronous reset
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    if (rst_sync_n !== 1'b0) fail("output released at start");
    @(negedge clk);
    release_reset();

    repeat (PULSES) begin
      repeat ($urandom % 4) @(posedge clk);
      assert_reset();
      case ($urandom % 3)
        0: ;
        1: @(posedge clk);
        default: repeat (1 + $urandom % 3) @(posedge clk);
      endcase

      // a glitch between the two synchronizer edges keeps the output low
      if ($urandom % 4 == 0) begin
        repeat (1 + $urandom % 3) #1;
        rst_n = 1'b1;
        @(posedge clk);
        #1 rst_n = 1'b0;
        #0.5;
        if (rst_sync_n !== 1'b0) fail("output released by a glitch");
        @(posedge clk);
      end

      @(negedge clk);
      release_reset();
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
