module tb_hvf_log2;

  localparam int IN_W = 128;
  localparam int OUT_W = 24;
  localparam int FINE_W = 28;
  localparam int LATENCY = 5;
  localparam int SWEEP_STEPS = 1024;
  localparam int SMALL_LIMIT = 1 << 16;
  localparam int RANDOM_COUNT = 20000;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam real ERROR_UNIT = 1.0 / 32768.0;
  // the output with the fraction bits of y must stay within 2^-19
  localparam real FINE_LIMIT = 1.0 / 16.0;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              in_valid = 1'b0;
  logic [  IN_W-1:0] in_data = '0;
  logic              out_valid;
  logic [ OUT_W-1:0] out_data;
  logic [FINE_W-1:0] out_fine;

  logic [  IN_W-1:0] sent             [$];
  int                errors = 0;
  int                checked = 0;
  real               worst = 0.0;
  real               worst_fine = 0.0;
  real               worst_below_top = 0.0;
  logic [  IN_W-1:0] worst_input = '0;
  int                cycles = 0;

  always #5 clk = ~clk;

  hvf_log2 #(
      .IN_W(IN_W)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_data (out_data),
      .out_fine (out_fine)
  );

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  // log2 in double precision from the top 53 bits
  function automatic real reference_log2(input logic [IN_W-1:0] value);
    int lead;
    logic [IN_W-1:0] top;
    lead = 0;
    for (int i = 0; i < IN_W; i++) if (value[i]) lead = i;
    if (lead > 52) begin
      top = value >> (lead - 52);
      return $ln(real'(top[52:0])) / $ln(2.0) + real'(lead - 52);
    end
    return $ln(real'(value[52:0])) / $ln(2.0);
  endfunction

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
        if (sent.size() == 0) begin
          fail("output without input");
        end else begin
          logic [IN_W-1:0] value;
          real got;
          real error;
          value = sent.pop_front();
          got   = real'($signed(out_data)) / 65536.0;
          error = got - reference_log2(value);
          if (error < 0.0) error = -error;
          error = error / ERROR_UNIT;
          checked++;
          if (value[IN_W-1] == 1'b0 && error > worst_below_top) worst_below_top = error;
          if (error > worst) begin
            worst = error;
            worst_input = value;
          end
          if (error > 1.0) fail($sformatf("log2(%0d) = %f, error %f x 2^-15", value, got, error));
          got   = real'($signed(out_fine)) / 1048576.0;
          error = got - reference_log2(value);
          if (error < 0.0) error = -error;
          error = error / ERROR_UNIT;
          if (error > worst_fine) worst_fine = error;
          if (error > FINE_LIMIT)
            fail($sformatf("fine log2(%0d) = %f, error %f x 2^-15", value, got, error));
        end
      end
      if (in_valid) sent.push_back(in_data);
    end
  end

  // stimulus queue, one input per cycle
  logic [IN_W-1:0] stimulus[$];

  always @(posedge clk) begin
    if (stimulus.size() != 0) begin
      in_valid <= 1'b1;
      in_data  <= stimulus.pop_front();
    end else begin
      in_valid <= 1'b0;
    end
  end

  task automatic send(input logic [IN_W-1:0] value);
    stimulus.push_back(value);
  endtask

  function automatic logic [IN_W-1:0] random_wide();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  task automatic drain();
    while (stimulus.size() != 0) @(posedge clk);
    repeat (LATENCY + 2) @(posedge clk);
    if (sent.size() != 0) fail($sformatf("%0d results missing", sent.size()));
  endtask

  initial begin
    logic [IN_W-1:0] base;
    logic [IN_W-1:0] step;
    logic [IN_W-1:0] value;
    int exponent;

    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #4 rst_n = 1'b1;

    // small inputs, every value
    for (int v = 1; v < SMALL_LIMIT; v++) send(IN_W'(v));

    // every exponent, both ends, an even mantissa sweep with random low bits
    for (exponent = 0; exponent < IN_W; exponent++) begin
      base = IN_W'(1) << exponent;
      send(base);
      send((base << 1) - 1);
      if (exponent > 10) begin
        step = base >> 10;
        for (int k = 0; k < SWEEP_STEPS; k++) begin
          value = base + step * IN_W'(k) + (random_wide() & (step - 1));
          send(value);
        end
      end
    end

    // random points with random exponents
    for (int k = 0; k < RANDOM_COUNT; k++) begin
      exponent = $urandom_range(IN_W - 1, 0);
      value = random_wide() & ((IN_W'(1) << exponent) - 1);
      send(value | (IN_W'(1) << exponent));
    end
    drain();

    // reset with operations in flight, then an input in the first cycle after it
    for (int k = 0; k < LATENCY - 2; k++) send(random_wide());
    while (stimulus.size() != 0) @(posedge clk);
    #3 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    send(IN_W'(3));
    #4 rst_n = 1'b1;
    send({IN_W{1'b1}});
    drain();
    if (checked < SMALL_LIMIT) fail($sformatf("only %0d results checked", checked));

    $display("checked %0d, worst at %0d", checked, worst_input);
    $display("FIGURE log2_worst_error %0.4f", worst);
    $display("FIGURE log2_worst_error_below_2^%0d %0.4f", IN_W - 1, worst_below_top);
    $display("FIGURE log2_fine_worst_error %0.4f", worst_fine);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
