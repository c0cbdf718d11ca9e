module tb_hvf_log;

  `include "hvf_params.vh"
  `include "hvf_defs.vh"

  localparam int SUBBANDS_PER_PHASE = 3000;
  localparam int STREAM_CYCLES = 1000;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam real LOG_UNIT = 1.0 / 32768.0;
  localparam real WEIGHT_UNIT = 1.0 / 65536.0;
  // y sums three logarithms of 2^-19 each; the weight exponent sums four of
  // 2^-15 with 2 log2 F counted twice, a constant rounded to 2^-17, and exp2
  // adds 2^-16
  localparam real Y_LIMIT = 3.0 / 16.0;
  localparam real W_LIMIT = (4.25 * 2.0 * 0.6931471805599453) + 1.0;
  localparam int WIDE_W = 256;

  typedef struct {
    logic [HVF_F_W-1:0]      f;
    logic [HVF_Q_W-1:0]      q;
    logic [HVF_P_W-1:0]      p;
    logic [HVF_LF_W-1:0]     x;
    logic [HVF_SBCH_W-1:0]   count;
    logic [HVF_FLAGS_W-1:0]  flags;
    logic [HVF_REASON_W-1:0] drop;
    logic [HVF_SB_W-1:0]     idx;
    logic                    last;
    logic [HVF_JOB_W-1:0]    job;
  } subband_t;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        msk_sb_valid = 1'b0;
  logic                        msk_sb_ready;
  subband_t                    in_sb;
  logic                        log_sb_valid;
  logic                        log_sb_ready = 1'b0;
  logic     [     HVF_Y_W-1:0] log_sb_y;
  logic     [    HVF_WM_W-1:0] log_sb_wm;
  logic     [    HVF_WE_W-1:0] log_sb_we;
  logic     [     HVF_F_W-1:0] log_sb_f;
  logic     [     HVF_Q_W-1:0] log_sb_q;
  logic     [     HVF_P_W-1:0] log_sb_p;
  logic     [    HVF_LF_W-1:0] log_sb_x;
  logic     [  HVF_SBCH_W-1:0] log_sb_count;
  logic     [ HVF_FLAGS_W-1:0] log_sb_flags;
  logic     [HVF_REASON_W-1:0] log_sb_drop;
  logic     [    HVF_SB_W-1:0] log_sb_idx;
  logic                        log_sb_last;
  logic     [   HVF_JOB_W-1:0] log_sb_job;

  subband_t                    stimulus            [$];
  subband_t                    expected            [$];
  logic     [     HVF_U_W-1:0] expected_u          [$];
  int                          errors = 0;
  int                          checked = 0;
  int                          weighted = 0;
  int                          negatives = 0;
  int                          cycles = 0;
  int                          valid_percent = 100;
  int                          ready_percent = 100;
  real                         worst_y = 0.0;
  real                         worst_w = 0.0;
  int                          u_checked = 0;
  int                          mode_weighted       [2] = '{0, 0};
  int                          largest_u_seen = 0;
  int                          zero_p_seen = 0;

  always #5 clk = ~clk;

  hvf_log dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .msk_sb_valid(msk_sb_valid),
      .msk_sb_ready(msk_sb_ready),
      .msk_sb_f    (in_sb.f),
      .msk_sb_q    (in_sb.q),
      .msk_sb_p    (in_sb.p),
      .msk_sb_x    (in_sb.x),
      .msk_sb_count(in_sb.count),
      .msk_sb_flags(in_sb.flags),
      .msk_sb_drop (in_sb.drop),
      .msk_sb_idx  (in_sb.idx),
      .msk_sb_last (in_sb.last),
      .msk_sb_job  (in_sb.job),
      .log_sb_valid(log_sb_valid),
      .log_sb_ready(log_sb_ready),
      .log_sb_y    (log_sb_y),
      .log_sb_wm   (log_sb_wm),
      .log_sb_we   (log_sb_we),
      .log_sb_f    (log_sb_f),
      .log_sb_q    (log_sb_q),
      .log_sb_p    (log_sb_p),
      .log_sb_x    (log_sb_x),
      .log_sb_count(log_sb_count),
      .log_sb_flags(log_sb_flags),
      .log_sb_drop (log_sb_drop),
      .log_sb_idx  (log_sb_idx),
      .log_sb_last (log_sb_last),
      .log_sb_job  (log_sb_job)
  );

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  function automatic real wide_real(input logic [127:0] value);
    real result;
    result = 0.0;
    for (int chunk = 3; chunk >= 0; chunk--) begin
      result = result * 4294967296.0 + real'(value[32*chunk+:32]);
    end
    return result;
  endfunction

  function automatic real log2_real(input real value);
    return $ln(value) / $ln(2.0);
  endfunction

  // exact U = 2^15 W (N + W) Q - N P
  function automatic logic [WIDE_W-1:0] model_u(input subband_t sb);
    logic [WIDE_W-1:0] on;
    logic [WIDE_W-1:0] flank;
    on = WIDE_W'(sb.job[HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W]);
    flank = WIDE_W'(sb.job[HVF_JOB_WIN_LSB+HVF_WENT_PRE_LSB+:HVF_WIN_W]) +
        WIDE_W'(sb.job[HVF_JOB_WIN_LSB+HVF_WENT_POST_LSB+:HVF_WIN_W]);
    return (WIDE_W'(1) << 15) * on * (flank + on) * WIDE_W'(sb.q) - flank * WIDE_W'(sb.p);
  endfunction

  function automatic logic [WIDE_W-1:0] model_largest_u();
    return (WIDE_W'(1) << 15) * WIDE_W'(HVF_WIN_MAX) * WIDE_W'(3 * HVF_WIN_MAX) *
        ((WIDE_W'(1) << HVF_Q_W) - 1);
  endfunction

  function automatic real wide_log2(input logic [WIDE_W-1:0] value);
    real result;
    result = 0.0;
    for (int chunk = WIDE_W / 32 - 1; chunk >= 0; chunk--) begin
      result = result * 4294967296.0 + real'(value[32*chunk+:32]);
    end
    return $ln(result) / $ln(2.0);
  endfunction

  // reference model
  task automatic check(input subband_t sb);
    logic [HVF_FLAGS_W-1:0] flags;
    int on;
    int flank;
    real f;
    logic [WIDE_W-1:0] u;
    real y_ref;
    real w_ref;
    real y_got;
    real w_got;
    real y_error;
    real w_error;
    flags = sb.flags;
    if (sb.flags == 0 && ($signed(sb.f) <= 0 || sb.q == 0)) flags[HVF_FLAG_NEG] = 1'b1;
    if (log_sb_f !== sb.f || log_sb_q !== sb.q || log_sb_p !== sb.p || log_sb_x !== sb.x || log_sb_count !== sb.count ||
        log_sb_drop !== sb.drop || log_sb_idx !== sb.idx || log_sb_last !== sb.last ||
        log_sb_job !== sb.job) begin
      fail("side fields changed");
    end
    if (log_sb_flags !== flags) fail($sformatf("flags %b, expected %b", log_sb_flags, flags));
    checked++;
    if (flags != 0) begin
      if (flags[HVF_FLAG_NEG]) negatives++;
      if (log_sb_y !== '0 || log_sb_wm !== '0 || log_sb_we !== '0)
        fail("flagged subband with a weight");
      return;
    end
    on = int'(sb.job[HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W]);
    flank = int'(sb.job[HVF_JOB_WIN_LSB+HVF_WENT_PRE_LSB+:HVF_WIN_W]) +
        int'(sb.job[HVF_JOB_WIN_LSB+HVF_WENT_POST_LSB+:HVF_WIN_W]);
    f = wide_real(128'(sb.f));
    u = model_u(sb);
    if (u == model_largest_u()) largest_u_seen++;
    if (sb.job[HVF_JOB_DMODE_LSB] == HVF_DELAY_LINEAR && sb.p == 0) zero_p_seen++;
    y_ref = log2_real(f) - 8.0 - log2_real(real'(flank)) - log2_real(real'(sb.count));
    w_ref = log2_real(f * $ln(2.0)) * 2.0 - wide_log2(u) - 1.0 + log2_real(real'(flank - 1));
    y_got = real'($signed(log_sb_y)) / 1048576.0;
    w_got = log2_real(real'(log_sb_wm) / 131072.0) + real'($signed(log_sb_we));
    y_error = (y_got - y_ref) / LOG_UNIT;
    // relative weight error from the difference of logarithms
    w_error = ($pow(2.0, w_got - w_ref) - 1.0) / WEIGHT_UNIT;
    if (y_error < 0.0) y_error = -y_error;
    if (w_error < 0.0) w_error = -w_error;
    if (y_error > worst_y) worst_y = y_error;
    if (w_error > worst_w) worst_w = w_error;
    weighted++;
    mode_weighted[sb.job[HVF_JOB_DMODE_LSB]]++;
    if (log_sb_wm[HVF_WM_W-1] !== 1'b1) fail("weight mantissa not normalized");
    if (y_error > Y_LIMIT) fail($sformatf("y %f, expected %f", y_got, y_ref));
    if (w_error > W_LIMIT) fail($sformatf("log2 w %f, expected %f", w_got, w_ref));
  endtask

  // scoreboard
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      fail("watchdog expired");
      $finish;
    end
    if (!rst_n) begin
      expected.delete();
      expected_u.delete();
      if (log_sb_valid) fail("output valid during reset");
      if (msk_sb_ready) fail("input ready during reset");
    end else begin
      if (log_sb_valid && log_sb_ready) begin
        if (expected.size() == 0) fail("output without input");
        else check(expected.pop_front());
      end
      if (msk_sb_valid && msk_sb_ready) begin
        expected.push_back(in_sb);
        expected_u.push_back(HVF_U_W'(model_u(in_sb)));
      end
    end
  end

  // U is checked exactly inside the unit, in arrival order, flagged subbands included
  always @(posedge clk) begin
    if (rst_n && dut.log_valid_u) begin
      if (expected_u.size() == 0) begin
        fail("U without a subband");
      end else begin
        logic [HVF_U_W-1:0] u;
        u = expected_u.pop_front();
        u_checked++;
        if (dut.log_u !== u) fail($sformatf("U %0d, expected %0d", dut.log_u, u));
      end
    end
  end

  // source holds its subband until taken, sink stalls at random
  always @(posedge clk) begin
    if (!msk_sb_valid || msk_sb_ready) begin
      if (stimulus.size() != 0 && ($urandom % 100) < valid_percent) begin
        msk_sb_valid <= 1'b1;
        in_sb <= stimulus.pop_front();
      end else begin
        msk_sb_valid <= 1'b0;
      end
    end
    log_sb_ready <= ($urandom % 100) < ready_percent;
  end

  function automatic logic [127:0] random_magnitude(input int width);
    int exponent;
    logic [127:0] value;
    exponent = $urandom_range(width - 1, 0);
    value = {$urandom, $urandom, $urandom, $urandom};
    value = value & ((128'(1) << exponent) - 1);
    return value | (128'(1) << exponent);
  endfunction

  function automatic logic [HVF_JOB_W-1:0] random_job();
    logic [HVF_JOB_W-1:0] job;
    int on;
    int pre;
    int post;
    for (int i = 0; i < HVF_JOB_W; i += 32) job[i+:32] = $urandom;
    on   = $urandom_range(HVF_WIN_MAX, 1);
    pre  = $urandom_range(HVF_WIN_MAX, 0);
    post = $urandom_range(HVF_WIN_MAX, (pre < 2) ? 2 - pre : 0);
    if ($urandom % 4 == 0) begin
      on   = ($urandom % 2) ? 1 : HVF_WIN_MAX;
      pre  = ($urandom % 2) ? 1 : HVF_WIN_MAX;
      post = ($urandom % 2) ? 1 : HVF_WIN_MAX;
    end
    job[HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W]   = HVF_WIN_W'(on);
    job[HVF_JOB_WIN_LSB+HVF_WENT_PRE_LSB+:HVF_WIN_W]  = HVF_WIN_W'(pre);
    job[HVF_JOB_WIN_LSB+HVF_WENT_POST_LSB+:HVF_WIN_W] = HVF_WIN_W'(post);
    job[HVF_JOB_DMODE_LSB] = $urandom % 2 ? HVF_DELAY_LINEAR : HVF_DELAY_NEAREST;
    return job;
  endfunction

  // P is 0 in nearest mode and at most 2^14 Q in linear mode
  function automatic logic [HVF_P_W-1:0] random_p(input logic [HVF_Q_W-1:0] q, input logic mode);
    logic [HVF_P_W-1:0] limit;
    logic [HVF_P_W-1:0] value;
    limit = HVF_P_W'(q) << 14;
    if (mode == HVF_DELAY_NEAREST || q == 0) return '0;
    case ($urandom % 8)
      0: return '0;
      1: return limit;
      default: begin
        for (int i = 0; i < HVF_P_W; i += 32) value[i+:32] = $urandom;
        value = value >> $urandom_range(HVF_P_W - 1, 0);
        return (value > limit) ? value % (limit + 1) : value;
      end
    endcase
  endfunction

  // the largest U of the build and edge cases of the weight, in both modes
  task automatic add_edges();
    subband_t sb;
    logic [HVF_JOB_W-1:0] job;
    for (int k = 0; k < 8; k++) begin
      job = random_job();
      job[HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W] = HVF_WIN_W'(k < 4 ? HVF_WIN_MAX : 1);
      job[HVF_JOB_WIN_LSB+HVF_WENT_PRE_LSB+:HVF_WIN_W] = HVF_WIN_W'(k < 4 ? HVF_WIN_MAX : 1);
      job[HVF_JOB_WIN_LSB+HVF_WENT_POST_LSB+:HVF_WIN_W] = HVF_WIN_W'(k < 4 ? HVF_WIN_MAX : 1);
      job[HVF_JOB_DMODE_LSB] = k[0];
      sb.f = {1'b0, {(HVF_F_W - 1) {1'b1}}};
      sb.q = (k % 4 < 2) ? {HVF_Q_W{1'b1}} : HVF_Q_W'(1);
      sb.p = (k[0] && k[1]) ? HVF_P_W'(sb.q) << 14 : '0;
      sb.x = HVF_LF_W'($urandom);
      sb.count = HVF_SBCH_W'(k < 4 ? HVF_SBCH_MAX : 1);
      sb.flags = '0;
      sb.drop = HVF_DROP_NONE;
      sb.idx = HVF_SB_W'(k);
      sb.last = (k == 7);
      sb.job = job;
      stimulus.push_back(sb);
    end
  endtask

  task automatic add_job(input int subbands);
    subband_t sb;
    logic [HVF_JOB_W-1:0] job;
    job = random_job();
    for (int i = 0; i < subbands; i++) begin
      sb.f = HVF_F_W'(random_magnitude(HVF_F_W - 1));
      if ($urandom % 10 == 0) sb.f = -sb.f;
      if ($urandom % 30 == 0) sb.f = '0;
      sb.q = HVF_Q_W'(random_magnitude(HVF_Q_W));
      if ($urandom % 30 == 0) sb.q = '0;
      sb.p = random_p(sb.q, job[HVF_JOB_DMODE_LSB]);
      sb.x = HVF_LF_W'($urandom);
      sb.count = HVF_SBCH_W'($urandom_range(HVF_SBCH_MAX, 1));
      sb.flags = '0;
      if ($urandom % 8 == 0) sb.flags = HVF_FLAGS_W'(1 << $urandom_range(5, 0));
      if ($urandom % 20 == 0) begin
        sb.count = '0;
        sb.flags[HVF_FLAG_MASKED] = 1'b1;
      end
      sb.drop = ($urandom % 10 == 0) ? HVF_DROP_GENERATION : HVF_DROP_NONE;
      sb.idx  = HVF_SB_W'(i);
      sb.last = (i == subbands - 1);
      sb.job  = job;
      stimulus.push_back(sb);
    end
  endtask

  task automatic run_jobs(input int valid_p, input int ready_p, input int count);
    valid_percent = valid_p;
    ready_percent = ready_p;
    while (count > 0) begin
      add_job(HVF_SB_MAX);
      count -= HVF_SB_MAX;
    end
    while (stimulus.size() != 0) @(posedge clk);
  endtask

  task automatic drain();
    ready_percent = 100;
    repeat (100) @(posedge clk);
    if (expected.size() != 0) fail($sformatf("%0d subbands lost", expected.size()));
  endtask

  task automatic measure_stream();
    int moved;
    valid_percent = 100;
    ready_percent = 100;
    for (int i = 0; i < STREAM_CYCLES + 100; i += HVF_SB_MAX) add_job(HVF_SB_MAX);
    repeat (50) @(posedge clk);
    moved = 0;
    repeat (STREAM_CYCLES) begin
      @(posedge clk);
      if (log_sb_valid && log_sb_ready) moved++;
    end
    while (stimulus.size() != 0) @(posedge clk);
    $display("FIGURE log_throughput %0.3f", real'(moved) / STREAM_CYCLES);
    if (moved < STREAM_CYCLES * 99 / 100)
      fail($sformatf("%0d subbands in %0d cycles", moved, STREAM_CYCLES));
  endtask

  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #4 rst_n = 1'b1;

    measure_stream();
    drain();
    valid_percent = 100;
    add_edges();
    while (stimulus.size() != 0) @(posedge clk);
    drain();
    run_jobs(100, 40, SUBBANDS_PER_PHASE);
    run_jobs(40, 100, SUBBANDS_PER_PHASE);
    run_jobs(80, 70, SUBBANDS_PER_PHASE);
    drain();

    // reset with the queues full, then a subband in the first cycle after it
    valid_percent = 100;
    ready_percent = 0;
    add_job(HVF_SB_MAX);
    add_job(HVF_SB_MAX);
    repeat (30) @(posedge clk);
    #3 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    stimulus.delete();
    add_job(4);
    #4 rst_n = 1'b1;
    ready_percent = 100;
    repeat (40) @(posedge clk);
    if (checked == 0 || expected.size() != 0) fail("no subband after reset");
    run_jobs(90, 90, 500);
    drain();

    if (negatives == 0 || weighted < SUBBANDS_PER_PHASE) fail("too few cases checked");
    if (mode_weighted[0] < SUBBANDS_PER_PHASE / 4 || mode_weighted[1] < SUBBANDS_PER_PHASE / 4)
      fail($sformatf("weights checked per mode %0d and %0d", mode_weighted[0], mode_weighted[1]));
    if (largest_u_seen == 0 || zero_p_seen == 0) fail("largest U or P = 0 not checked");
    if (u_checked < checked) fail($sformatf("U checked %0d times for %0d subbands", u_checked, checked));
    $display("checked %0d, weighted %0d (nearest %0d, linear %0d), negative %0d, U checked %0d",
             checked, weighted, mode_weighted[0], mode_weighted[1], negatives, u_checked);
    $display("FIGURE log_y_worst_error %0.4f", worst_y);
    $display("FIGURE log_w_worst_rel %0.4f", worst_w);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
