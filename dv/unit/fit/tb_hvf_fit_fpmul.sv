module tb_hvf_fit_fpmul;

  localparam int MANT_W = 32;
  localparam int EXP_W = 12;
  localparam int TAG_W = 5;
  localparam int FP_W = 1 + EXP_W + MANT_W;
  localparam int LATENCY = 3;
  localparam int RANDOM_COUNT = 30000;
  localparam int WATCHDOG_CYCLES = 400000;

  typedef struct {
    int               cycle;
    logic [TAG_W-1:0] tag;
    logic [FP_W-1:0]  a;
    logic [FP_W-1:0]  b;
  } operation_t;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             in_valid = 1'b0;
  logic [TAG_W-1:0] in_tag = '0;
  logic [ FP_W-1:0] in_a = '0;
  logic [ FP_W-1:0] in_b = '0;
  logic             out_valid;
  logic [TAG_W-1:0] out_tag;
  logic [ FP_W-1:0] out_value;

  operation_t       sent[$];
  operation_t       stimulus[$];
  int               errors = 0;
  int               checked = 0;
  int               cycles = 0;

  always #5 clk = ~clk;

  hvf_fit_fpmul #(
      .MANT_W(MANT_W),
      .EXP_W (EXP_W),
      .TAG_W (TAG_W)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_tag   (in_tag),
      .in_a     (in_a),
      .in_b     (in_b),
      .out_valid(out_valid),
      .out_tag  (out_tag),
      .out_value(out_value)
  );

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  // a mantissa holds its leading one in the top bit; the product is normalized
  // by at most one place and its low bits are truncated
  function automatic logic [FP_W-1:0] reference_mul(input logic [FP_W-1:0] a, input logic [FP_W-1:0] b);
    logic [2*MANT_W-1:0] product;
    logic [EXP_W-1:0] exponent;
    logic [MANT_W-1:0] mantissa;
    if (a[MANT_W-1:0] == '0 || b[MANT_W-1:0] == '0) return '0;
    product  = a[MANT_W-1:0] * b[MANT_W-1:0];
    exponent = a[MANT_W+:EXP_W] + b[MANT_W+:EXP_W];
    if (product[2*MANT_W-1]) begin
      mantissa = product[2*MANT_W-1-:MANT_W];
      exponent = exponent + 1'b1;
    end else begin
      mantissa = product[2*MANT_W-2-:MANT_W];
    end
    return {a[FP_W-1] ^ b[FP_W-1], exponent, mantissa};
  endfunction

  // scoreboard
  always @(posedge clk) begin
    if (!rst_n) begin
      sent.delete();
      if (out_valid) fail("output valid during reset");
    end else begin
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        fail("watchdog expired");
        $finish;
      end
      if (out_valid) begin
        if (sent.size() == 0) begin
          fail("output without input");
        end else begin
          operation_t operation;
          logic [FP_W-1:0] expected;
          operation = sent.pop_front();
          expected  = reference_mul(operation.a, operation.b);
          checked++;
          if (cycles - operation.cycle != LATENCY)
            fail($sformatf("result after %0d cycles", cycles - operation.cycle));
          if (out_tag !== operation.tag)
            fail($sformatf("tag %0d, expected %0d", out_tag, operation.tag));
          if (out_value !== expected)
            fail($sformatf("%h * %h = %h, expected %h", operation.a, operation.b, out_value, expected));
        end
      end else if (sent.size() != 0 && cycles - sent[0].cycle >= LATENCY) begin
        fail($sformatf("no result %0d cycles after input", cycles - sent[0].cycle));
        void'(sent.pop_front());
      end
      if (in_valid) begin
        operation_t operation;
        operation.cycle = cycles;
        operation.tag = in_tag;
        operation.a = in_a;
        operation.b = in_b;
        sent.push_back(operation);
      end
    end
  end

  // stimulus, a gap of random length before each operation
  int gap_limit = 0;

  always @(posedge clk) begin
    if (stimulus.size() != 0 && $urandom_range(gap_limit, 0) == 0) begin
      operation_t operation;
      operation = stimulus.pop_front();
      in_valid <= 1'b1;
      in_tag   <= operation.tag;
      in_a     <= operation.a;
      in_b     <= operation.b;
    end else begin
      in_valid <= 1'b0;
    end
  end

  function automatic logic [FP_W-1:0] random_operand();
    logic [MANT_W-1:0] mantissa;
    mantissa = $urandom;
    case ($urandom_range(9, 0))
      0: mantissa = '0;
      1: mantissa = '1;
      2: mantissa = {1'b1, {(MANT_W - 1) {1'b0}}};
      default: mantissa[MANT_W-1] = 1'b1;
    endcase
    return {1'($urandom), EXP_W'($urandom), mantissa};
  endfunction

  task automatic send(input logic [FP_W-1:0] a, input logic [FP_W-1:0] b);
    operation_t operation;
    operation.cycle = 0;
    operation.tag = TAG_W'($urandom);
    operation.a = a;
    operation.b = b;
    stimulus.push_back(operation);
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
    repeat (2) @(posedge clk);

    // back to back, then with gaps
    for (int k = 0; k < RANDOM_COUNT / 2; k++) send(random_operand(), random_operand());
    drain();
    gap_limit = 3;
    for (int k = 0; k < RANDOM_COUNT / 2; k++) send(random_operand(), random_operand());
    drain();

    // reset with operations in flight, then an operation in the first cycle after it
    gap_limit = 0;
    for (int k = 0; k < LATENCY; k++) send(random_operand(), random_operand());
    while (stimulus.size() != 0) @(posedge clk);
    #3 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    send(random_operand(), random_operand());
    #4 rst_n = 1'b1;
    send(random_operand(), random_operand());
    drain();

    if (checked < RANDOM_COUNT) fail($sformatf("only %0d results checked", checked));
    $display("checked %0d products", checked);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
