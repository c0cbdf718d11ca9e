module tb_hvf_fit_acc;

  localparam int WIDTH = 96;
  localparam int LOW_W = 32;
  localparam int MID_W = 32;
  localparam int LATENCY = 2;
  localparam int RANDOM_CYCLES = 40000;
  localparam int WATCHDOG_CYCLES = 200000;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             clear = 1'b0;
  logic             add = 1'b0;
  logic [WIDTH-1:0] addend = '0;
  logic             busy;
  logic [WIDTH-1:0] sum;

  logic [WIDTH-1:0] model_sum = '0;
  logic [LATENCY-1:0] model_adds = '0;
  wire                model_busy = |model_adds;
  int               errors = 0;
  int               checked = 0;
  int               cycles = 0;

  always #5 clk = ~clk;

  hvf_fit_acc #(
      .WIDTH(WIDTH),
      .LOW_W(LOW_W),
      .MID_W(MID_W)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .add   (add),
      .addend(addend),
      .busy  (busy),
      .sum   (sum)
  );

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  // reference: busy for LATENCY cycles after an add, the sum is complete once busy is low
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_sum  <= '0;
      model_adds <= '0;
    end else if (clear) begin
      model_sum  <= '0;
      model_adds <= '0;
    end else begin
      model_adds <= {model_adds[LATENCY-2:0], add};
      if (add) model_sum <= model_sum + addend;
    end
  end

  always @(negedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      fail("watchdog expired");
      $finish;
    end
    if (busy !== model_busy) fail($sformatf("busy %b, expected %b", busy, model_busy));
    if (!model_busy) begin
      checked++;
      if (sum !== model_sum) fail($sformatf("sum %h, expected %h", sum, model_sum));
    end
  end

  function automatic logic [WIDTH-1:0] random_addend();
    logic [WIDTH-1:0] value;
    value = {$urandom, $urandom, $urandom};
    case ($urandom_range(4, 0))
      0: value[LOW_W+MID_W-1:0] = '1;
      1: value = '1;
      2: value = value >> $urandom_range(WIDTH - 1, 0);
      default: ;
    endcase
    return value;
  endfunction

  task automatic idle(input int count);
    add   <= 1'b0;
    clear <= 1'b0;
    repeat (count) @(posedge clk);
  endtask

  task automatic run(input int count, input int add_percent, input int clear_percent);
    for (int k = 0; k < count; k++) begin
      if ($urandom_range(99, 0) < clear_percent) begin
        clear  <= 1'b1;
        add    <= 1'b0;
      end else begin
        clear  <= 1'b0;
        add    <= $urandom_range(99, 0) < add_percent;
        addend <= random_addend();
      end
      @(posedge clk);
    end
    idle(3);
  endtask

  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #4 rst_n = 1'b1;
    idle(4);

    // sparse, dense and back-to-back adds, with occasional clears
    run(RANDOM_CYCLES / 4, 30, 0);
    run(RANDOM_CYCLES / 4, 90, 1);
    run(RANDOM_CYCLES / 4, 100, 0);
    run(RANDOM_CYCLES / 4, 60, 5);

    // reset with an add pending, then an add in the first cycle after it
    add    <= 1'b1;
    addend <= '1;
    @(posedge clk);
    #2 rst_n = 1'b0;
    add <= 1'b0;
    repeat (2) @(posedge clk);
    #2 rst_n = 1'b1;
    add    <= 1'b1;
    addend <= random_addend();
    @(posedge clk);
    run(200, 80, 0);

    if (checked < RANDOM_CYCLES / 8) fail($sformatf("only %0d sums checked", checked));
    $display("checked %0d sums", checked);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
