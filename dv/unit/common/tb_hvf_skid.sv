module tb_hvf_skid;

  localparam int WIDTH = 20;
  localparam int RANDOM_CYCLES = 4000;
  localparam int STREAM_CYCLES = 1000;
  localparam real THROUGHPUT_MIN = 0.99;

  logic             clk = 1'b0;
  logic             rst_n;
  logic             s_valid = 1'b0;
  logic [WIDTH-1:0] s_data = '0;
  logic             s_ready;
  logic             m_valid;
  logic             m_ready = 1'b0;
  logic [WIDTH-1:0] m_data;

  logic [WIDTH-1:0] model              [$];
  int               errors = 0;
  int               sent = 0;
  int               received = 0;
  int               valid_percent = 50;
  int               ready_percent = 50;

  always #5 clk = ~clk;

  hvf_skid #(
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data)
  );

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  // scoreboard
  always @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
      if (s_ready) fail("s_ready during reset");
      if (m_valid) fail("m_valid during reset");
    end else begin
      if (m_valid && m_ready) begin
        if (model.size() == 0) fail("output word that was never sent");
        else if (m_data !== model[0]) fail($sformatf("m_data %h, expected %h", m_data, model[0]));
        else void'(model.pop_front());
        received++;
      end
      if (s_valid && s_ready) begin
        model.push_back(s_data);
        sent++;
      end
    end
  end

  // source holds its word until taken, sink stalls at random
  always @(posedge clk) begin
    if (!s_valid || s_ready) begin
      s_valid <= ($urandom % 100) < valid_percent;
      s_data  <= WIDTH'($urandom);
    end
    m_ready <= ($urandom % 100) < ready_percent;
  end

  task automatic run_phase(input int valid_p, input int ready_p, input int cycles);
    valid_percent = valid_p;
    ready_percent = ready_p;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic reset_pulse();
    #3 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #4 rst_n = 1'b1;
  endtask

  task automatic measure_stream();
    int moved;
    moved = 0;
    run_phase(100, 100, 10);
    repeat (STREAM_CYCLES) begin
      @(posedge clk);
      if (m_valid && m_ready) moved++;
    end
    $display("FIGURE skid_throughput %0.3f", real'(moved) / STREAM_CYCLES);
    if (real'(moved) / STREAM_CYCLES < THROUGHPUT_MIN) begin
      fail($sformatf("%0d words in %0d cycles at full load", moved, STREAM_CYCLES));
    end
  endtask

  // a falling edge before the first clock edge starts every asynchronous reset
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #4 rst_n = 1'b1;

    measure_stream();
    run_phase(100, 50, RANDOM_CYCLES / 4);
    run_phase(50, 100, RANDOM_CYCLES / 4);
    run_phase(90, 10, RANDOM_CYCLES / 4);

    // reset with both slots full, then a word offered in the first cycle after it
    run_phase(100, 0, 8);
    reset_pulse();
    run_phase(100, 70, RANDOM_CYCLES / 4);
    reset_pulse();

    run_phase(0, 100, 8);
    if (model.size() != 0) fail($sformatf("%0d words lost", model.size()));

    $display("sent %0d received %0d", sent, received);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
