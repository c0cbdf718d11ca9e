module tb_hvf_fetch_setup;

  `include "hvf_params.vh"
  `include "hvf_defs.vh"

  localparam int CLOCK_PERIOD = 4;
  localparam int SPANS = 3000;
  localparam int WATCHDOG_CYCLES = 100000;
  localparam int B32_W = 6;
  localparam int BLK_W = HVF_AXI_AW - 8;
  localparam int RBLK_W = HVF_DEPTH_W - 3 + B32_W;
  localparam int BCNT_W = HVF_ROWOFF_W + B32_W - 2;

  logic                                      clk = 1'b0;
  logic                                      rst_n = 1'b1;
  logic                                      dly_span_valid = 1'b0;
  logic                                      dly_span_ready;
  logic                                      dly_span_slot = 1'b0;
  logic [                      HVF_SB_W-1:0] dly_span_sb = '0;
  logic [                  HVF_ROWOFF_W-1:0] dly_span_first = '0;
  logic [                  HVF_ROWOFF_W-1:0] dly_span_last = '0;
  logic [                   HVF_FLAGS_W-1:0] dly_span_flags = '0;
  logic                                      dly_span_sb_last = 1'b0;
  logic [                     HVF_JOB_W-1:0] dly_span_job = '0;
  logic [                     HVF_WIN_W-1:0] dly_span_tail = '0;
  logic [                    2*HVF_BP_W-1:0] cfg_bank_param = '0;
  logic [                         BLK_W-1:0] fch_geo_base = '0;
  logic [                         BLK_W-1:0] fch_geo_stride = '0;
  logic [                   HVF_DEPTH_W-1:0] fch_geo_depth = '0;
  logic [                     HVF_BEAMS-1:0] rv_started = '0;
  logic [           HVF_BEAMS*HVF_SEQ_W-1:0] rv_issued = '0;
  logic [           HVF_BEAMS*HVF_SEQ_W-1:0] rv_committed = '0;
  logic [           HVF_BEAMS*HVF_SEQ_W-1:0] rv_oldest = '0;
  logic [         HVF_BEAMS*HVF_DEPTH_W-1:0] rv_issued_slot = '0;
  logic [           HVF_BEAMS*HVF_GEN_W-1:0] rv_gen = '0;
  logic [            HVF_INVALID_RANGES-1:0] rv_range_valid = '0;
  logic [ HVF_INVALID_RANGES*HVF_BEAM_W-1:0] rv_range_beam = '0;
  logic [  HVF_INVALID_RANGES*HVF_SEQ_W-1:0] rv_range_first = '0;
  logic [  HVF_INVALID_RANGES*HVF_SEQ_W-1:0] rv_range_last = '0;
  logic [          HVF_SLOTS*HVF_BEAM_W-1:0] fch_jt_beam;
  logic [           HVF_SLOTS*HVF_SEQ_W-1:0] fch_jt_seq;
  logic [           HVF_SLOTS*HVF_GEN_W-1:0] fch_jt_gen;
  logic [               HVF_SLOTS*B32_W-1:0] fch_jt_b32;
  logic [HVF_SLOTS*HVF_SB_MAX*HVF_WIN_W-1:0] fch_jt_sb_tail;
  logic                                      fch_sp_empty;
  logic                                      fch_sp_pop = 1'b0;
  logic                                      fch_sp_slot;
  logic [                      HVF_SB_W-1:0] fch_sp_sb;
  logic                                      fch_sp_sb_last;
  logic [                   HVF_FLAGS_W-1:0] fch_sp_flags;
  logic                                      fch_sp_token;
  logic                                      fch_sp_drop;
  logic [                  HVF_ROWOFF_W-1:0] fch_sp_first;
  logic [                  HVF_ROWOFF_W-1:0] fch_sp_last;
  logic [                   HVF_GROUP_W-1:0] fch_sp_chgroup;
  logic [                         BLK_W-1:0] fch_sp_base;
  logic [                        RBLK_W-1:0] fch_sp_blocks;
  logic [                        RBLK_W-1:0] fch_sp_block;
  logic [                               2:0] fch_sp_head;
  logic [                               2:0] fch_sp_tail;
  logic [                        BCNT_W-1:0] fch_sp_bursts;
  logic [                         B32_W-1:0] fch_sp_b32;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  hvf_fetch_setup dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .dly_span_valid  (dly_span_valid),
      .dly_span_ready  (dly_span_ready),
      .dly_span_slot   (dly_span_slot),
      .dly_span_sb     (dly_span_sb),
      .dly_span_first  (dly_span_first),
      .dly_span_last   (dly_span_last),
      .dly_span_flags  (dly_span_flags),
      .dly_span_sb_last(dly_span_sb_last),
      .dly_span_job    (dly_span_job),
      .dly_span_tail   (dly_span_tail),
      .cfg_bank_param  (cfg_bank_param),
      .fch_geo_base    (fch_geo_base),
      .fch_geo_stride  (fch_geo_stride),
      .fch_geo_depth   (fch_geo_depth),
      .rv_started      (rv_started),
      .rv_issued       (rv_issued),
      .rv_committed    (rv_committed),
      .rv_oldest       (rv_oldest),
      .rv_issued_slot  (rv_issued_slot),
      .rv_gen          (rv_gen),
      .rv_range_valid  (rv_range_valid),
      .rv_range_beam   (rv_range_beam),
      .rv_range_first  (rv_range_first),
      .rv_range_last   (rv_range_last),
      .fch_jt_beam     (fch_jt_beam),
      .fch_jt_seq      (fch_jt_seq),
      .fch_jt_gen      (fch_jt_gen),
      .fch_jt_b32      (fch_jt_b32),
      .fch_jt_sb_tail  (fch_jt_sb_tail),
      .fch_sp_empty    (fch_sp_empty),
      .fch_sp_pop      (fch_sp_pop),
      .fch_sp_slot     (fch_sp_slot),
      .fch_sp_sb       (fch_sp_sb),
      .fch_sp_sb_last  (fch_sp_sb_last),
      .fch_sp_flags    (fch_sp_flags),
      .fch_sp_token    (fch_sp_token),
      .fch_sp_drop     (fch_sp_drop),
      .fch_sp_first    (fch_sp_first),
      .fch_sp_last     (fch_sp_last),
      .fch_sp_chgroup  (fch_sp_chgroup),
      .fch_sp_base     (fch_sp_base),
      .fch_sp_blocks   (fch_sp_blocks),
      .fch_sp_block    (fch_sp_block),
      .fch_sp_head     (fch_sp_head),
      .fch_sp_tail     (fch_sp_tail),
      .fch_sp_bursts   (fch_sp_bursts),
      .fch_sp_b32      (fch_sp_b32)
  );

  typedef struct {
    int slot;
    int sb;
    bit sb_last;
    logic [HVF_ROWOFF_W-1:0] first;
    logic [HVF_ROWOFF_W-1:0] last;
    logic [HVF_FLAGS_W-1:0] flags;
    logic [HVF_BEAM_W-1:0] beam;
    logic [HVF_SEQ_W-1:0] seq;
    logic [HVF_GEN_W-1:0] gen;
    logic [B32_W-1:0] b32;
    int tail;
  } span_t;

  int errors = 0;
  int checks = 0;
  int cycles = 0;
  int spans_sent = 0;
  int spans_out = 0;
  int valid_percent = 80;
  int pop_percent = 60;
  bit sending = 1'b1;

  // job table as written: the fields of the last span accepted for each slot, shown from the
  // second edge after its acceptance
  span_t written[HVF_SLOTS];
  int tail_written[HVF_SLOTS][HVF_SB_MAX];
  span_t writes[$];
  longint write_time[$];
  span_t prepared[$];
  int b32_of_bank[2];

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  function automatic span_t zero_span();
    span_t s;
    s.slot = 0;
    s.sb = 0;
    s.sb_last = 1'b0;
    s.first = '0;
    s.last = '0;
    s.flags = '0;
    s.beam = '0;
    s.seq = '0;
    s.gen = '0;
    s.b32 = '0;
    s.tail = 0;
    return s;
  endfunction

  function automatic span_t random_span();
    span_t s;
    s.slot = $urandom_range(0, HVF_SLOTS - 1);
    s.sb = $urandom_range(0, HVF_SB_MAX - 1);
    s.sb_last = $urandom_range(0, 3) == 0;
    s.first = HVF_ROWOFF_W'($urandom_range(0, 40));
    s.last = s.first + HVF_ROWOFF_W'($urandom_range(0, 20));
    s.flags = ($urandom_range(0, 3) == 0) ? HVF_FLAGS_W'(1 << HVF_FLAG_TABLE) : '0;
    s.beam = HVF_BEAM_W'($urandom);
    s.seq = 32'($urandom);
    s.gen = HVF_GEN_W'($urandom);
    s.b32 = B32_W'(b32_of_bank[s.seq[0]]);
    // taken from the sequence number, so the random draws stay those of the test without tails
    s.tail = int'(s.seq[31:16]) % (HVF_WIN_MAX + 1);
    return s;
  endfunction

  // the table is zero after reset
  task automatic clear_model();
    for (int k = 0; k < HVF_SLOTS; k++) written[k] = zero_span();
    tail_written = '{default: 0};
    writes.delete();
    write_time.delete();
    prepared.delete();
  endtask

  task automatic drive_span(input span_t s);
    dly_span_valid <= 1'b1;
    dly_span_slot <= s.slot[0];
    dly_span_sb <= HVF_SB_W'(s.sb);
    dly_span_first <= s.first;
    dly_span_last <= s.last;
    dly_span_flags <= s.flags;
    dly_span_sb_last <= s.sb_last;
    dly_span_job <= '0;
    dly_span_job[HVF_JOB_BEAM_LSB+:HVF_JOB_BEAM_W] <= HVF_JOB_BEAM_W'(s.beam);
    dly_span_job[HVF_JOB_SEQ_LSB+:HVF_SEQ_W] <= s.seq;
    dly_span_job[HVF_JOB_GEN_LSB+:HVF_GEN_W] <= s.gen;
    dly_span_job[HVF_JOB_BANK_LSB] <= s.seq[0];
    dly_span_tail <= HVF_WIN_W'(s.tail);
  endtask

  span_t offered;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      fail("watchdog: cycle limit reached");
      $finish;
    end
    if (!rst_n) begin
      dly_span_valid <= 1'b0;
      fch_sp_pop <= 1'b0;
    end else begin
      // job table against the model
      while (write_time.size() > 0 && write_time[0] <= $time) begin
        span_t w;
        w = writes.pop_front();
        void'(write_time.pop_front());
        written[w.slot] = w;
        tail_written[w.slot][w.sb] = w.tail;
      end
      for (int k = 0; k < HVF_SLOTS; k++) begin
        if (fch_jt_beam[k*HVF_BEAM_W+:HVF_BEAM_W] !== written[k].beam ||
            fch_jt_seq[k*HVF_SEQ_W+:HVF_SEQ_W] !== written[k].seq ||
            fch_jt_gen[k*HVF_GEN_W+:HVF_GEN_W] !== written[k].gen ||
            fch_jt_b32[k*B32_W+:B32_W] !== written[k].b32)
          fail($sformatf(
               "job table slot %0d beam %0d seq %h gen %0d b32 %0d, expected %0d %h %0d %0d",
               k,
               fch_jt_beam[k*HVF_BEAM_W+:HVF_BEAM_W],
               fch_jt_seq[k*HVF_SEQ_W+:HVF_SEQ_W],
               fch_jt_gen[k*HVF_GEN_W+:HVF_GEN_W],
               fch_jt_b32[k*B32_W+:B32_W],
               written[k].beam,
               written[k].seq,
               written[k].gen,
               written[k].b32
               ));
        checks++;
      end
      foreach (tail_written[k, sb]) begin
        if (fch_jt_sb_tail[(k*HVF_SB_MAX+sb)*HVF_WIN_W+:HVF_WIN_W] !== HVF_WIN_W'(tail_written[k][sb]))
          fail($sformatf(
               "tail table slot %0d subband %0d holds %0d, expected %0d",
               k,
               sb,
               fch_jt_sb_tail[(k*HVF_SB_MAX+sb)*HVF_WIN_W+:HVF_WIN_W],
               tail_written[k][sb]
               ));
      end

      // prepared spans in order, fields passed through
      if (fch_sp_pop) begin
        span_t s;
        if (prepared.size() == 0) begin
          fail("prepared span with none accepted");
        end else begin
          s = prepared.pop_front();
          if (int'(fch_sp_slot) != s.slot || int'(fch_sp_sb) != s.sb ||
              fch_sp_sb_last !== s.sb_last || fch_sp_first !== s.first || fch_sp_last !== s.last ||
              (fch_sp_flags & s.flags) !== s.flags)
            fail($sformatf("prepared span %0d differs from the span accepted", spans_out));
          spans_out++;
        end
      end
      fch_sp_pop <= !fch_sp_empty && !fch_sp_pop && ($urandom_range(0, 99) < pop_percent);

      // span source
      if (dly_span_valid && dly_span_ready) begin
        prepared.push_back(offered);
        writes.push_back(offered);
        write_time.push_back($time + 2 * CLOCK_PERIOD);
        spans_sent++;
        dly_span_valid <= 1'b0;
      end
      if ((!dly_span_valid || dly_span_ready) && sending && spans_sent < SPANS && ($urandom_range(
              0, 99
          ) < valid_percent)) begin
        offered = random_span();
        drive_span(offered);
      end
    end
  end

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    clear_model();
    rst_n = 1'b1;
  endtask

  initial begin
    b32_of_bank[0] = 8;
    b32_of_bank[1] = 3;
    cfg_bank_param[HVF_BP_SBCH_LSB+:HVF_SBCH_W] = HVF_SBCH_W'(32 * b32_of_bank[0]);
    cfg_bank_param[HVF_BP_W+HVF_BP_SBCH_LSB+:HVF_SBCH_W] = HVF_SBCH_W'(32 * b32_of_bank[1]);
    fch_geo_depth = HVF_DEPTH_W'(64);
    for (int b = 0; b < HVF_BEAMS; b++) begin
      rv_started[b] = $urandom_range(0, 1);
      rv_issued[b*HVF_SEQ_W+:HVF_SEQ_W] = 32'($urandom);
      rv_committed[b*HVF_SEQ_W+:HVF_SEQ_W] = 32'($urandom);
      rv_oldest[b*HVF_SEQ_W+:HVF_SEQ_W] = 32'($urandom);
      rv_gen[b*HVF_GEN_W+:HVF_GEN_W] = HVF_GEN_W'($urandom);
    end
    clear_model();
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // a quiet table after reset, then spans with and without backpressure
    repeat (20) @(posedge clk);
    while (spans_sent < SPANS / 2) @(posedge clk);
    pop_percent = 5;
    while (spans_sent < SPANS * 3 / 4) @(posedge clk);
    pop_percent = 100;

    // reset with spans in flight clears the table again
    do_reset();
    repeat (20) @(posedge clk);
    while (spans_sent < SPANS) @(posedge clk);
    sending = 1'b0;
    repeat (40) @(posedge clk);

    if (prepared.size() != 0 || !fch_sp_empty)
      fail($sformatf("%0d spans accepted after the reset never prepared", prepared.size()));
    if (checks < 1000) fail($sformatf("only %0d checks", checks));
    $display("fetch setup: %0d spans, %0d prepared, %0d checks", spans_sent, spans_out, checks);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
