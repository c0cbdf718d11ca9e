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
  // arrival tolerances, and the largest S/N of the spectral weight's range (w = 2^20)
  localparam real TAU_REL = 1.0 / 262144.0;
  localparam real TAU_ABS = 1.0 / 65536.0;
  localparam real TW_REL = 1.0 / 4096.0;
  localparam real TERR_REL = 1.0 / 4096.0;
  localparam real TERR_ABS = 1.0 / 65536.0;
  localparam real SNR_LARGEST = 1024.0 / 0.6931471805599453;
  localparam real TAU_MAX = 2147483647.0 / 65536.0;
  localparam real TERR_MAX = 4294967295.0 / 65536.0;
  localparam real TW_MAX = 262143.0 * (2.0 ** 110);
  localparam real TW_MIN = 2.0 ** -128;

  typedef struct {
    logic [HVF_F_W-1:0]      f;
    logic [HVF_Q_W-1:0]      q;
    logic [HVF_P_W-1:0]      p;
    logic [HVF_T_W-1:0]      t;
    logic [HVF_LF_W-1:0]     x;
    logic [HVF_SBCH_W-1:0]   count;
    logic [HVF_FLAGS_W-1:0]  flags;
    logic [HVF_REASON_W-1:0] drop;
    logic [HVF_SB_W-1:0]     idx;
    logic                    last;
    logic [HVF_JOB_W-1:0]    job;
    logic [HVF_WIN_W-1:0]    tail;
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
  logic     [   HVF_TAU_W-1:0] log_sb_tau;
  logic     [    HVF_WM_W-1:0] log_sb_twm;
  logic     [    HVF_WE_W-1:0] log_sb_twe;
  logic     [   HVF_RES_W-1:0] log_sb_terr;
  logic     [     HVF_F_W-1:0] log_sb_f;
  logic     [     HVF_Q_W-1:0] log_sb_q;
  logic     [     HVF_P_W-1:0] log_sb_p;
  logic     [     HVF_T_W-1:0] log_sb_t;
  logic     [    HVF_LF_W-1:0] log_sb_x;
  logic     [  HVF_SBCH_W-1:0] log_sb_count;
  logic     [ HVF_FLAGS_W-1:0] log_sb_flags;
  logic     [HVF_REASON_W-1:0] log_sb_drop;
  logic     [    HVF_SB_W-1:0] log_sb_idx;
  logic                        log_sb_last;
  logic     [   HVF_JOB_W-1:0] log_sb_job;
  logic     [   HVF_WIN_W-1:0] log_sb_tail;

  subband_t                    stimulus               [$];
  subband_t                    expected               [$];
  logic     [     HVF_U_W-1:0] expected_u             [$];
  logic     [    HVF_UT_W-1:0] expected_ut            [$];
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
  int                          mode_weighted          [2] = '{0, 0};
  int                          largest_u_seen = 0;
  int                          zero_p_seen = 0;
  int                          ut_checked = 0;
  int                          timed = 0;
  int                          timed_mode             [2] = '{0, 0};
  int                          timed_zero_t = 0;
  int                          timed_negative_t = 0;
  int                          timed_window_two = 0;
  int                          timed_window_three = 0;
  int                          timed_window_max = 0;
  int                          timed_a_larger = 0;
  int                          timed_equal = 0;
  int                          timed_b_larger = 0;
  int                          timed_largest_snr = 0;
  int                          timed_arrival_flag = 0;
  int                          tau_saturated = 0;
  int                          window_one = 0;
  real                         worst_tau_abs = 0.0;
  real                         worst_tau_rel = 0.0;
  real                         worst_tau_tol = 0.0;
  real                         worst_tw = 0.0;
  real                         worst_terr = 0.0;
  real                         worst_terr_tol = 0.0;
  int                          tail_timed = 0;
  int                          tail_window_two = 0;
  int                          tail_weighted = 0;

  always #5 clk = ~clk;

  hvf_log dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .msk_sb_valid(msk_sb_valid),
      .msk_sb_ready(msk_sb_ready),
      .msk_sb_f    (in_sb.f),
      .msk_sb_q    (in_sb.q),
      .msk_sb_p    (in_sb.p),
      .msk_sb_t    (in_sb.t),
      .msk_sb_x    (in_sb.x),
      .msk_sb_count(in_sb.count),
      .msk_sb_flags(in_sb.flags),
      .msk_sb_drop (in_sb.drop),
      .msk_sb_idx  (in_sb.idx),
      .msk_sb_last (in_sb.last),
      .msk_sb_job  (in_sb.job),
      .msk_sb_tail (in_sb.tail),
      .log_sb_valid(log_sb_valid),
      .log_sb_ready(log_sb_ready),
      .log_sb_y    (log_sb_y),
      .log_sb_wm   (log_sb_wm),
      .log_sb_we   (log_sb_we),
      .log_sb_tau  (log_sb_tau),
      .log_sb_twm  (log_sb_twm),
      .log_sb_twe  (log_sb_twe),
      .log_sb_terr (log_sb_terr),
      .log_sb_f    (log_sb_f),
      .log_sb_q    (log_sb_q),
      .log_sb_p    (log_sb_p),
      .log_sb_t    (log_sb_t),
      .log_sb_x    (log_sb_x),
      .log_sb_count(log_sb_count),
      .log_sb_flags(log_sb_flags),
      .log_sb_drop (log_sb_drop),
      .log_sb_idx  (log_sb_idx),
      .log_sb_last (log_sb_last),
      .log_sb_job  (log_sb_job),
      .log_sb_tail (log_sb_tail)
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

  // on-pulse width of the subband, its on plus its tail
  function automatic int width_of(input subband_t sb);
    return int'(sb.job[HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W]) + int'(sb.tail);
  endfunction

  // exact U = 2^15 W (N + W) Q - N P
  function automatic logic [WIDE_W-1:0] model_u(input subband_t sb);
    logic [WIDE_W-1:0] on;
    logic [WIDE_W-1:0] flank;
    on = WIDE_W'(width_of(sb));
    flank = WIDE_W'(sb.job[HVF_JOB_WIN_LSB+HVF_WENT_PRE_LSB+:HVF_WIN_W]) +
        WIDE_W'(sb.job[HVF_JOB_WIN_LSB+HVF_WENT_POST_LSB+:HVF_WIN_W]);
    return (WIDE_W'(1) << 15) * on * (flank + on) * WIDE_W'(sb.q) - flank * WIDE_W'(sb.p);
  endfunction

  function automatic logic [WIDE_W-1:0] model_largest_u();
    return (WIDE_W'(1) << 15) * WIDE_W'(HVF_WIN_MAX) * WIDE_W'(3 * HVF_WIN_MAX) *
        ((WIDE_W'(1) << HVF_Q_W) - 1);
  endfunction

  // exact U_T = 2^15 W Q - 3 P
  function automatic logic [WIDE_W-1:0] model_ut(input subband_t sb);
    logic [WIDE_W-1:0] on;
    on = WIDE_W'(width_of(sb));
    return (WIDE_W'(1) << 15) * on * WIDE_W'(sb.q) - WIDE_W'(3) * WIDE_W'(sb.p);
  endfunction

  function automatic real wide_to_real(input logic [WIDE_W-1:0] value);
    real result;
    result = 0.0;
    for (int chunk = WIDE_W / 32 - 1; chunk >= 0; chunk--) begin
      result = result * 4294967296.0 + real'(value[32*chunk+:32]);
    end
    return result;
  endfunction

  function automatic real signed_real(input logic [HVF_T_W-1:0] value);
    logic [HVF_T_W-1:0] magnitude;
    if (value[HVF_T_W-1]) begin
      magnitude = -value;
      return -wide_to_real(WIDE_W'(magnitude));
    end
    return wide_to_real(WIDE_W'(value));
  endfunction

  // nearest integer of a nonnegative real below 2^128
  function automatic logic [127:0] real_to_wide(input real value);
    logic [127:0] result;
    real digit;
    real scale;
    value  = $floor(value + 0.5);
    result = '0;
    for (int chunk = 3; chunk >= 0; chunk--) begin
      scale = 2.0 ** (32 * chunk);
      digit = $floor(value / scale);
      if (digit > 4294967295.0) digit = 4294967295.0;
      result[32*chunk+:32] = 32'(longint'(digit));
      value = value - digit * scale;
    end
    return result;
  endfunction

  function automatic logic measured(input subband_t sb);
    logic [HVF_FLAGS_W-1:0] unmeasured;
    unmeasured = '0;
    unmeasured[HVF_FLAG_GAP] = 1'b1;
    unmeasured[HVF_FLAG_RACE] = 1'b1;
    unmeasured[HVF_FLAG_RDERR] = 1'b1;
    unmeasured[HVF_FLAG_MASKED] = 1'b1;
    unmeasured[HVF_FLAG_NEG] = 1'b1;
    unmeasured[HVF_FLAG_TABLE] = 1'b1;
    return $signed(sb.f) > 0 && sb.q != 0 && (sb.flags & unmeasured) == 0;
  endfunction

  function automatic real real_abs(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // float64 arrival from the exact integers
  task automatic check_arrival(input subband_t sb);
    int  on;
    int  flank;
    real f;
    real t;
    real u;
    real ut;
    real a;
    real b;
    real tau_ref;
    real tau_expect;
    real tw_ref;
    real tw_expect;
    real terr_ref;
    real terr_expect;
    real tau_got;
    real tw_got;
    real terr_got;
    real error;
    on = width_of(sb);
    flank = int'(sb.job[HVF_JOB_WIN_LSB+HVF_WENT_PRE_LSB+:HVF_WIN_W]) +
        int'(sb.job[HVF_JOB_WIN_LSB+HVF_WENT_POST_LSB+:HVF_WIN_W]);
    if (!measured(sb) || on < 2) begin
      if (measured(sb)) window_one++;
      if (log_sb_tau !== '0 || log_sb_twm !== '0 || log_sb_twe !== '0 || log_sb_terr !== '0)
        fail($sformatf("arrival on subband %0d with W = %0d or not measured", sb.idx, on));
      return;
    end

    f = wide_to_real(WIDE_W'(sb.f));
    t = signed_real(sb.t);
    u = wide_to_real(model_u(sb));
    ut = wide_to_real(model_ut(sb));
    tau_ref = t / (2.0 * f);
    a = real'(flank) * (real'(on) * real'(on) - 1.0) * ut / 6.0;
    b = 2.0 * tau_ref * tau_ref * u;
    tw_ref = real'(flank - 1) * f * f / (a + b);
    terr_ref = 1.0 / $sqrt(tw_ref);

    // coverage of the cases
    timed++;
    timed_mode[sb.job[HVF_JOB_DMODE_LSB]]++;
    if (sb.t == 0) timed_zero_t++;
    if (t < 0.0) timed_negative_t++;
    if (on == 2) timed_window_two++;
    if (on == 3) timed_window_three++;
    if (on == HVF_WIN_MAX) timed_window_max++;
    if (b < a * (2.0 ** -20)) timed_a_larger++;
    if (b > a * 0.5 && b < a * 2.0) timed_equal++;
    if (b > a * (2.0 ** 20)) timed_b_larger++;
    if (real_abs(f * $sqrt(real'(flank - 1) / (2.0 * u)) / SNR_LARGEST - 1.0) < 0.01)
      timed_largest_snr++;
    if (sb.flags[HVF_FLAG_ARRIVAL]) timed_arrival_flag++;
    if (sb.tail != 0) tail_timed++;
    if (sb.tail != 0 && on == 2) tail_window_two++;

    // tau, saturating at the format's ends
    tau_expect = tau_ref;
    if (tau_expect > TAU_MAX) tau_expect = TAU_MAX;
    if (tau_expect < -TAU_MAX) tau_expect = -TAU_MAX;
    if (real_abs(tau_ref) > TAU_MAX) tau_saturated++;
    tau_got = real'($signed(log_sb_tau)) / 65536.0;
    error   = real_abs(tau_got - tau_expect);
    if (real_abs(tau_ref) <= 1.0 && error / TAU_ABS > worst_tau_abs)
      worst_tau_abs = error / TAU_ABS;
    if (real_abs(tau_expect) >= 256.0 && error / real_abs(tau_expect) / TAU_REL > worst_tau_rel)
      worst_tau_rel = error / real_abs(tau_expect) / TAU_REL;
    error = error / (TAU_REL * real_abs(tau_expect) + TAU_ABS);
    if (error > worst_tau_tol) worst_tau_tol = error;
    if (error > 1.0)
      fail($sformatf("tau %.9f, expected %.9f (T %0d, F %0d)", tau_got, tau_ref, $signed(sb.t), sb.f
           ));

    // weight, held to the exponent's range
    tw_expect = tw_ref;
    if (tw_expect > TW_MAX) tw_expect = TW_MAX;
    if (tw_expect < TW_MIN) tw_expect = TW_MIN;
    tw_got = real'(log_sb_twm) * (2.0 ** (real'($signed(log_sb_twe)) - 17.0));
    error  = real_abs(tw_got / tw_expect - 1.0);
    if (error / WEIGHT_UNIT > worst_tw) worst_tw = error / WEIGHT_UNIT;
    if (log_sb_twm[HVF_WM_W-1] !== 1'b1) fail("arrival weight mantissa not normalized");
    if (error > TW_REL)
      fail($sformatf("w_tau %g, expected %g (A %g, B %g, W %0d)", tw_got, tw_ref, a, b, on));

    // error, saturating
    terr_expect = (terr_ref > TERR_MAX) ? TERR_MAX : terr_ref;
    terr_got = real'(log_sb_terr) / 65536.0;
    error = real_abs(terr_got - terr_expect);
    if (terr_expect >= 1.0 && error / terr_expect / WEIGHT_UNIT > worst_terr)
      worst_terr = error / terr_expect / WEIGHT_UNIT;
    error = error / (TERR_REL * terr_expect + TERR_ABS);
    if (error > worst_terr_tol) worst_terr_tol = error;
    if (error > 1.0) fail($sformatf("err_tau %g, expected %g", terr_got, terr_ref));
  endtask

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
    if (log_sb_f !== sb.f || log_sb_q !== sb.q || log_sb_p !== sb.p || log_sb_t !== sb.t ||
        log_sb_x !== sb.x || log_sb_count !== sb.count ||
        log_sb_drop !== sb.drop || log_sb_idx !== sb.idx || log_sb_last !== sb.last ||
        log_sb_job !== sb.job || log_sb_tail !== sb.tail) begin
      fail("side fields changed");
    end
    if (log_sb_flags !== flags) fail($sformatf("flags %b, expected %b", log_sb_flags, flags));
    checked++;
    check_arrival(sb);
    flags[HVF_FLAG_ARRIVAL] = 1'b0;
    if (flags != 0) begin
      if (flags[HVF_FLAG_NEG]) negatives++;
      if (log_sb_y !== '0 || log_sb_wm !== '0 || log_sb_we !== '0)
        fail("flagged subband with a weight");
      return;
    end
    on = width_of(sb);
    flank = int'(sb.job[HVF_JOB_WIN_LSB+HVF_WENT_PRE_LSB+:HVF_WIN_W]) +
        int'(sb.job[HVF_JOB_WIN_LSB+HVF_WENT_POST_LSB+:HVF_WIN_W]);
    f = wide_real(128'(sb.f));
    u = model_u(sb);
    if (u == model_largest_u()) largest_u_seen++;
    if (sb.job[HVF_JOB_DMODE_LSB] == HVF_DELAY_LINEAR && sb.p == 0) zero_p_seen++;
    y_ref   = log2_real(f) - 8.0 - log2_real(real'(flank)) - log2_real(real'(sb.count));
    w_ref   = log2_real(f * $ln(2.0)) * 2.0 - wide_log2(u) - 1.0 + log2_real(real'(flank - 1));
    y_got   = real'($signed(log_sb_y)) / 1048576.0;
    w_got   = log2_real(real'(log_sb_wm) / 131072.0) + real'($signed(log_sb_we));
    y_error = (y_got - y_ref) / LOG_UNIT;
    // relative weight error from the difference of logarithms
    w_error = ($pow(2.0, w_got - w_ref) - 1.0) / WEIGHT_UNIT;
    if (y_error < 0.0) y_error = -y_error;
    if (w_error < 0.0) w_error = -w_error;
    if (y_error > worst_y) worst_y = y_error;
    if (w_error > worst_w) worst_w = w_error;
    weighted++;
    if (sb.tail != 0) tail_weighted++;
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
      expected_ut.delete();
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
        expected_ut.push_back(HVF_UT_W'(model_ut(in_sb)));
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

  // U_T likewise, four cycles after the input register
  always @(posedge clk) begin
    if (rst_n && dut.u_arrival.arr_valid_d[3]) begin
      if (expected_ut.size() == 0) begin
        fail("U_T without a subband");
      end else begin
        logic [HVF_UT_W-1:0] ut;
        ut = expected_ut.pop_front();
        ut_checked++;
        if (dut.u_arrival.arr_ut_s4 !== ut)
          fail($sformatf("U_T %0d, expected %0d", dut.u_arrival.arr_ut_s4, ut));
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
    job[HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W] = HVF_WIN_W'(on);
    job[HVF_JOB_WIN_LSB+HVF_WENT_PRE_LSB+:HVF_WIN_W] = HVF_WIN_W'(pre);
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

  // T of 2F tau for tau within the window, sometimes 0 or any value of the width
  function automatic logic [HVF_T_W-1:0] random_t(input logic [HVF_F_W-1:0] f, input int on);
    logic signed [191:0] product;
    logic signed [191:0] limit;
    int tau_units;
    case ($urandom % 8)
      0: return '0;
      1: begin
        product = 192'(random_magnitude(HVF_T_W - 1));
        return HVF_T_W'(($urandom % 2) ? -product : product);
      end
      default: begin
        // tau in units of 2^-16 row, within half the window of its middle
        tau_units = $urandom_range(on * 65536, 0) - on * 32768;
        product = ($signed({64'd0, 128'(f)}) * 192'(signed'(tau_units))) >>> 15;
        limit = (192'(1) <<< (HVF_T_W - 1)) - 1;
        if (product > limit) product = limit;
        if (product < -limit) product = -limit;
        return HVF_T_W'(product);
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
      sb.t = (k % 3 == 0) ? '0 :
          random_t(sb.f, int'(job[HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W]));
      sb.x = HVF_LF_W'($urandom);
      sb.count = HVF_SBCH_W'(k < 4 ? HVF_SBCH_MAX : 1);
      sb.flags = '0;
      sb.drop = HVF_DROP_NONE;
      sb.idx = HVF_SB_W'(k);
      sb.last = (k == 7);
      sb.job = job;
      sb.tail = '0;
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
      sb.t = random_t(sb.f, int'(job[HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W]));
      sb.x = HVF_LF_W'($urandom);
      sb.count = HVF_SBCH_W'($urandom_range(HVF_SBCH_MAX, 1));
      sb.flags = '0;
      if ($urandom % 8 == 0) sb.flags = HVF_FLAGS_W'(1 << $urandom_range(5, 0));
      if ($urandom % 20 == 0) begin
        sb.count = '0;
        sb.flags[HVF_FLAG_MASKED] = 1'b1;
      end
      if (measured(sb) && $urandom % 5 == 0) sb.flags[HVF_FLAG_ARRIVAL] = 1'b1;
      sb.drop = ($urandom % 10 == 0) ? HVF_DROP_GENERATION : HVF_DROP_NONE;
      sb.idx  = HVF_SB_W'(i);
      sb.last = (i == subbands - 1);
      sb.job  = job;
      sb.tail = '0;
      stimulus.push_back(sb);
    end
  endtask

  // a measured subband of a given window and mode with random F, Q and P
  function automatic subband_t timed_subband(input int on, input logic mode, input int index,
                                             input int tail = 0);
    subband_t sb;
    logic [HVF_JOB_W-1:0] job;
    job = random_job();
    job[HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W] = HVF_WIN_W'(on);
    job[HVF_JOB_DMODE_LSB] = mode;
    sb.f = HVF_F_W'(random_magnitude(40));
    sb.q = HVF_Q_W'(random_magnitude(HVF_Q_W - 8));
    sb.p = random_p(sb.q, mode);
    sb.t = '0;
    sb.x = HVF_LF_W'($urandom);
    sb.count = HVF_SBCH_W'($urandom_range(HVF_SBCH_MAX, 1));
    sb.flags = '0;
    if (mode == HVF_DELAY_LINEAR && on + tail <= 2) sb.flags[HVF_FLAG_ARRIVAL] = 1'b1;
    sb.drop = HVF_DROP_NONE;
    sb.idx  = HVF_SB_W'(index);
    sb.last = 1'b0;
    sb.job  = job;
    sb.tail = HVF_WIN_W'(tail);
    return sb;
  endfunction

  // T for a given ratio B / A, with either sign
  function automatic logic [HVF_T_W-1:0] ratio_t(input subband_t sb, input real ratio);
    int on;
    int flank;
    real a;
    real tau;
    real magnitude;
    logic [127:0] value;
    on = width_of(sb);
    flank = int'(sb.job[HVF_JOB_WIN_LSB+HVF_WENT_PRE_LSB+:HVF_WIN_W]) +
        int'(sb.job[HVF_JOB_WIN_LSB+HVF_WENT_POST_LSB+:HVF_WIN_W]);
    a = real'(flank) * (real'(on) * real'(on) - 1.0) * wide_to_real(model_ut(sb)) / 6.0;
    tau = $sqrt(ratio * a / (2.0 * wide_to_real(model_u(sb))));
    magnitude = 2.0 * wide_to_real(WIDE_W'(sb.f)) * tau;
    if (magnitude >= 2.0 ** (HVF_T_W - 1)) magnitude = 2.0 ** (HVF_T_W - 1) - 1.0;
    value = real_to_wide(magnitude);
    return ($urandom % 2) ? HVF_T_W'(-value) : HVF_T_W'(value);
  endfunction

  // the log-add over its whole range: A much larger than B, equal, B much larger
  task automatic add_log_add();
    subband_t sb;
    int windows[4];
    int index;
    windows = '{1, 2, 3, HVF_WIN_MAX};
    index   = 0;
    foreach (windows[w]) begin
      for (int mode = 0; mode < 2; mode++) begin
        for (int exponent = -64; exponent <= 64; exponent += 4) begin
          sb   = timed_subband(windows[w], mode[0], index);
          sb.t = (exponent == -64) ? '0 : ratio_t(sb, 2.0 ** exponent);
          index++;
          stimulus.push_back(sb);
        end
        for (int step = 0; step < 16; step++) begin
          sb   = timed_subband(windows[w], mode[0], index);
          sb.t = ratio_t(sb, 2.0 ** ((real'(step) - 8.0) / 4.0));
          index++;
          stimulus.push_back(sb);
        end
      end
    end
  endtask

  // the smallest fluences, where T = 0 and T = 1 differ most in the weight
  task automatic add_small_fluence();
    subband_t sb;
    int fluences[5];
    logic [HVF_T_W-1:0] arrivals[5];
    fluences = '{1, 2, 3, 255, 256};
    foreach (fluences[k]) begin
      for (int on = 2; on <= 3; on++) begin
        for (int mode = 0; mode < 2; mode++) begin
          arrivals = '{'0, HVF_T_W'(1), -HVF_T_W'(1), HVF_T_W'(fluences[k] * on), -HVF_T_W'(2)};
          foreach (arrivals[a]) begin
            sb   = timed_subband(on, mode[0], a);
            sb.f = HVF_F_W'(fluences[k]);
            sb.q = HVF_Q_W'($urandom_range(16, 1));
            sb.p = random_p(sb.q, mode[0]);
            sb.t = arrivals[a];
            stimulus.push_back(sb);
          end
        end
      end
    end
  endtask

  // S/N of 2^10 / ln 2, where the spectral weight reaches 2^20, tau within the window
  task automatic add_largest_snr();
    subband_t sb;
    int windows[4];
    int flank;
    real fluence;
    windows = '{2, 3, 16, HVF_WIN_MAX};
    foreach (windows[w]) begin
      for (int mode = 0; mode < 2; mode++) begin
        for (int k = 0; k < 8; k++) begin
          sb = timed_subband(windows[w], mode[0], k);
          sb.q = HVF_Q_W'(random_magnitude(24));
          sb.p = random_p(sb.q, mode[0]);
          flank = int'(sb.job[HVF_JOB_WIN_LSB+HVF_WENT_PRE_LSB+:HVF_WIN_W]) +
              int'(sb.job[HVF_JOB_WIN_LSB+HVF_WENT_POST_LSB+:HVF_WIN_W]);
          fluence = SNR_LARGEST * $sqrt(2.0 * wide_to_real(model_u(sb)) / real'(flank - 1));
          sb.f = HVF_F_W'(real_to_wide(fluence));
          sb.t = (k == 0) ? '0 : random_t(sb.f, windows[w]);
          stimulus.push_back(sb);
        end
      end
    end
  endtask

  // a job whose on-pulse width changes at every subband, so no two neighbours share W
  task automatic add_tail_job(input int subbands);
    subband_t sb;
    logic [HVF_JOB_W-1:0] job;
    int on;
    int tail_max;
    int tail;
    int previous;
    job = random_job();
    on = ($urandom % 4 == 0) ? 1 : $urandom_range(HVF_WIN_MAX - 1, 1);
    tail_max = HVF_WIN_MAX - on;
    job[HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W] = HVF_WIN_W'(on);
    job[HVF_JOB_WIN_LSB+HVF_WENT_TAIL_LSB+:HVF_WIN_W] = HVF_WIN_W'(tail_max);
    previous = -1;
    for (int i = 0; i < subbands; i++) begin
      do begin
        case ($urandom % 4)
          0: tail = 0;
          1: tail = 1;
          2: tail = tail_max;
          default: tail = $urandom_range(tail_max, 0);
        endcase
      end while (tail == previous);
      previous = tail;
      sb.tail = HVF_WIN_W'(tail);
      sb.f = HVF_F_W'(random_magnitude(HVF_F_W - 1));
      if ($urandom % 10 == 0) sb.f = -sb.f;
      sb.q = HVF_Q_W'(random_magnitude(HVF_Q_W));
      sb.p = random_p(sb.q, job[HVF_JOB_DMODE_LSB]);
      sb.t = random_t(sb.f, on + tail);
      sb.x = HVF_LF_W'($urandom);
      sb.count = HVF_SBCH_W'($urandom_range(HVF_SBCH_MAX, 1));
      sb.flags = '0;
      if ($urandom % 8 == 0) sb.flags = HVF_FLAGS_W'(1 << $urandom_range(5, 0));
      if (measured(sb) &&
          ((job[HVF_JOB_DMODE_LSB] == HVF_DELAY_LINEAR && on + tail <= 2) || $urandom % 5 == 0))
        sb.flags[HVF_FLAG_ARRIVAL] = 1'b1;
      sb.drop = HVF_DROP_NONE;
      sb.idx  = HVF_SB_W'(i);
      sb.last = (i == subbands - 1);
      sb.job  = job;
      stimulus.push_back(sb);
    end
  endtask

  // W = 1 next to W = 2 made by a tail of one, and W = 2 without a tail, in both modes
  task automatic add_tail_windows();
    subband_t sb;
    int tails[6];
    int ons[6];
    tails = '{0, 1, 0, 1, 0, 1};
    ons   = '{1, 1, 1, 1, 2, 1};
    for (int mode = 0; mode < 2; mode++) begin
      for (int round = 0; round < 8; round++) begin
        foreach (tails[k]) begin
          sb = timed_subband(ons[k], mode[0], k, tails[k]);
          sb.t = (round == 0) ? '0 : random_t(sb.f, ons[k] + tails[k]);
          stimulus.push_back(sb);
        end
      end
    end
  endtask

  task automatic measure_tail_stream();
    int moved;
    valid_percent = 100;
    ready_percent = 100;
    for (int i = 0; i < STREAM_CYCLES + 100; i += HVF_SB_MAX) add_tail_job(HVF_SB_MAX);
    repeat (50) @(posedge clk);
    moved = 0;
    repeat (STREAM_CYCLES) begin
      @(posedge clk);
      if (log_sb_valid && log_sb_ready) moved++;
    end
    while (stimulus.size() != 0) @(posedge clk);
    $display("FIGURE log_tail_throughput %0.3f", real'(moved) / STREAM_CYCLES);
    if (moved < STREAM_CYCLES * 99 / 100)
      fail($sformatf("%0d subbands with tails in %0d cycles", moved, STREAM_CYCLES));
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
    add_log_add();
    add_largest_snr();
    add_small_fluence();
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

    // per-subband widths from tails
    measure_tail_stream();
    drain();
    valid_percent = 100;
    add_tail_windows();
    while (stimulus.size() != 0) @(posedge clk);
    drain();
    valid_percent = 70;
    ready_percent = 60;
    for (int job = 0; job < 40; job++) add_tail_job(HVF_SB_MAX);
    while (stimulus.size() != 0) @(posedge clk);
    drain();

    if (negatives == 0 || weighted < SUBBANDS_PER_PHASE) fail("too few cases checked");
    if (mode_weighted[0] < SUBBANDS_PER_PHASE / 4 || mode_weighted[1] < SUBBANDS_PER_PHASE / 4)
      fail($sformatf("weights checked per mode %0d and %0d", mode_weighted[0], mode_weighted[1]));
    if (largest_u_seen == 0 || zero_p_seen == 0) fail("largest U or P = 0 not checked");
    if (u_checked < checked)
      fail($sformatf("U checked %0d times for %0d subbands", u_checked, checked));
    if (ut_checked < checked)
      fail($sformatf("U_T checked %0d times for %0d subbands", ut_checked, checked));
    if (timed_mode[0] < 500 || timed_mode[1] < 500 || timed_zero_t == 0 || timed_negative_t == 0 ||
        timed_window_two == 0 || timed_window_three == 0 || timed_window_max == 0 || window_one == 0 ||
        timed_a_larger < 20 || timed_equal < 20 || timed_b_larger < 20 || timed_largest_snr < 32 ||
        timed_arrival_flag == 0 || tau_saturated == 0)
      fail("too few arrival cases checked");
    if (tail_timed < 500 || tail_weighted < 500 || tail_window_two < 16)
      fail($sformatf("tails: %0d arrivals, %0d weights, %0d of W = 2", tail_timed, tail_weighted,
                     tail_window_two));
    $display("tails: %0d arrivals, %0d weights, %0d arrivals of W = 2 from a tail of one",
             tail_timed, tail_weighted, tail_window_two);
    $display(
        "arrivals %0d (nearest %0d, linear %0d), T = 0 %0d, T < 0 %0d, W = 2, 3, max %0d %0d %0d, W = 1 %0d",
        timed, timed_mode[0], timed_mode[1], timed_zero_t, timed_negative_t, timed_window_two,
        timed_window_three, timed_window_max, window_one);
    $display(
        "B/A below 2^-20 %0d, within 2 %0d, above 2^20 %0d, largest S/N %0d, tau saturated %0d",
        timed_a_larger, timed_equal, timed_b_larger, timed_largest_snr, tau_saturated);
    $display("FIGURE log_tau_worst_abs %0.4f", worst_tau_abs);
    $display("FIGURE log_tau_worst_rel %0.4f", worst_tau_rel);
    $display("FIGURE log_tau_worst_tolerance %0.4f", worst_tau_tol);
    $display("FIGURE log_tw_worst_rel %0.4f", worst_tw);
    $display("FIGURE log_terr_worst_rel %0.4f", worst_terr);
    $display("FIGURE log_terr_worst_tolerance %0.4f", worst_terr_tol);
    $display("checked %0d, weighted %0d (nearest %0d, linear %0d), negative %0d, U checked %0d",
             checked, weighted, mode_weighted[0], mode_weighted[1], negatives, u_checked);
    $display("FIGURE log_y_worst_error %0.4f", worst_y);
    $display("FIGURE log_w_worst_rel %0.4f", worst_w);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
