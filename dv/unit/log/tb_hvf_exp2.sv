module tb_hvf_exp2;

  localparam int IN_W = 26;
  localparam int EXP_W = 8;
  localparam int MANT_W = 18;
  localparam int FRAC_W = 16;
  localparam int LATENCY = 3;
  localparam int RANDOM_COUNT = 20000;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam real ERROR_UNIT = 1.0 / 65536.0;
  localparam int EXP_MAX = (1 << (EXP_W - 1)) - 1;
  localparam int EXP_MIN = -(1 << (EXP_W - 1));

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              in_valid = 1'b0;
  logic [  IN_W-1:0] in_data = '0;
  logic              out_valid;
  logic [MANT_W-1:0] out_mant;
  logic [ EXP_W-1:0] out_exp;

  logic [  IN_W-1:0] sent             [$];
  logic [  IN_W-1:0] stimulus         [$];
  int                errors = 0;
  int                checked = 0;
  int                saturated = 0;
  real               worst = 0.0;
  logic [  IN_W-1:0] worst_input = '0;
  int                cycles = 0;

  always #5 clk = ~clk;

  hvf_exp2 #(
      .IN_W (IN_W),
      .EXP_W(EXP_W)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_mant (out_mant),
      .out_exp  (out_exp)
  );

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  task automatic check(input logic [IN_W-1:0] value);
    int  integer_part;
    int  exponent;
    real argument;
    real error;
    argument = real'($signed(value)) / 65536.0;
    integer_part = $signed(value) >>> FRAC_W;
    exponent = $signed(out_exp);
    checked++;
    if (integer_part > EXP_MAX || (integer_part == EXP_MAX && out_exp != EXP_W'(EXP_MAX))) begin
      saturated++;
      if (exponent != EXP_MAX || out_mant != {MANT_W{1'b1}}) begin
        fail($sformatf("exp2(%f) not saturated high: %0d, %0d", argument, out_mant, exponent));
      end
      return;
    end
    if (integer_part < EXP_MIN) begin
      saturated++;
      if (exponent != EXP_MIN || out_mant != MANT_W'(1 << (MANT_W - 1))) begin
        fail($sformatf("exp2(%f) not saturated low: %0d, %0d", argument, out_mant, exponent));
      end
      return;
    end
    if (out_mant[MANT_W-1] !== 1'b1)
      fail($sformatf("exp2(%f) mantissa %0d not normalized", argument, out_mant));
    error = real'(out_mant) / 131072.0 * $pow(2.0, real'(exponent) - argument) - 1.0;
    if (error < 0.0) error = -error;
    error = error / ERROR_UNIT;
    if (error > worst) begin
      worst = error;
      worst_input = value;
    end
    if (error > 1.0)
      fail($sformatf(
           "exp2(%f) = %0d x 2^%0d, error %f x 2^-16", argument, out_mant, exponent - 17, error));
  endtask

  // scoreboard
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      fail("watchdog expired");
      $finish;
    end
    if (!rst_n) begin
      sent.delete();
      if (out_valid) fail("output valid during reset");
    end else begin
      if (out_valid) begin
        if (sent.size() == 0) fail("output without input");
        else check(sent.pop_front());
      end
      if (in_valid) sent.push_back(in_data);
    end
  end

  // stimulus queue, one input per cycle
  always @(posedge clk) begin
    if (stimulus.size() != 0) begin
      in_valid <= 1'b1;
      in_data  <= stimulus.pop_front();
    end else begin
      in_valid <= 1'b0;
    end
  end

  task automatic send(input int integer_part, input int fraction);
    stimulus.push_back(IN_W'((integer_part << FRAC_W) + fraction));
  endtask

  task automatic drain();
    while (stimulus.size() != 0) @(posedge clk);
    repeat (LATENCY + 2) @(posedge clk);
    if (sent.size() != 0) fail($sformatf("%0d results missing", sent.size()));
  endtask

  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #4 rst_n = 1'b1;

    // every fraction at three exponents
    for (int f = 0; f < (1 << FRAC_W); f++) begin
      send(0, f);
      send(-1, f);
      send(EXP_MAX - 1, f);
    end

    // every exponent, both ends of the fraction and a sweep
    for (int e = EXP_MIN; e <= EXP_MAX; e++) begin
      send(e, 0);
      send(e, (1 << FRAC_W) - 1);
      for (int k = 0; k < 256; k++) send(e, (k << 8) + $urandom_range(255, 0));
    end

    // saturation beyond the exponent range
    send(EXP_MAX + 1, 0);
    send(EXP_MIN - 1, 12345);
    send((1 << (IN_W - FRAC_W - 1)) - 1, (1 << FRAC_W) - 1);
    send(-(1 << (IN_W - FRAC_W - 1)), 0);

    for (int k = 0; k < RANDOM_COUNT; k++) stimulus.push_back(IN_W'($urandom));
    drain();

    // reset with operations in flight, then an input in the first cycle after it
    send(1, 1);
    send(2, 2);
    while (stimulus.size() != 0) @(posedge clk);
    #3 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    send(3, 3);
    #4 rst_n = 1'b1;
    drain();
    if (saturated < 4) fail($sformatf("only %0d saturated results", saturated));

    $display("checked %0d, worst at %0d", checked, $signed(worst_input));
    $display("FIGURE exp2_worst_error %0.4f", worst);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
