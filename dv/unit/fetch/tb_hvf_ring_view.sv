module tb_hvf_ring_view;

  `include "hvf_params.vh"
  `include "hvf_defs.vh"

  localparam int EVENTS = 20000;
  localparam int WATCHDOG_CYCLES = 200000;

  logic                                     clk = 1'b0;
  logic                                     rst_n = 1'b1;
  logic                                     ing_bc_valid = 1'b0;
  logic [                   HVF_BEAM_W-1:0] ing_bc_beam = '0;
  logic                                     ing_bc_started = 1'b0;
  logic [                    HVF_SEQ_W-1:0] ing_bc_issued = '0;
  logic [                    HVF_SEQ_W-1:0] ing_bc_committed = '0;
  logic [                    HVF_SEQ_W-1:0] ing_bc_oldest = '0;
  logic [                    HVF_SEQ_W-1:0] ing_bc_gen_start = '0;
  logic [                  HVF_DEPTH_W-1:0] ing_bc_issued_slot = '0;
  logic [                    HVF_GEN_W-1:0] ing_bc_gen = '0;
  logic [               HVF_RANGE_OP_W-1:0] ing_bc_range_op = '0;
  logic [                  HVF_RANGE_W-1:0] ing_bc_range_idx = '0;
  logic [                    HVF_SEQ_W-1:0] ing_bc_range_first = '0;
  logic [                    HVF_SEQ_W-1:0] ing_bc_range_last = '0;
  logic                                      ing_bc_range_clear = 1'b0;

  logic [                    HVF_BEAMS-1:0] rv_started;
  logic [          HVF_BEAMS*HVF_SEQ_W-1:0] rv_issued;
  logic [          HVF_BEAMS*HVF_SEQ_W-1:0] rv_committed;
  logic [          HVF_BEAMS*HVF_SEQ_W-1:0] rv_oldest;
  logic [          HVF_BEAMS*HVF_SEQ_W-1:0] rv_gen_start;
  logic [        HVF_BEAMS*HVF_DEPTH_W-1:0] rv_issued_slot;
  logic [          HVF_BEAMS*HVF_GEN_W-1:0] rv_gen;
  logic [           HVF_INVALID_RANGES-1:0] rv_range_valid;
  logic [HVF_INVALID_RANGES*HVF_BEAM_W-1:0] rv_range_beam;
  logic [ HVF_INVALID_RANGES*HVF_SEQ_W-1:0] rv_range_first;
  logic [ HVF_INVALID_RANGES*HVF_SEQ_W-1:0] rv_range_last;

  // model of the view
  bit                                       m_started               [         HVF_BEAMS];
  logic [                    HVF_SEQ_W-1:0] m_issued                [         HVF_BEAMS];
  logic [                    HVF_SEQ_W-1:0] m_committed             [         HVF_BEAMS];
  logic [                    HVF_SEQ_W-1:0] m_oldest                [         HVF_BEAMS];
  logic [                    HVF_SEQ_W-1:0] m_gen_start             [         HVF_BEAMS];
  logic [                  HVF_DEPTH_W-1:0] m_issued_slot           [         HVF_BEAMS];
  logic [                    HVF_GEN_W-1:0] m_gen                   [         HVF_BEAMS];
  bit                                       m_rvalid                [HVF_INVALID_RANGES];
  logic [                   HVF_BEAM_W-1:0] m_rbeam                 [HVF_INVALID_RANGES];
  logic [                    HVF_SEQ_W-1:0] m_rfirst                [HVF_INVALID_RANGES];
  logic [                    HVF_SEQ_W-1:0] m_rlast                 [HVF_INVALID_RANGES];

  int                                       errors = 0;
  int                                       checks = 0;
  int                                       cycles = 0;

  always #2 clk = ~clk;

  hvf_ring_view dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ing_bc_valid      (ing_bc_valid),
      .ing_bc_beam       (ing_bc_beam),
      .ing_bc_started    (ing_bc_started),
      .ing_bc_issued     (ing_bc_issued),
      .ing_bc_committed  (ing_bc_committed),
      .ing_bc_oldest     (ing_bc_oldest),
      .ing_bc_gen_start  (ing_bc_gen_start),
      .ing_bc_issued_slot(ing_bc_issued_slot),
      .ing_bc_gen        (ing_bc_gen),
      .ing_bc_range_op   (ing_bc_range_op),
      .ing_bc_range_idx  (ing_bc_range_idx),
      .ing_bc_range_first(ing_bc_range_first),
      .ing_bc_range_last (ing_bc_range_last),
      .ing_bc_range_clear(ing_bc_range_clear),
      .rv_started        (rv_started),
      .rv_issued         (rv_issued),
      .rv_committed      (rv_committed),
      .rv_oldest         (rv_oldest),
      .rv_gen_start      (rv_gen_start),
      .rv_issued_slot    (rv_issued_slot),
      .rv_gen            (rv_gen),
      .rv_range_valid    (rv_range_valid),
      .rv_range_beam     (rv_range_beam),
      .rv_range_first    (rv_range_first),
      .rv_range_last     (rv_range_last)
  );

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  task automatic model_reset();
    for (int b = 0; b < HVF_BEAMS; b++) begin
      m_started[b]     = 1'b0;
      m_issued[b]      = '0;
      m_committed[b]   = '0;
      m_oldest[b]      = '0;
      m_gen_start[b]   = '0;
      m_issued_slot[b] = '0;
      m_gen[b]         = '0;
    end
    for (int i = 0; i < HVF_INVALID_RANGES; i++) begin
      m_rvalid[i] = 1'b0;
      m_rbeam[i]  = '0;
      m_rfirst[i] = '0;
      m_rlast[i]  = '0;
    end
  endtask

  // compare every output with the model of the previous cycle
  task automatic compare();
    for (int b = 0; b < HVF_BEAMS; b++) begin
      if (rv_started[b] !== m_started[b]) fail($sformatf("beam %0d started %b", b, rv_started[b]));
      if (rv_issued[b*HVF_SEQ_W+:HVF_SEQ_W] !== m_issued[b]) fail($sformatf("beam %0d issued", b));
      if (rv_committed[b*HVF_SEQ_W+:HVF_SEQ_W] !== m_committed[b])
        fail($sformatf("beam %0d committed", b));
      if (rv_oldest[b*HVF_SEQ_W+:HVF_SEQ_W] !== m_oldest[b]) fail($sformatf("beam %0d oldest", b));
      if (rv_gen_start[b*HVF_SEQ_W+:HVF_SEQ_W] !== m_gen_start[b])
        fail($sformatf("beam %0d gen_start", b));
      if (rv_issued_slot[b*HVF_DEPTH_W+:HVF_DEPTH_W] !== m_issued_slot[b])
        fail($sformatf("beam %0d issued_slot", b));
      if (rv_gen[b*HVF_GEN_W+:HVF_GEN_W] !== m_gen[b]) fail($sformatf("beam %0d gen", b));
    end
    for (int i = 0; i < HVF_INVALID_RANGES; i++) begin
      if (rv_range_valid[i] !== m_rvalid[i]) fail($sformatf("range %0d valid", i));
      if (m_rvalid[i]) begin
        if (rv_range_beam[i*HVF_BEAM_W+:HVF_BEAM_W] !== m_rbeam[i])
          fail($sformatf("range %0d beam", i));
        if (rv_range_first[i*HVF_SEQ_W+:HVF_SEQ_W] !== m_rfirst[i])
          fail($sformatf("range %0d first", i));
        if (rv_range_last[i*HVF_SEQ_W+:HVF_SEQ_W] !== m_rlast[i])
          fail($sformatf("range %0d last", i));
      end
    end
    checks++;
  endtask

  task automatic model_apply();
    int b;
    int i;
    b                = int'(ing_bc_beam);
    i                = int'(ing_bc_range_idx);
    m_started[b]     = ing_bc_started;
    m_issued[b]      = ing_bc_issued;
    m_committed[b]   = ing_bc_committed;
    m_oldest[b]      = ing_bc_oldest;
    m_gen_start[b]   = ing_bc_gen_start;
    m_issued_slot[b] = ing_bc_issued_slot;
    m_gen[b]         = ing_bc_gen;
    if (ing_bc_range_op == HVF_RANGE_OP_W'(HVF_RANGE_ADD)) begin
      m_rvalid[i] = 1'b1;
      m_rbeam[i]  = ing_bc_beam;
      m_rfirst[i] = ing_bc_range_first;
      m_rlast[i]  = ing_bc_range_last;
    end else if (ing_bc_range_op == HVF_RANGE_OP_W'(HVF_RANGE_RETIRE)) begin
      m_rvalid[i] = 1'b0;
    end
    if (ing_bc_range_clear) begin
      for (int e = 0; e < HVF_INVALID_RANGES; e++) m_rvalid[e] = 1'b0;
    end
  endtask

  // random event, pointers kept in order
  task automatic drive_event();
    logic [HVF_SEQ_W-1:0] base;
    ing_bc_valid       = ($urandom_range(0, 3) != 0);
    ing_bc_beam        = HVF_BEAM_W'($urandom);
    ing_bc_started     = ($urandom_range(0, 7) != 0);
    base               = $urandom;
    ing_bc_gen_start   = base;
    ing_bc_oldest      = base + $urandom_range(0, 100);
    ing_bc_committed   = ing_bc_oldest + $urandom_range(0, 100);
    ing_bc_issued      = ing_bc_committed + $urandom_range(0, 100);
    ing_bc_issued_slot = HVF_DEPTH_W'($urandom);
    ing_bc_gen         = HVF_GEN_W'($urandom);
    ing_bc_range_op    = HVF_RANGE_OP_W'($urandom_range(0, 2));
    ing_bc_range_idx   = HVF_RANGE_W'($urandom);
    ing_bc_range_first = $urandom;
    ing_bc_range_last  = ing_bc_range_first + $urandom_range(0, 50);
    // a clear comes alone, with no add or retire
    ing_bc_range_clear = ($urandom_range(0, 15) == 0);
    if (ing_bc_range_clear) ing_bc_range_op = HVF_RANGE_OP_W'(HVF_RANGE_NONE);
  endtask

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      fail("watchdog expired");
      $finish;
    end
  end

  initial begin
    model_reset();
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int phase = 0; phase < 2; phase++) begin
      for (int n = 0; n < EVENTS; n++) begin
        @(negedge clk);
        if (rst_n) compare();
        drive_event();
        @(posedge clk);
        if (rst_n && ing_bc_valid) model_apply();
      end

      // reset in mid-traffic, then an event in the first cycle out of it
      if (phase == 0) begin
        @(negedge clk);
        rst_n = 1'b0;
        model_reset();
        #0;
        @(negedge clk);
        compare();
        drive_event();
        @(negedge clk);
        rst_n = 1'b1;
        @(posedge clk);
        if (ing_bc_valid) model_apply();
      end
    end
    @(negedge clk);
    compare();
    ing_bc_valid = 1'b0;

    $display("ring view: %0d cycles compared", checks);
    if (errors == 0 && checks > 2 * EVENTS) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
