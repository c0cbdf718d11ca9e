module tb_hvf_out;

  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  `include "hvf_regs.vh"

  localparam int CYCLE_LIMIT = 1_000_000;
  localparam int RANDOM_RECORDS = 1500;
  localparam logic [6:0] OB_STATUS = 7'h10;
  localparam logic [6:0] OB_ENABLE = 7'h11;
  localparam logic [6:0] OB_COUNT = 7'h12;
  localparam logic [6:0] OB_TIME = 7'h13;
  localparam logic [6:0] OB_CLEAR = 7'h20;
  localparam logic [6:0] OB_COUNTER0 = 7'h40;
  localparam logic [31:0] ERROR_EVENTS = (32'd1 << HVF_EVT_WR_ERROR) | (32'd1 << HVF_EVT_RD_ERROR) |
      (32'd1 << HVF_EVT_APB_REFUSED) | (32'd1 << HVF_EVT_SWITCH_REFUSED);

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = ~clk;

  // dut ports
  logic                    cnd_drop_valid = 1'b0;
  wire                     cnd_drop_ready;
  logic [   HVF_JOB_W-1:0] cnd_drop_job = '0;
  logic                    fit_res_valid = 1'b0;
  wire                     fit_res_ready;
  logic [   HVF_JOB_W-1:0] fit_res_job = '0;
  logic [   HVF_RES_W-1:0] fit_res_index = '0;
  logic [   HVF_RES_W-1:0] fit_res_err = '0;
  logic [   HVF_RES_W-1:0] fit_res_curv = '0;
  logic [   HVF_RES_W-1:0] fit_res_amp = '0;
  logic [   HVF_RES_W-1:0] fit_res_chi2 = '0;
  logic [             6:0] fit_res_count = '0;
  logic [ HVF_FLAGS_W-1:0] fit_res_flags = '0;
  logic [HVF_REASON_W-1:0] fit_res_drop = '0;
  logic                    fit_res_vec = 1'b0;
  logic [   HVF_RES_W-1:0] fit_res_dm = '0;
  logic [   HVF_RES_W-1:0] fit_res_dm_err = '0;
  logic [   HVF_RES_W-1:0] fit_res_arr = '0;
  logic [   HVF_RES_W-1:0] fit_res_arr_err = '0;
  logic [ HVF_DMCHI_W-1:0] fit_res_dm_chi2 = '0;
  logic [             6:0] fit_res_dm_count = '0;
  logic                    fit_res_dm_singular = 1'b0;
  logic                    fit_vec_valid = 1'b0;
  wire                     fit_vec_ready;
  logic [            63:0] fit_vec_data = '0;
  logic                    fit_vec_last = 1'b0;
  logic [   HVF_EVT_W-1:0] evt_in = '0;
  logic                    cfg_ob_wr = 1'b0;
  logic                    cfg_ob_rd = 1'b0;
  logic [             6:0] cfg_ob_addr = '0;
  logic [            31:0] cfg_ob_wdata = '0;
  wire  [            31:0] out_ob_rdata;
  wire                     m_axis_rec_tvalid;
  logic                    m_axis_rec_tready = 1'b0;
  wire  [            63:0] m_axis_rec_tdata;
  wire                     m_axis_rec_tlast;
  wire                     out_ref_release;
  wire                     out_ref_bank;
  wire                     irq;

  hvf_out dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cnd_drop_valid     (cnd_drop_valid),
      .cnd_drop_ready     (cnd_drop_ready),
      .cnd_drop_job       (cnd_drop_job),
      .fit_res_valid      (fit_res_valid),
      .fit_res_ready      (fit_res_ready),
      .fit_res_job        (fit_res_job),
      .fit_res_index      (fit_res_index),
      .fit_res_err        (fit_res_err),
      .fit_res_curv       (fit_res_curv),
      .fit_res_amp        (fit_res_amp),
      .fit_res_chi2       (fit_res_chi2),
      .fit_res_count      (fit_res_count),
      .fit_res_flags      (fit_res_flags),
      .fit_res_drop       (fit_res_drop),
      .fit_res_vec        (fit_res_vec),
      .fit_res_dm         (fit_res_dm),
      .fit_res_dm_err     (fit_res_dm_err),
      .fit_res_arr        (fit_res_arr),
      .fit_res_arr_err    (fit_res_arr_err),
      .fit_res_dm_chi2    (fit_res_dm_chi2),
      .fit_res_dm_count   (fit_res_dm_count),
      .fit_res_dm_singular(fit_res_dm_singular),
      .fit_vec_valid      (fit_vec_valid),
      .fit_vec_ready      (fit_vec_ready),
      .fit_vec_data       (fit_vec_data),
      .fit_vec_last       (fit_vec_last),
      .evt_in             (evt_in),
      .cfg_ob_wr          (cfg_ob_wr),
      .cfg_ob_rd          (cfg_ob_rd),
      .cfg_ob_addr        (cfg_ob_addr),
      .cfg_ob_wdata       (cfg_ob_wdata),
      .out_ob_rdata       (out_ob_rdata),
      .m_axis_rec_tvalid  (m_axis_rec_tvalid),
      .m_axis_rec_tready  (m_axis_rec_tready),
      .m_axis_rec_tdata   (m_axis_rec_tdata),
      .m_axis_rec_tlast   (m_axis_rec_tlast),
      .out_ref_release    (out_ref_release),
      .out_ref_bank       (out_ref_bank),
      .irq                (irq)
  );

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $error("watchdog: no end after %0d cycles", CYCLE_LIMIT);
      $display("TEST FAILED");
      $finish;
    end
  end

  // stimulus items
  typedef struct {
    logic [HVF_JOB_W-1:0]    job;
    logic [HVF_RES_W-1:0]    index;
    logic [HVF_RES_W-1:0]    err;
    logic [HVF_RES_W-1:0]    curv;
    logic [HVF_RES_W-1:0]    amp;
    logic [HVF_RES_W-1:0]    chi2;
    logic [6:0]              count;
    logic [HVF_FLAGS_W-1:0]  flags;
    logic [HVF_REASON_W-1:0] drop;
    bit                      vec;
    int                      subbands;
    logic [HVF_RES_W-1:0]    dm;
    logic [HVF_RES_W-1:0]    dm_err;
    logic [HVF_RES_W-1:0]    arr;
    logic [HVF_RES_W-1:0]    arr_err;
    logic [HVF_DMCHI_W-1:0]  dm_chi2;
    logic [6:0]              dm_count;
    bit                      dm_singular;
  } result_t;

  typedef struct {
    logic [63:0] data;
    bit          last;
    bit          release_ref;
    bit          bank;
    bit          retire;
    bit          is_drop;
    int          reason;
  } word_t;

  logic    [HVF_JOB_W-1:0] drop_queue       [$];
  result_t                 result_queue     [$];
  logic    [         64:0] vector_queue     [$];
  logic    [         64:0] vector_shadow    [$];
  word_t                   expect_words     [$];
  int                      results_by_mode  [2] = '{0, 0};

  // traffic knobs
  int                      drop_rate = 50;
  int                      result_rate = 50;
  int                      vec_rate = 80;
  int                      ready_rate = 70;
  int                      evt_rate = 0;
  bit                      evt_manual = 0;

  function automatic logic [HVF_JOB_W-1:0] random_job(input bit drop);
    logic [HVF_JOB_W-1:0] job;
    for (int i = 0; i < HVF_JOB_W; i += 32) job[i+:32] = $urandom;
    job[HVF_JOB_DROP_LSB+:HVF_REASON_W] = drop ? HVF_REASON_W'($urandom_range(1, 10)) : '0;
    return job;
  endfunction

  function automatic result_t random_result();
    result_t r;
    r.job = random_job(0);
    r.index = $urandom;
    r.err = $urandom;
    r.curv = $urandom;
    r.amp = $urandom;
    r.chi2 = $urandom;
    r.count = 7'($urandom);
    r.flags = 8'($urandom);
    r.drop = ($urandom_range(0, 9) == 0) ? HVF_REASON_W'($urandom_range(1, 10)) : '0;
    r.vec = $urandom_range(0, 99) < vec_rate;
    r.subbands = $urandom_range(1, HVF_SB_MAX);
    r.dm = $urandom;
    r.dm_err = $urandom;
    r.arr = $urandom;
    r.arr_err = $urandom;
    r.dm_chi2 = HVF_DMCHI_W'($urandom);
    r.dm_count = 7'($urandom);
    r.dm_singular = $urandom_range(0, 1);
    return r;
  endfunction

  // record words from the record tables
  function automatic logic [63:0] word0(input logic [HVF_JOB_W-1:0] job, input logic [3:0] kind);
    return {
      kind,
      job[HVF_JOB_EPOCH_LSB+:8],
      job[HVF_JOB_WCODE_LSB+:4],
      job[HVF_JOB_TAG_LSB+:16],
      job[HVF_JOB_SEQ_LSB+:32]
    };
  endfunction

  // the delay mode and DM_SINGULAR show in results only
  function automatic logic [63:0] word1(input logic [HVF_JOB_W-1:0] job, input logic [3:0] reason,
                                        input logic [7:0] flags, input logic [6:0] count,
                                        input bit is_result, input bit dm_singular);
    return {
      job[HVF_JOB_DM_LSB+:16],
      job[HVF_JOB_BEAM_LSB+:6],
      reason,
      flags,
      count,
      is_result & job[HVF_JOB_DMODE_LSB],
      is_result & dm_singular,
      5'd0,
      job[HVF_JOB_SNR_LSB+:16]
    };
  endfunction

  // chi-square high, DM count in [31:24] and DM chi-square in [23:0]
  function automatic logic [63:0] word4(input result_t r);
    return {r.chi2, 1'b0, r.dm_count, r.dm_chi2};
  endfunction

  task automatic expect_word(input logic [63:0] data, input bit last, input bit retire,
                             input logic [HVF_JOB_W-1:0] job, input bit is_drop, input int reason);
    word_t w;
    w.data = data;
    w.last = last;
    w.retire = retire;
    w.release_ref = retire && job[HVF_JOB_REF_LSB];
    w.bank = job[HVF_JOB_BANK_LSB];
    w.is_drop = is_drop;
    w.reason = reason;
    expect_words.push_back(w);
  endtask

  task automatic expect_drop(input logic [HVF_JOB_W-1:0] job, input logic [3:0] reason);
    expect_word(word0(job, HVF_REC_DROP), 0, 0, job, 1, reason);
    expect_word(word1(job, reason, 8'd0, 7'd0, 0, 0), 1, 1, job, 1, reason);
  endtask

  task automatic expect_result(input result_t r);
    logic [64:0] words[$];
    if (r.vec) begin
      for (int i = 0; i < HVF_VEC_SB_WORDS * r.subbands; i++)
      words.push_back(vector_shadow.pop_front());
    end
    if (r.drop != 0) begin
      expect_drop(r.job, r.drop);
      return;
    end
    expect_word(word0(r.job, HVF_REC_RESULT), 0, 0, r.job, 0, 0);
    expect_word(word1(r.job, 4'd0, r.flags, r.count, 1, r.dm_singular), 0, 0, r.job, 0, 0);
    results_by_mode[r.job[HVF_JOB_DMODE_LSB]]++;
    expect_word({r.index, r.err}, 0, 0, r.job, 0, 0);
    expect_word({r.curv, r.amp}, 0, 0, r.job, 0, 0);
    expect_word(word4(r), 0, 0, r.job, 0, 0);
    expect_word({r.dm, r.dm_err}, 0, 0, r.job, 0, 0);
    expect_word({r.arr, r.arr_err}, 1, !r.vec, r.job, 0, 0);
    if (r.vec) begin
      expect_word(word0(r.job, HVF_REC_VECTOR), 0, 0, r.job, 0, 0);
      foreach (words[i]) expect_word(words[i][63:0], words[i][64], words[i][64], r.job, 0, 0);
    end
  endtask

  // sources
  result_t res_current;
  int      last_grant = -1;
  int      alternations = 0;
  bit      drop_taken = 0;
  bit      res_taken = 0;
  bit      vec_taken = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      cnd_drop_valid = 1'b0;
      fit_res_valid  = 1'b0;
      fit_vec_valid  = 1'b0;
      drop_taken     = 0;
      res_taken      = 0;
      vec_taken      = 0;
    end else begin
      if (drop_taken) cnd_drop_valid = 1'b0;
      if (res_taken) fit_res_valid = 1'b0;
      if (vec_taken) fit_vec_valid = 1'b0;
      drop_taken = 0;
      res_taken  = 0;
      vec_taken  = 0;
      if (!cnd_drop_valid && drop_queue.size() > 0 && $urandom_range(0, 99) < drop_rate) begin
        cnd_drop_job   = drop_queue.pop_front();
        cnd_drop_valid = 1'b1;
      end
      if (!fit_res_valid && result_queue.size() > 0 && $urandom_range(0, 99) < result_rate) begin
        res_current   = result_queue.pop_front();
        fit_res_job   = res_current.job;
        fit_res_index = res_current.index;
        fit_res_err   = res_current.err;
        fit_res_curv  = res_current.curv;
        fit_res_amp   = res_current.amp;
        fit_res_chi2  = res_current.chi2;
        fit_res_count = res_current.count;
        fit_res_flags = res_current.flags;
        fit_res_drop  = res_current.drop;
        fit_res_vec   = res_current.vec;
        fit_res_dm    = res_current.dm;
        fit_res_dm_err = res_current.dm_err;
        fit_res_arr   = res_current.arr;
        fit_res_arr_err = res_current.arr_err;
        fit_res_dm_chi2 = res_current.dm_chi2;
        fit_res_dm_count = res_current.dm_count;
        fit_res_dm_singular = res_current.dm_singular;
        fit_res_valid = 1'b1;

        // the fit may offer the vector before its result is taken
        if (res_current.vec) begin
          for (int i = 0; i < HVF_VEC_SB_WORDS * res_current.subbands; i++) begin
            logic [64:0] word;
            word = {i == HVF_VEC_SB_WORDS * res_current.subbands - 1, $urandom, $urandom};
            vector_queue.push_back(word);
            vector_shadow.push_back(word);
          end
        end
      end
      if (!fit_vec_valid && vector_queue.size() > 0 && $urandom_range(0, 99) < 70) begin
        {fit_vec_last, fit_vec_data} = vector_queue.pop_front();
        fit_vec_valid = 1'b1;
      end
      m_axis_rec_tready = $urandom_range(0, 99) < ready_rate;
      if (!evt_manual) begin
        for (int i = 0; i < HVF_EVT_W; i++) evt_in[i] = $urandom_range(0, 99) < evt_rate;
      end
    end
  end

  // handshakes and the expected stream
  int model_count            [HVF_EVT_W];
  int retired = 0;
  int last_retire_cycle = -1;
  int words_out = 0;
  int releases = 0;
  bit release_due = 0;
  bit release_due_bank = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      release_due = 0;
    end else begin
      bit drop_fire;
      bit res_fire;

      // the reference of a record retires at the edge after its last word
      if (out_ref_release !== release_due || (release_due && out_ref_bank !== release_due_bank))
        fail($sformatf(
             "release %b bank %b, expected %b bank %b one edge after the last word",
             out_ref_release,
             out_ref_bank,
             release_due,
             release_due_bank
             ));
      if (out_ref_release) releases++;
      release_due = 0;

      drop_fire = cnd_drop_valid && cnd_drop_ready;
      res_fire  = fit_res_valid && fit_res_ready;
      if (drop_fire && res_fire) fail("two grants in one cycle");
      if (drop_fire || res_fire) begin
        if (cnd_drop_valid && fit_res_valid) begin
          alternations++;
          if (last_grant == (drop_fire ? 0 : 1))
            fail("the same source served twice while both waited");
        end
        last_grant = drop_fire ? 0 : 1;
      end
      if (drop_fire) begin
        expect_drop(cnd_drop_job, cnd_drop_job[HVF_JOB_DROP_LSB+:HVF_REASON_W]);
        drop_taken = 1;
      end
      if (res_fire) begin
        expect_result(res_current);
        res_taken = 1;
      end
      if (fit_vec_valid && fit_vec_ready) vec_taken = 1;

      // sink
      for (int i = 0; i < HVF_EVT_W; i++) model_count[i] += evt_in[i];
      if (m_axis_rec_tvalid && m_axis_rec_tready) begin
        word_t w;
        words_out++;
        if (expect_words.size() == 0) begin
          fail($sformatf("unexpected word %h", m_axis_rec_tdata));
        end else begin
          w = expect_words.pop_front();
          if (m_axis_rec_tdata !== w.data || m_axis_rec_tlast !== w.last)
            fail($sformatf(
                 "word %h last %b, expected %h last %b",
                 m_axis_rec_tdata,
                 m_axis_rec_tlast,
                 w.data,
                 w.last
                 ));
          release_due      = w.release_ref;
          release_due_bank = w.bank;
          if (w.retire) begin
            retired++;
            last_retire_cycle = cycle;
            if (w.is_drop) begin
              model_count[HVF_EVT_DROP]++;
              model_count[20+w.reason]++;
            end else begin
              model_count[HVF_EVT_RESULT]++;
            end
          end
        end
      end
    end
  end

  // forwarded register access as the configuration unit makes it
  task automatic ob_write(input logic [6:0] addr, input logic [31:0] data);
    @(negedge clk);
    cfg_ob_wr    = 1'b1;
    cfg_ob_addr  = addr;
    cfg_ob_wdata = data;
    @(negedge clk);
    cfg_ob_wr = 1'b0;
  endtask

  task automatic ob_read(input logic [6:0] addr, output logic [31:0] data);
    @(negedge clk);
    cfg_ob_rd   = 1'b1;
    cfg_ob_addr = addr;
    @(negedge clk);
    cfg_ob_rd = 1'b0;
    cfg_ob_addr = 7'h7F;
    data = out_ob_rdata;
  endtask

  task automatic ob_expect(input logic [6:0] addr, input logic [31:0] expect_data);
    logic [31:0] data;
    ob_read(addr, data);
    if (data !== expect_data)
      fail($sformatf("register %h read %h, expected %h", addr, data, expect_data));
  endtask

  // let every record out, then compare every counter
  task automatic drain();
    int waited = 0;
    int saved_evt = evt_rate;
    evt_rate = 0;
    while (drop_queue.size() > 0 || result_queue.size() > 0 || vector_queue.size() > 0 ||
           expect_words.size() > 0 || cnd_drop_valid || fit_res_valid || fit_vec_valid) begin
      @(posedge clk);
      waited++;
      if (waited > 300000) begin
        fail("records stuck");
        break;
      end
    end
    repeat (6) @(posedge clk);
    evt_rate = saved_evt;
  endtask

  task automatic check_counters();
    int saved_evt = evt_rate;
    evt_rate = 0;
    repeat (6) @(posedge clk);
    for (int i = 0; i < HVF_EVT_W; i++) ob_expect(OB_COUNTER0 + 7'(i), 32'(model_count[i]));
    evt_rate = saved_evt;
  endtask

  task automatic model_clear();
    for (int i = 0; i < HVF_EVT_W; i++) model_count[i] = 0;
  endtask

  task automatic send_drops(input int count);
    repeat (count) drop_queue.push_back(random_job(1));
  endtask

  task automatic send_results(input int count);
    repeat (count) result_queue.push_back(random_result());
  endtask

  // irq must not rise before from_cycle and must rise by to_cycle
  task automatic expect_irq_window(input int from_cycle, input int to_cycle, input string what);
    while (cycle < to_cycle + 1) begin
      @(negedge clk);
      if (irq) break;
    end
    if (!irq) fail($sformatf("%s: no interrupt by cycle %0d", what, to_cycle));
    else if (cycle < from_cycle)
      fail($sformatf("%s: interrupt at %0d, before %0d", what, cycle, from_cycle));
  endtask

  task automatic test_random_stream();
    $display("random stream");
    ready_rate = 60;
    evt_rate   = 5;
    send_drops(RANDOM_RECORDS / 2);
    send_results(RANDOM_RECORDS / 2);
    drain();
    check_counters();
    $display("%0d words, %0d records, %0d releases, %0d contested grants", words_out, retired,
             releases, alternations);
    if (releases == 0) fail("no reference released");
    if (alternations < 50) fail("too few contested grants");
    if (results_by_mode[0] == 0 || results_by_mode[1] == 0)
      fail($sformatf("results per delay mode %0d and %0d", results_by_mode[0], results_by_mode[1]));

    // full rate sink, both sources always ready
    ready_rate  = 100;
    drop_rate   = 100;
    result_rate = 100;
    send_drops(200);
    send_results(200);
    drain();

    // heavy backpressure
    ready_rate = 10;
    send_drops(100);
    send_results(100);
    drain();
    ready_rate = 70;
    drop_rate = 50;
    result_rate = 50;
    evt_rate = 0;
    check_counters();
  endtask

  task automatic test_registers();
    $display("interrupt registers");
    ob_expect(OB_STATUS, 32'd0);
    ob_expect(OB_ENABLE, 32'd0);
    ob_expect(OB_COUNT, 32'd1);
    ob_expect(OB_TIME, 32'd0);
    ob_expect(OB_CLEAR, 32'd0);
    ob_expect(7'h14, 32'd0);
    ob_write(OB_ENABLE, 32'hFFFF_FFFD);
    ob_expect(OB_ENABLE, 32'h5);
    ob_write(OB_COUNT, 32'hABCD_1234);
    ob_expect(OB_COUNT, 32'h1234);
    ob_write(OB_TIME, 32'h8765_4321);
    ob_expect(OB_TIME, 32'h8765_4321);
    ob_write(OB_ENABLE, 32'h0);
    ob_write(OB_COUNT, 32'd1);
    ob_write(OB_TIME, 32'd0);
    check_counters();
  endtask

  task automatic test_counter_clear();
    $display("counter clear");
    send_drops(20);
    send_results(20);
    drain();
    check_counters();

    // an event in the cycle of the clear is lost, one in the next cycle counts
    evt_manual = 1;
    @(negedge clk);
    cfg_ob_wr    = 1'b1;
    cfg_ob_addr  = OB_CLEAR;
    cfg_ob_wdata = 32'h1;
    evt_in       = 32'hFFFF_FFFF;
    @(negedge clk);
    cfg_ob_wr = 1'b0;
    evt_in    = 32'h0000_0001 << HVF_EVT_CAND_IN;
    @(negedge clk);
    evt_in = 32'h0;
    evt_manual = 0;
    model_clear();
    model_count[HVF_EVT_CAND_IN] = 1;
    check_counters();

    // a write of 0 clears nothing
    ob_write(OB_CLEAR, 32'h0);
    check_counters();

    // two events on one counter in one cycle both count
    evt_manual = 1;
    @(negedge clk);
    evt_in = 32'h0000_0001 << HVF_EVT_DROP;
    drop_queue.push_back(random_job(1));
    evt_rate   = 0;
    ready_rate = 100;
    while (!(m_axis_rec_tvalid && m_axis_rec_tlast)) begin
      @(negedge clk);
      evt_in = 32'h0000_0001 << HVF_EVT_DROP;
    end
    @(negedge clk);
    evt_in = 32'h0;
    evt_manual = 0;
    drain();
    check_counters();
  endtask

  task automatic test_irq();
    int start;
    logic [31:0] data;
    $display("interrupt coalescing");
    evt_manual = 1;
    evt_in = 32'h0;
    ob_write(OB_STATUS, 32'h7);
    ob_write(OB_ENABLE, 32'h1);
    ob_write(OB_TIME, 32'd0);

    // by count
    foreach (thresholds[t]) begin
      ob_write(OB_COUNT, thresholds[t]);
      ob_write(OB_STATUS, 32'h1);
      repeat (3) @(negedge clk);
      if (irq) fail("interrupt right after its clear");
      for (int n = 1; n <= (thresholds[t] == 0 ? 1 : thresholds[t]); n++) begin
        send_drops(1);
        drain();
        if (n < thresholds[t] && irq)
          fail($sformatf("interrupt after %0d of %0d records", n, thresholds[t]));
      end
      if (!irq) fail($sformatf("no interrupt after %0d records", thresholds[t]));
      ob_expect(OB_STATUS, 32'h1);
      ob_write(OB_STATUS, 32'h1);
      repeat (2) @(negedge clk);
      if (irq) fail("interrupt stays after its clear");
    end

    // by time after the first record
    ob_write(OB_COUNT, 32'd1000);
    foreach (times[t]) begin
      ob_write(OB_TIME, times[t]);
      ob_write(OB_STATUS, 32'h1);
      last_retire_cycle = -1;
      send_drops(1);
      while (last_retire_cycle < 0 || expect_words.size() > 0) @(posedge clk);
      start = last_retire_cycle;
      expect_irq_window(start + times[t], start + times[t] + 4, "record timeout");
      ob_write(OB_STATUS, 32'h1);
      repeat (times[t] + 10) @(negedge clk);
      if (irq) fail("timeout interrupt without a new record");
      last_retire_cycle = -1;
    end
    ob_write(OB_TIME, 32'd0);
    ob_write(OB_COUNT, 32'd1);
    ob_write(OB_STATUS, 32'h7);

    // error causes and switch-done, each masked and then enabled
    foreach (error_bits[b]) begin
      ob_write(OB_ENABLE, 32'h0);
      @(negedge clk);
      evt_in = 32'd1 << error_bits[b];
      @(negedge clk);
      evt_in = 32'd0;
      repeat (3) @(negedge clk);
      if (irq) fail("masked cause raised the interrupt");
      ob_expect(OB_STATUS, error_bits[b] == HVF_EVT_SWITCH_DONE ? 32'h4 : 32'h2);
      ob_write(OB_ENABLE, 32'h7);
      repeat (2) @(negedge clk);
      if (!irq) fail($sformatf("event %0d: no interrupt once enabled", error_bits[b]));
      ob_write(OB_STATUS, 32'h6);
      repeat (2) @(negedge clk);
      if (irq) fail("interrupt stays after clearing ERROR and SWITCH_DONE");
    end

    // a cause in the cycle of its clear keeps the bit
    ob_write(OB_ENABLE, 32'h2);
    @(negedge clk);
    evt_in = 32'd1 << HVF_EVT_WR_ERROR;
    @(negedge clk);
    evt_in = 32'd0;
    ob_expect(OB_STATUS, 32'h2);
    @(negedge clk);
    cfg_ob_wr    = 1'b1;
    cfg_ob_addr  = OB_STATUS;
    cfg_ob_wdata = 32'h2;
    evt_in       = 32'd1 << HVF_EVT_RD_ERROR;
    @(negedge clk);
    cfg_ob_wr = 1'b0;
    evt_in    = 32'd0;
    repeat (3) @(negedge clk);
    ob_expect(OB_STATUS, 32'h2);
    if (!irq) fail("interrupt lost by a clear in the cycle of a new cause");
    ob_write(OB_STATUS, 32'h2);
    repeat (2) @(negedge clk);
    ob_expect(OB_STATUS, 32'h0);
    if (irq) fail("interrupt after the clear");
    ob_write(OB_ENABLE, 32'h0);
    evt_manual = 0;
    check_counters();
  endtask

  logic [31:0] thresholds[] = '{32'd0, 32'd1, 32'd3, 32'd7};
  int times[] = '{5, 40};
  int error_bits[] = '{
      HVF_EVT_WR_ERROR,
      HVF_EVT_RD_ERROR,
      HVF_EVT_APB_REFUSED,
      HVF_EVT_SWITCH_REFUSED,
      HVF_EVT_SWITCH_DONE
  };

  // reset with records in flight, a record offered in the first cycle after it
  task automatic test_reset();
    int waited;
    $display("reset in mid-traffic");
    ready_rate = 40;
    evt_rate   = 5;
    send_drops(50);
    send_results(50);
    repeat (150) @(posedge clk);
    #2 rst_n = 1'b0;
    cnd_drop_valid = 1'b0;
    fit_res_valid  = 1'b0;
    fit_vec_valid  = 1'b0;
    #1;
    if (m_axis_rec_tvalid || irq || out_ref_release || cnd_drop_ready || fit_res_ready)
      fail("outputs active in reset");
    drop_queue.delete();
    result_queue.delete();
    vector_queue.delete();
    vector_shadow.delete();
    expect_words.delete();
    model_clear();
    last_grant = -1;
    evt_rate   = 0;
    repeat (3) @(negedge clk);
    if (m_axis_rec_tvalid || irq) fail("outputs active in reset");

    // the source and sink are ready as reset ends
    ready_rate = 100;
    @(negedge clk);
    cnd_drop_job = random_job(1);
    rst_n = 1'b1;
    cnd_drop_valid = 1'b1;
    m_axis_rec_tready = 1'b1;
    #1;
    if (!cnd_drop_ready) fail("drop not taken in the first cycle after reset");
    waited = 0;
    while (expect_words.size() == 0 && waited < 5) begin
      @(posedge clk);
      waited++;
    end
    drain();
    ready_rate = 70;
    check_counters();
    ob_expect(OB_COUNT, 32'd1);

    // the one record since reset meets the reset threshold of 1
    ob_expect(OB_STATUS, 32'd1);
    if (irq) fail("interrupt with every cause disabled");
  endtask

  initial begin
    model_clear();
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_registers();
    test_random_stream();
    test_counter_clear();
    test_irq();
    test_reset();

    repeat (5) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
