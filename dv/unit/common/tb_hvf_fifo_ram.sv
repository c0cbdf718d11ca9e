module tb_hvf_fifo_ram;

  localparam int CONFIGS = 6;
  localparam int RANDOM_CYCLES = 6000;
  localparam int ARRAY_BITS_MAX = 4096;

  // small flop arrays, and arrays over the limit that take macros when defined
  function automatic int cfg_depth(input int index);
    int depths[CONFIGS] = '{2, 4, 16, 64, 32, 128};
    return depths[index];
  endfunction

  function automatic int cfg_width(input int index);
    int widths[CONFIGS] = '{24, 16, 8, 68, 227, 40};
    return widths[index];
  endfunction

  function automatic int cfg_afull(input int index);
    int levels[CONFIGS] = '{1, 3, 15, 60, 18, 100};
    return levels[index];
  endfunction

  logic clk = 1'b0;
  logic rst_n;
  int   push_percent = 50;
  int   pop_percent = 50;
  int   errors = 0;

  always #5 clk = ~clk;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  for (genvar index = 0; index < CONFIGS; index++) begin : g_cfg
    localparam int DEPTH = cfg_depth(index);
    localparam int WIDTH = cfg_width(index);
    localparam int AFULL_LEVEL = cfg_afull(index);
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
    localparam int RANDOM_WIDTH = (WIDTH + 31) / 32 * 32;
`ifdef HVF_ASAP7_MACROS
    localparam int EXPECT_MACROS = int'(DEPTH * WIDTH > ARRAY_BITS_MAX);
`else
    localparam int EXPECT_MACROS = 0;
`endif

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

    logic [      WIDTH-1:0] model           [$];
    int                     pushes = 0;
    int                     pops = 0;
    int                     deep_pops = 0;
    int                     full_seen = 0;
    int                     max_count = 0;

    assign push = push_req & ~full;
    assign pop  = pop_req & ~empty;

    hvf_fifo_ram #(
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

    function automatic logic [WIDTH-1:0] random_word();
      logic [RANDOM_WIDTH-1:0] word;
      for (int part = 0; part < RANDOM_WIDTH / 32; part++) word[part*32+:32] = $urandom;
      return word[WIDTH-1:0];
    endfunction

    initial begin
      if (dut.u_ram.USE_MACROS != EXPECT_MACROS) begin
        fail($sformatf(
             "%0dx%0d: macro path %0d, expected %0d",
             DEPTH,
             WIDTH,
             dut.u_ram.USE_MACROS,
             EXPECT_MACROS
             ));
      end
    end

    // scoreboard: the head word shows whenever empty is low
    always @(posedge clk) begin
      if (!rst_n) begin
        model.delete();
      end else begin
        if (int'(count) != model.size()) begin
          fail($sformatf("%0dx%0d: count %0d, model holds %0d", DEPTH, WIDTH, count, model.size()));
        end
        if (full !== (model.size() == DEPTH)) begin
          fail($sformatf("%0dx%0d: full %b at %0d", DEPTH, WIDTH, full, model.size()));
        end
        if (empty !== (model.size() == 0)) begin
          fail($sformatf("%0dx%0d: empty %b at %0d", DEPTH, WIDTH, empty, model.size()));
        end
        if (almost_full !== (model.size() >= AFULL_LEVEL)) begin
          fail($sformatf("%0dx%0d: almost_full %b at %0d", DEPTH, WIDTH, almost_full, model.size()
               ));
        end
        if (model.size() > 0 && pop_data !== model[0]) begin
          fail($sformatf("%0dx%0d: pop_data %h, expected %h", DEPTH, WIDTH, pop_data, model[0]));
        end
        if (full) full_seen++;
        if (model.size() > max_count) max_count = model.size();
        if (pop) begin
          if (model.size() == 0) fail($sformatf("%0dx%0d: pop with empty model", DEPTH, WIDTH));
          else void'(model.pop_front());
          if (int'(count) > 3) deep_pops++;
          pops++;
        end
        if (push) begin
          model.push_back(push_data);
          pushes++;
        end
      end
    end

    // stimulus, with the pop side held back as often as the push side
    always @(posedge clk) begin
      push_req  <= ($urandom % 100) < push_percent;
      pop_req   <= ($urandom % 100) < pop_percent;
      push_data <= random_word();
    end

    final begin
      $display("%0dx%0d: pushes %0d pops %0d, %0d pops from deep, %0d cycles full", DEPTH, WIDTH,
               pushes, pops, deep_pops, full_seen);
    end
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
    int depth_max;
    depth_max = 0;
    for (int index = 0; index < CONFIGS; index++) begin
      if (cfg_depth(index) > depth_max) depth_max = cfg_depth(index);
    end
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #4 rst_n = 1'b1;

    // fill, overfill attempts, drain
    run_phase(100, 0, depth_max + 4);
    run_phase(0, 100, depth_max + 4);
    run_phase(100, 100, 50);

    // random traffic at several loads, with pops held back for stretches
    run_phase(90, 30, RANDOM_CYCLES / 4);
    run_phase(30, 90, RANDOM_CYCLES / 4);
    run_phase(50, 50, RANDOM_CYCLES / 4);
    run_phase(100, 100, 200);
    run_phase(95, 95, RANDOM_CYCLES / 4);

    // reset under traffic, push in the first cycle after it
    run_phase(100, 10, depth_max);
    reset_pulse();
    run_phase(100, 50, RANDOM_CYCLES / 4);
    run_phase(70, 70, RANDOM_CYCLES / 4);
    reset_pulse();

    run_phase(0, 100, depth_max + 4);
    if (g_cfg[0].model.size() + g_cfg[1].model.size() + g_cfg[2].model.size() +
        g_cfg[3].model.size() + g_cfg[4].model.size() + g_cfg[5].model.size() != 0) begin
      fail("words left after drain");
    end
    check_config(0, g_cfg[0].pushes, g_cfg[0].deep_pops, g_cfg[0].max_count);
    check_config(1, g_cfg[1].pushes, g_cfg[1].deep_pops, g_cfg[1].max_count);
    check_config(2, g_cfg[2].pushes, g_cfg[2].deep_pops, g_cfg[2].max_count);
    check_config(3, g_cfg[3].pushes, g_cfg[3].deep_pops, g_cfg[3].max_count);
    check_config(4, g_cfg[4].pushes, g_cfg[4].deep_pops, g_cfg[4].max_count);
    check_config(5, g_cfg[5].pushes, g_cfg[5].deep_pops, g_cfg[5].max_count);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // every queue filled, and the deeper ones read back through the ram
  task automatic check_config(input int index, input int pushes, input int deep_pops,
                              input int max_count);
    if (pushes < RANDOM_CYCLES / 4) begin
      fail($sformatf("config %0d: only %0d pushes", index, pushes));
    end
    if (max_count != cfg_depth(index)) begin
      fail($sformatf("config %0d: never full, %0d words at most", index, max_count));
    end
    if (cfg_depth(index) > 4 && deep_pops < RANDOM_CYCLES / 4) begin
      fail($sformatf("config %0d: only %0d pops with more than 3 words held", index, deep_pops));
    end
  endtask

endmodule
