module tb_hvf_fifo;

`ifdef TB_DEPTH
  localparam int DEPTH = `TB_DEPTH;
`else
  localparam int DEPTH = 8;
`endif
`ifdef TB_AFULL_LEVEL
  localparam int AFULL_LEVEL = `TB_AFULL_LEVEL;
`else
  localparam int AFULL_LEVEL = DEPTH - 2;
`endif
  localparam int WIDTH = 24;
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int RANDOM_CYCLES = 6000;

  logic                   clk = 1'b0;
  logic                   rst_n;
  logic                   push_req = 1'b0;
  logic                   pop_req = 1'b0;
  logic [      WIDTH-1:0] push_data = '0;
  logic                   push;
  logic                   pop;
  logic [      WIDTH-1:0] pop_data;
  logic                   full;
  logic                   empty;
  logic                   almost_full;
  logic [COUNT_WIDTH-1:0] count;

  logic [      WIDTH-1:0] model             [$];
  int                     errors = 0;
  int                     pushes = 0;
  int                     pops = 0;
  int                     push_percent = 50;
  int                     pop_percent = 50;

  always #5 clk = ~clk;

  assign push = push_req & ~full;
  assign pop  = pop_req & ~empty;

  hvf_fifo #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .AFULL_LEVEL(AFULL_LEVEL)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (push),
      .push_data  (push_data),
      .pop        (pop),
      .pop_data   (pop_data),
      .full       (full),
      .empty      (empty),
      .almost_full(almost_full),
      .count      (count)
  );

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  // scoreboard
  always @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      if (int'(count) != model.size())
        fail($sformatf("count %0d, model holds %0d", count, model.size()));
      if (full !== (model.size() == DEPTH)) fail($sformatf("full %b at %0d", full, model.size()));
      if (empty !== (model.size() == 0)) fail($sformatf("empty %b at %0d", empty, model.size()));
      if (almost_full !== (model.size() >= AFULL_LEVEL)) begin
        fail($sformatf("almost_full %b at %0d", almost_full, model.size()));
      end
      if (pop) begin
        if (model.size() == 0) fail("pop with empty model");
        else if (pop_data !== model[0])
          fail($sformatf("pop_data %h, expected %h", pop_data, model[0]));
        else void'(model.pop_front());
        pops++;
      end
      if (push) begin
        model.push_back(push_data);
        pushes++;
      end
    end
  end

  // stimulus
  always @(posedge clk) begin
    push_req  <= ($urandom % 100) < push_percent;
    pop_req   <= ($urandom % 100) < pop_percent;
    push_data <= WIDTH'($urandom);
  end

  task automatic run_phase(input int push_p, input int pop_p, input int cycles);
    push_percent = push_p;
    pop_percent  = pop_p;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic reset_pulse();
    #3 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #4 rst_n = 1'b1;
  endtask

  // a falling edge before the first clock edge starts every asynchronous reset
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #4 rst_n = 1'b1;

    // fill, overfill attempts, drain
    run_phase(100, 0, DEPTH + 4);
    run_phase(0, 100, DEPTH + 4);
    run_phase(100, 100, 50);

    // random traffic at several loads
    run_phase(90, 30, RANDOM_CYCLES / 4);
    run_phase(30, 90, RANDOM_CYCLES / 4);
    run_phase(50, 50, RANDOM_CYCLES / 4);

    // reset under traffic, push in the first cycle after it
    run_phase(100, 10, DEPTH);
    reset_pulse();
    run_phase(100, 50, RANDOM_CYCLES / 4);
    reset_pulse();

    run_phase(0, 100, DEPTH + 4);
    if (model.size() != 0) fail($sformatf("%0d words left after drain", model.size()));
    if (pushes < RANDOM_CYCLES / 4) fail($sformatf("only %0d pushes", pushes));

    $display("pushes %0d pops %0d", pushes, pops);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
