module tb_hvf_fit;

  `include "hvf_params.vh"
  `include "hvf_defs.vh"

  localparam int JOBS_PER_PHASE = 60;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int STREAM_JOBS = 20;
  // cycles between results for back-to-back jobs, per subband of the job
  localparam int CYCLES_PER_JOB_BASE = 320;
  localparam real INDEX_LIMIT = 0.005;
  localparam real ERROR_LIMIT = 0.02;
  localparam real AMP_LIMIT = 0.005;
  localparam real CURV_LIMIT = 0.01;
  localparam real CURV_REL_LIMIT = 0.01;
  localparam real CHI2_REL_LIMIT = 0.02;
  localparam real CHI2_LIMIT = 0.01;
  localparam real HALF_STEP = 1.0 / 131072.0;
  localparam real Y_SCALE = 1048576.0;
  localparam real LN2 = 0.6931471805599453;
  localparam real TWO_PI = 6.283185307179586;
  localparam real TAU_SCALE = 65536.0;
  localparam real REF_SCALE = 1048576.0;
  localparam real DM_OFFSET_REL_LIMIT = 0.02;
  localparam real DM_CHI2_MAX = 65535.99609375;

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
    logic [HVF_Y_W-1:0]      y;
    logic [HVF_WM_W-1:0]     wm;
    logic [HVF_WE_W-1:0]     we;
    logic [HVF_T_W-1:0]      t;
    logic [HVF_TAU_W-1:0]    tau;
    logic [HVF_WM_W-1:0]     twm;
    logic [HVF_WE_W-1:0]     twe;
    logic [HVF_RES_W-1:0]    terr;
    logic [HVF_WIN_W-1:0]    tail;
  } subband_t;

  typedef struct {
    logic [HVF_JOB_W-1:0]    job;
    int                      subbands;
    logic [HVF_FLAGS_W-1:0]  flags;
    logic [HVF_REASON_W-1:0] drop;
    int                      used;
    bit                      singular;
    bit                      borderline;
    bit                      bound_case;
    real                     det;
    real                     index;
    real                     err;
    real                     curv;
    real                     amp;
    real                     chi2;
    bit                      dm_on;
    int                      dm_used;
    bit                      dm_singular;
    bit                      dm_borderline;
    real                     dm_det;
    real                     dm;
    real                     dm_err;
    real                     arr;
    real                     arr_err;
    real                     dm_chi2;
    int                      pair;
    logic [HVF_REC_W-1:0]    words[HVF_VEC_SB_WORDS*HVF_SB_MAX];
  } result_t;

  logic                                     clk = 1'b0;
  logic                                     rst_n = 1'b0;
  logic                                     log_sb_valid = 1'b0;
  logic                                     log_sb_ready;
  subband_t                                 in_sb;
  logic     [               2*HVF_BP_W-1:0] cfg_bank_param = '0;
  logic     [ 2*HVF_SB_MAX*HVF_CONST_W-1:0] cfg_bank_ref = '0;
  logic                                     cfg_vector_en = 1'b0;
  logic                                     fit_res_valid;
  logic                                     fit_res_ready = 1'b0;
  logic     [                HVF_JOB_W-1:0] fit_res_job;
  logic     [                HVF_RES_W-1:0] fit_res_index;
  logic     [                HVF_RES_W-1:0] fit_res_err;
  logic     [                HVF_RES_W-1:0] fit_res_curv;
  logic     [                HVF_RES_W-1:0] fit_res_amp;
  logic     [                HVF_RES_W-1:0] fit_res_chi2;
  logic     [                          6:0] fit_res_count;
  logic     [              HVF_FLAGS_W-1:0] fit_res_flags;
  logic     [             HVF_REASON_W-1:0] fit_res_drop;
  logic                                     fit_res_vec;
  logic     [                HVF_RES_W-1:0] fit_res_dm;
  logic     [                HVF_RES_W-1:0] fit_res_dm_err;
  logic     [                HVF_RES_W-1:0] fit_res_arr;
  logic     [                HVF_RES_W-1:0] fit_res_arr_err;
  logic     [              HVF_DMCHI_W-1:0] fit_res_dm_chi2;
  logic     [                          6:0] fit_res_dm_count;
  logic                                     fit_res_dm_singular;
  logic                                     fit_vec_valid;
  logic                                     fit_vec_ready = 1'b0;
  logic     [                HVF_REC_W-1:0] fit_vec_data;
  logic                                     fit_vec_last;

  subband_t                                 stimulus              [$];
  result_t                                  expected              [$];
  result_t                                  vector_job;
  int                                       vector_words = 0;
  bit                                       vector_open = 1'b0;
  int                                       errors = 0;
  int                                       cycles = 0;
  int                                       results = 0;
  int                                       fitted = 0;
  int                                       singulars = 0;
  int                                       vectors = 0;
  int                                       vectors_by_mode       [2] = '{0, 0};
  int                                       p_high_checked = 0;
  int                                       valid_percent = 100;
  int                                       ready_percent = 100;
  real                                      worst_index = 0.0;
  real                                      worst_err = 0.0;
  real                                      worst_amp = 0.0;
  real                                      worst_curv = 0.0;
  real                                      worst_chi2 = 0.0;
  real                                      bound_index = -1.0;
  real                                      det_thresh            [2];
  real                                      ref_value             [2]                 [HVF_SB_MAX];
  // arrivals come from their own generator, so the spectral stimulus of a
  // seed stays that of the fit without them
  int                                       dm_seed = 7;
  bit                                       force_linear = 1'b0;
  bit                                       clean_jobs = 1'b0;
  int                                       force_bank = -1;
  int                                       dm_target = -1;
  real                                      dm_noise = 1.0;
  int                                       dm_chi2_held = 0;
  bit                                       arrival_enable = 1'b1;
  int                                       dm_fitted = 0;
  int                                       dm_singulars = 0;
  int                                       dm_nearest = 0;
  int                                       dm_used_seen          [4] = '{0, 0, 0, 0};
  int                                       dm_alone = 0;
  int                                       dm_det_below = 0;
  int                                       dm_det_above = 0;
  int                                       arrival_subbands = 0;
  int                                       dm_words_checked = 0;
  real                                      worst_dm = 0.0;
  real                                      worst_arr = 0.0;
  real                                      worst_dm_err = 0.0;
  real                                      worst_arr_err = 0.0;
  real                                      worst_dm_chi2 = 0.0;
  // tails: off in the cases above them, so their stimulus is that of the
  // fit without tails
  bit                                       tail_jobs = 1'b0;
  int                                       tail_dm_fitted = 0;
  int                                       tail_pairs = 0;
  logic     [5*HVF_RES_W+7+HVF_FLAGS_W-1:0] pair_spectral;

  always #5 clk = ~clk;

  hvf_fit dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .log_sb_valid       (log_sb_valid),
      .log_sb_ready       (log_sb_ready),
      .log_sb_y           (in_sb.y),
      .log_sb_wm          (in_sb.wm),
      .log_sb_we          (in_sb.we),
      .log_sb_f           (in_sb.f),
      .log_sb_q           (in_sb.q),
      .log_sb_p           (in_sb.p),
      .log_sb_t           (in_sb.t),
      .log_sb_tau         (in_sb.tau),
      .log_sb_twm         (in_sb.twm),
      .log_sb_twe         (in_sb.twe),
      .log_sb_terr        (in_sb.terr),
      .log_sb_tail        (in_sb.tail),
      .log_sb_x           (in_sb.x),
      .log_sb_count       (in_sb.count),
      .log_sb_flags       (in_sb.flags),
      .log_sb_drop        (in_sb.drop),
      .log_sb_idx         (in_sb.idx),
      .log_sb_last        (in_sb.last),
      .log_sb_job         (in_sb.job),
      .cfg_bank_param     (cfg_bank_param),
      .cfg_bank_ref       (cfg_bank_ref),
      .cfg_vector_en      (cfg_vector_en),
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
      .fit_vec_last       (fit_vec_last)
  );

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  function automatic real uniform(input real low, input real high);
    return low + (high - low) * (real'($urandom) / 4294967296.0);
  endfunction

  function automatic real gaussian();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
  endfunction

  function automatic real dm_uniform(input real low, input real high);
    return low + (high - low) * (real'($unsigned($random(dm_seed))) / 4294967296.0);
  endfunction

  function automatic real dm_gaussian();
    real u1;
    real u2;
    u1 = (real'($unsigned($random(dm_seed))) + 1.0) / 4294967297.0;
    u2 = real'($unsigned($random(dm_seed))) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
  endfunction

  function automatic real log2_real(input real value);
    return $ln(value) / LN2;
  endfunction

  function automatic real wide_real(input logic [127:0] value);
    real result;
    result = 0.0;
    for (int chunk = 3; chunk >= 0; chunk--)
    result = result * 4294967296.0 + real'(value[32*chunk+:32]);
    return result;
  endfunction

  function automatic logic [127:0] real_wide(input real value);
    logic [127:0] result;
    real rest;
    rest = value;
    for (int chunk = 3; chunk >= 0; chunk--) begin
      real unit;
      real digit;
      unit  = $pow(2.0, 32.0 * chunk);
      digit = $floor(rest / unit);
      if (digit > 4294967295.0) digit = 4294967295.0;
      result[32*chunk+:32] = 32'($rtoi(digit / 65536.0)) << 16 |
          32'($rtoi(digit - 65536.0 * $floor(digit / 65536.0)));
      rest = rest - digit * unit;
    end
    return result;
  endfunction

  // weighted least squares by modified Gram-Schmidt on sqrt(w) [1 x x^2]
  task automatic reference_fit(input int count, input real xs[HVF_SB_MAX],
                               input real ys[HVF_SB_MAX], input real ws[HVF_SB_MAX],
                               input int terms, output real coef[3], output real var_index,
                               output real chi2);
    real a[HVF_SB_MAX][3];
    real r[3][3];
    real qy[3];
    real rinv[3][3];
    real fit;
    for (int i = 0; i < count; i++) begin
      real s;
      s = $sqrt(ws[i]);
      a[i][0] = s;
      a[i][1] = s * xs[i];
      a[i][2] = s * xs[i] * xs[i];
    end
    for (int j = 0; j < 3; j++) for (int k = 0; k < 3; k++) r[j][k] = 0.0;
    for (int j = 0; j < terms; j++) begin
      real norm;
      for (int k = 0; k < j; k++) begin
        real dot;
        dot = 0.0;
        for (int i = 0; i < count; i++) dot += a[i][k] * a[i][j];
        r[k][j] = dot;
        for (int i = 0; i < count; i++) a[i][j] -= dot * a[i][k];
      end
      norm = 0.0;
      for (int i = 0; i < count; i++) norm += a[i][j] * a[i][j];
      norm = $sqrt(norm);
      r[j][j] = norm;
      for (int i = 0; i < count; i++) a[i][j] /= norm;
    end
    for (int j = 0; j < terms; j++) begin
      qy[j] = 0.0;
      for (int i = 0; i < count; i++) qy[j] += a[i][j] * $sqrt(ws[i]) * ys[i];
    end
    for (int j = 0; j < 3; j++) coef[j] = 0.0;
    for (int j = terms - 1; j >= 0; j--) begin
      real sum;
      sum = qy[j];
      for (int k = j + 1; k < terms; k++) sum -= r[j][k] * coef[k];
      coef[j] = sum / r[j][j];
    end
    // covariance (R^T R)^-1 = R^-1 R^-T
    for (int j = 0; j < 3; j++) for (int k = 0; k < 3; k++) rinv[j][k] = 0.0;
    for (int j = terms - 1; j >= 0; j--) begin
      rinv[j][j] = 1.0 / r[j][j];
      for (int k = j + 1; k < terms; k++) begin
        real sum;
        sum = 0.0;
        for (int m = j + 1; m <= k; m++) sum += r[j][m] * rinv[m][k];
        rinv[j][k] = -sum / r[j][j];
      end
    end
    var_index = 0.0;
    for (int k = 1; k < terms; k++) var_index += rinv[1][k] * rinv[1][k];
    chi2 = 0.0;
    for (int i = 0; i < count; i++) begin
      fit = coef[0] + coef[1] * xs[i] + coef[2] * xs[i] * xs[i];
      chi2 += ws[i] * (ys[i] - fit) * (ys[i] - fit);
    end
  endtask

  // one random job; kind 0 ordinary, 1 too few subbands, 2 equal x, 3 steep
  // P is 0 in nearest mode and at most 2^14 Q in linear mode, with both ends taken
  function automatic logic [HVF_P_W-1:0] random_p(input logic [HVF_Q_W-1:0] q, input logic mode);
    logic [HVF_P_W-1:0] limit;
    logic [HVF_P_W-1:0] value;
    limit = HVF_P_W'(q) << 14;
    if (mode == HVF_DELAY_NEAREST) return '0;
    case ($urandom % 6)
      0: return '0;
      1: return limit;
      2: return {HVF_P_W{1'b1}};
      default: begin
        for (int i = 0; i < HVF_P_W; i += 32) value[i+:32] = $urandom;
        return value;
      end
    endcase
  endfunction

  // the vector words of a subband, written from the record format
  task automatic vector_words_of(input subband_t sb, inout result_t res, input int i);
    logic [127:0] q;
    logic [127:0] p;
    logic [127:0] t;
    q = 128'(sb.q);
    p = 128'(sb.p);
    t = 128'($signed(sb.t));
    res.words[HVF_VEC_SB_WORDS*i] = HVF_REC_W'($signed(sb.f));
    res.words[HVF_VEC_SB_WORDS*i+1] = q[63:0];
    res.words[HVF_VEC_SB_WORDS*i+2] = {q[79:64], sb.flags, 13'd0, sb.count, sb.x};
    res.words[HVF_VEC_SB_WORDS*i+3] = p[63:0];
    res.words[HVF_VEC_SB_WORDS*i+4] = {t[79:64], 18'd0, p[93:64]};
    res.words[HVF_VEC_SB_WORDS*i+5] = t[63:0];
    res.words[HVF_VEC_SB_WORDS*i+6] = {sb.tau, sb.terr};
  endtask

  task automatic add_job(input int subbands, input int kind);
    subband_t sb[HVF_SB_MAX];
    result_t res;
    logic [HVF_JOB_W-1:0] job;
    real xs[HVF_SB_MAX];
    real ys[HVF_SB_MAX];
    real ws[HVF_SB_MAX];
    real coef[3];
    real var_index;
    real chi2;
    real index;
    real curv;
    real amp;
    real x0;
    real span;
    real top;
    real peak;
    real moment[5];
    real mean;
    real det;
    int bank;
    int mode;
    int on;
    int pre;
    int post;
    int flank;
    int width;
    int used;
    int drop_from;
    int tail;

    for (int i = 0; i < HVF_JOB_W; i += 32) job[i+:32] = $urandom;
    if (force_linear) job[HVF_JOB_DMODE_LSB] = 1'b1;
    bank = $urandom_range(1, 0);
    if (force_bank >= 0) bank = force_bank;
    job[HVF_JOB_BANK_LSB] = bank[0];
    mode = int'(cfg_bank_param[bank*HVF_BP_W+HVF_BP_MODE_LSB]);
    on = $urandom_range(HVF_WIN_MAX, 1);
    pre = $urandom_range(HVF_WIN_MAX, 1);
    post = $urandom_range(HVF_WIN_MAX, 1);
    flank = pre + post;
    width = 32 * $urandom_range(32, 1);
    index = (kind == 3) ? (($urandom % 2) ? 10.0 : -10.0) : uniform(-10.0, 10.0);
    curv = mode ? uniform(-4.0, 4.0) : 0.0;
    amp = uniform(-3.0, 3.0);
    x0 = uniform(-0.6, 0.6);
    span = uniform(0.15, 1.4);
    drop_from = ($urandom % 8 == 0) ? $urandom_range(subbands - 1, 0) : subbands;
    tail = 0;
    if (tail_jobs) begin
      on   = $urandom_range(HVF_WIN_MAX / 2, 2);
      tail = $urandom_range(HVF_WIN_MAX - on, 1);
    end
    job[HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W] = HVF_WIN_W'(on);
    job[HVF_JOB_WIN_LSB+HVF_WENT_TAIL_LSB+:HVF_WIN_W] = HVF_WIN_W'(tail);

    // keep F and Q inside their widths
    top = (HVF_Q_W - 6) / 2;
    if (top > HVF_F_W - 8) top = HVF_F_W - 8;
    peak = -1.0e9;
    for (int i = 0; i < subbands; i++) begin
      real x;
      x = x0 + span * ((i + 0.5) / subbands - 0.5);
      if (kind == 2) x = x0;
      xs[i] = x;
      x = amp + index * x + curv * x * x + log2_real(real'(flank)) + log2_real(real'(width));
      if (x > peak) peak = x;
    end
    if (peak > top) amp -= peak - top;

    res.job = job;
    res.subbands = subbands;
    res.flags = '0;
    res.drop = HVF_DROP_NONE;
    res.pair = 0;
    used = 0;
    for (int i = 0; i < subbands; i++) begin
      real model;
      real sigma;
      real snr;
      real f;
      real q;
      real y;
      real w;
      int n;
      int x_code;
      int e;
      real m;
      logic [127:0] wide;

      n = $urandom_range(width, width / 2 + 1);
      x_code = $rtoi($floor(xs[i] * 16384.0 + 0.5));
      sb[i].x = HVF_LF_W'(x_code);
      sb[i].count = HVF_SBCH_W'(n);
      sb[i].flags = '0;
      model = $pow(2.0, amp + index * xs[i] + curv * xs[i] * xs[i]) * flank * n;
      snr = $pow(10.0, uniform(0.2, 3.0));
      sigma = model / snr;
      f = $floor(model + sigma * gaussian() + 0.5);
      q = $floor(sigma * sigma * (flank - 1) / (on * (flank + on)) + 0.5);
      if (q < 1.0) q = 1.0;
      wide = real_wide(f < 0.0 ? -f : f);
      sb[i].f = HVF_F_W'(wide);
      if (f < 0.0) sb[i].f = -sb[i].f;
      sb[i].q = HVF_Q_W'(real_wide(q));
      if ($urandom % 12 == 0) begin
        sb[i].flags[HVF_FLAG_MASKED] = 1'b1;
        sb[i].count = '0;
        sb[i].x = '0;
      end
      if ($urandom % 16 == 0) sb[i].flags[$urandom_range(2, 0)] = 1'b1;
      if (kind == 1 && i >= mode + 1) sb[i].flags[HVF_FLAG_GAP] = 1'b1;
      if (clean_jobs) begin
        sb[i].flags = '0;
        sb[i].count = HVF_SBCH_W'(n);
        sb[i].x = HVF_LF_W'(x_code);
      end
      if (f <= 0.0) sb[i].flags[HVF_FLAG_NEG] = 1'b1;
      sb[i].y  = '0;
      sb[i].wm = '0;
      sb[i].we = '0;
      if (sb[i].flags == 0) begin
        // exact y and w, and the rounded values the log unit would give
        f = wide_real(128'(sb[i].f));
        q = wide_real(128'(sb[i].q));
        y = log2_real(f) - log2_real(real'(flank)) - log2_real(real'(n));
        w = (f * LN2) * (f * LN2) * (flank - 1) / (on * (flank + on) * q);
        sb[i].y = HVF_Y_W'($rtoi($floor(y * Y_SCALE + 0.5)));
        e = $rtoi($floor(log2_real(w)));
        m = $floor(w / $pow(2.0, e - 17) + 0.5);
        if (m >= 262144.0) begin
          m = 131072.0;
          e++;
        end
        if (m < 131072.0) begin
          m = m * 2.0;
          e--;
        end
        sb[i].wm = HVF_WM_W'($rtoi(m));
        sb[i].we = HVF_WE_W'(e);
        xs[used] = real'(x_code) / 16384.0;
        ys[used] = y;
        ws[used] = w;
        // +quantized fits the rounded values the unit receives, to separate
        // its own arithmetic from the rounding of y and w at its input
        if ($test$plusargs("quantized")) begin
          ys[used] = real'($signed(sb[i].y)) / Y_SCALE;
          ws[used] = m * $pow(2.0, e - 17);
        end
        used++;
      end
      // odd tails up to the job's, so the half row counts
      sb[i].tail = '0;
      if (tail > 0) sb[i].tail = HVF_WIN_W'(2 * $urandom_range((tail - 1) / 2, 0) + 1);
      sb[i].drop = (i >= drop_from) ? HVF_DROP_GENERATION : HVF_DROP_NONE;
      sb[i].idx  = HVF_SB_W'(i);
      sb[i].last = (i == subbands - 1);
      sb[i].job  = job;
      res.flags |= sb[i].flags;
      if (i >= drop_from) res.drop = HVF_DROP_GENERATION;
      sb[i].p = random_p(sb[i].q, job[HVF_JOB_DMODE_LSB]);
    end

    // singular rule on the normalized central moments
    res.used = used;
    res.singular = (used < 2 + mode);
    res.borderline = 1'b0;
    res.bound_case = 1'b0;
    if (!res.singular) begin
      real total;
      total = 0.0;
      mean  = 0.0;
      for (int i = 0; i < used; i++) begin
        total += ws[i];
        mean += ws[i] * xs[i];
      end
      mean /= total;
      for (int k = 0; k < 5; k++) moment[k] = 0.0;
      for (int i = 0; i < used; i++) begin
        for (int k = 0; k < 5; k++) moment[k] += ws[i] * $pow(xs[i] - mean, k) / total;
      end
      det = mode ? moment[2] * moment[4] - moment[3] * moment[3] - $pow(moment[2], 3) : moment[2];
      // equal abscissae are singular; near the threshold, or where double
      // precision cannot tell, either outcome is accepted
      res.singular = (kind == 2) || (det < det_thresh[bank]) || (det <= 0.0);
      res.det = det;
      res.borderline = (kind != 2) &&
          ((det > 0.9 * det_thresh[bank] && det < 1.1 * det_thresh[bank]) || det < 1.0e-12);
    end
    if (res.singular) res.flags[HVF_FLAG_SINGULAR] = 1'b1;
    if (!res.singular && !res.borderline) begin
      reference_fit(used, xs, ys, ws, 2 + mode, coef, var_index, chi2);
      res.amp   = coef[0];
      res.index = coef[1];
      res.curv  = coef[2];
      res.err   = $sqrt(var_index);
      res.chi2  = chi2;
    end
    add_arrivals(sb, subbands, on, res);
    expected.push_back(res);
  endtask

  // Arrivals on a line tau' = a + b r over the bank's delay constants, with
  // errors from 0.003 to 0.5 rows, quantized as the log unit gives them. The
  // log unit measures tau = tau' - X / 2 from the middle of the subband's own
  // window of on + X rows. A measured subband whose arrival leaves that
  // window is flagged ARRIVAL, and so is one in twelve of the others, as the
  // edge margin would.
  task automatic add_arrivals(inout subband_t sb[HVF_SB_MAX], input int subbands, input int on,
                              inout result_t res);
    real offset;
    real slope;
    real top;
    int  bank;
    bit  linear;
    int  kept;
    int  width;

    bank = int'(res.job[HVF_JOB_BANK_LSB]);
    linear = res.job[HVF_JOB_DMODE_LSB];
    top = 1.0e-3;
    for (int i = 0; i < subbands; i++) if (ref_value[bank][i] > top) top = ref_value[bank][i];
    slope  = dm_uniform(-1.0, 1.0) * on / (4.0 * top);
    offset = dm_uniform(-0.25, 0.25) * on;

    kept   = 0;
    for (int i = 0; i < subbands; i++) begin
      logic [127:0] wide;
      for (int k = 0; k < 128; k += 32) wide[k+:32] = $random(dm_seed);
      sb[i].t = HVF_T_W'(wide);
      sb[i].tau = '0;
      sb[i].twm = '0;
      sb[i].twe = '0;
      sb[i].terr = '0;
      if (sb[i].flags != 0) continue;
      width = on + int'(sb[i].tail);
      if (arrival_enable && (width == 1 || (linear && width <= 2)))
        sb[i].flags[HVF_FLAG_ARRIVAL] = 1'b1;
      if (width >= 2) begin
        real err;
        real w;
        real tau;
        real m;
        real code;
        int  e;
        err = $pow(10.0, dm_uniform(-2.5, -0.3));
        w   = 1.0 / (err * err);
        e   = $rtoi($floor(log2_real(w)));
        m   = $floor(w / $pow(2.0, e - 17) + 0.5);
        if (m >= 262144.0) begin
          m = 131072.0;
          e++;
        end
        if (m < 131072.0) begin
          m = m * 2.0;
          e--;
        end
        w = m * $pow(2.0, e - 17);
        tau = offset + slope * ref_value[bank][i] + dm_noise * err * dm_gaussian();
        tau = tau - real'(sb[i].tail) / 2.0;
        code = $floor(tau * TAU_SCALE + 0.5);
        sb[i].tau = HVF_TAU_W'($rtoi(code));
        sb[i].twm = HVF_WM_W'($rtoi(m));
        sb[i].twe = HVF_WE_W'(e);
        sb[i].terr = HVF_RES_W'($rtoi($floor(TAU_SCALE / $sqrt(w) + 0.5)));
        if (arrival_enable) begin
          if (code / TAU_SCALE > width / 2.0 || code / TAU_SCALE < -width / 2.0) begin
            sb[i].flags[HVF_FLAG_ARRIVAL] = 1'b1;
          end
          if (dm_target < 0 && dm_uniform(0.0, 1.0) < 1.0 / 12.0) begin
            sb[i].flags[HVF_FLAG_ARRIVAL] = 1'b1;
          end
          if (dm_target >= 0 && sb[i].flags == 0) begin
            if (kept >= dm_target) sb[i].flags[HVF_FLAG_ARRIVAL] = 1'b1;
            else kept++;
          end
        end
      end
    end

    for (int i = 0; i < subbands; i++) if (sb[i].flags[HVF_FLAG_ARRIVAL]) arrival_subbands++;
    dm_expect(sb, subbands, on, res);
    for (int i = 0; i < subbands; i++) begin
      res.flags |= sb[i].flags;
      vector_words_of(sb[i], res, i);
      stimulus.push_back(sb[i]);
    end
  endtask

  // float64 fit of tau' = tau + X / 2 over the unflagged subbands, moments
  // about the weighted mean of r
  task automatic dm_expect(input subband_t sb[HVF_SB_MAX], input int subbands, input int on,
                           inout result_t res);
    real rs[HVF_SB_MAX];
    real ts[HVF_SB_MAX];
    real ws[HVF_SB_MAX];
    real half;
    int bank;
    bit linear;
    int used;

    bank = int'(res.job[HVF_JOB_BANK_LSB]);
    linear = res.job[HVF_JOB_DMODE_LSB];
    half = on / 2.0;
    res.dm_on = linear;
    res.dm_singular = 1'b0;
    res.dm_borderline = 1'b0;
    res.dm_det = 0.0;
    used = 0;
    for (int i = 0; i < subbands; i++) begin
      if (linear && sb[i].flags == 0) begin
        rs[used] = ref_value[bank][i];
        ts[used] = real'($signed(sb[i].tau)) / TAU_SCALE + real'(sb[i].tail) / 2.0;
        ws[used] = real'(sb[i].twm) * $pow(2.0, real'($signed(sb[i].twe)) - 17.0);
        used++;
      end
    end
    res.dm_used = used;
    if (linear && used < 2) res.dm_singular = 1'b1;
    if (linear && used >= 2) begin
      real total;
      real mean_r;
      real mean_t;
      real srr;
      real srt;
      real thresh;
      total  = 0.0;
      mean_r = 0.0;
      mean_t = 0.0;
      for (int i = 0; i < used; i++) begin
        total += ws[i];
        mean_r += ws[i] * rs[i];
        mean_t += ws[i] * ts[i];
      end
      mean_r /= total;
      mean_t /= total;
      srr = 0.0;
      srt = 0.0;
      for (int i = 0; i < used; i++) begin
        srr += ws[i] * (rs[i] - mean_r) * (rs[i] - mean_r);
        srt += ws[i] * (rs[i] - mean_r) * (ts[i] - mean_t);
      end
      thresh = det_thresh[bank];
      res.dm_det = srr / total;
      res.dm_singular = (res.dm_det < thresh) || (res.dm_det <= 0.0);
      res.dm_borderline = (res.dm_det > 0.9 * thresh && res.dm_det < 1.1 * thresh) ||
          res.dm_det < 1.0e-12;
      if (!res.dm_singular) begin
        real a;
        real b;
        b = srt / srr;
        a = mean_t - b * mean_r;
        res.dm = b;
        res.dm_err = $sqrt(1.0 / srr);
        res.arr = half + a;
        res.arr_err = $sqrt(1.0 / total + mean_r * mean_r / srr);
        res.dm_chi2 = 0.0;
        for (int i = 0; i < used; i++) begin
          res.dm_chi2 += ws[i] * (ts[i] - a - b * rs[i]) * (ts[i] - a - b * rs[i]);
        end
      end
    end
  endtask

  // A job with tails followed by the same job with every tail 0. The
  // spectral results of the two must match bit for bit.
  task automatic add_tail_pair(input int subbands);
    subband_t sb[HVF_SB_MAX];
    result_t res;
    int first;
    int on;

    tail_jobs = 1'b1;
    add_job(subbands, 0);
    first = stimulus.size() - subbands;
    for (int i = 0; i < subbands; i++) begin
      sb[i] = stimulus[first+i];
      sb[i].tail = '0;
    end
    for (int i = 0; i < subbands; i++) stimulus.push_back(sb[i]);
    expected[expected.size()-1].pair = 1;
    res = expected[expected.size()-1];
    res.pair = 2;
    on = int'(res.job[HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W]);
    dm_expect(sb, subbands, on, res);
    expected.push_back(res);
  endtask

  // delay constants of both banks, base + spread * u with u uniform in [0, 1)
  task automatic set_refs(input real base, input real spread);
    for (int bank = 0; bank < 2; bank++) begin
      for (int j = 0; j < HVF_SB_MAX; j++) begin
        real code;
        code = $floor((base + spread * dm_uniform(0.0, 1.0)) * REF_SCALE + 0.5);
        if (code > 16777215.0) code = 16777215.0;
        cfg_bank_ref[(bank*HVF_SB_MAX+j)*HVF_CONST_W+:HVF_CONST_W] = HVF_CONST_W'($rtoi(code));
        ref_value[bank][j] = code / REF_SCALE;
      end
    end
  endtask

  // Worst accepted case of the index against y errors: a running power law
  // on a 1.2 to 1.5 GHz table referenced to 2 GHz, S/N 5 in the weakest
  // subband and equal noise in all, so the weights follow the spectrum. Each
  // y is moved by the largest error the log unit may give (log2 F and log2 n
  // within 2^-19 each) towards the side that moves the index.
  task automatic add_bound_job();
    localparam real X_CENTRE = -0.576;
    localparam real X_SPAN = 0.322;
    localparam real INDEX = -10.0;
    localparam real CURVATURE = 20.0;
    localparam real Y_ERROR = 2.0 / 524288.0;
    localparam int ON = 4;
    localparam int FLANK = 16;
    localparam int CHANNELS = 32;
    subband_t sb[HVF_SB_MAX];
    result_t res;
    logic [HVF_JOB_W-1:0] job;
    real xs[HVF_SB_MAX];
    real ys[HVF_SB_MAX];
    real ws[HVF_SB_MAX];
    real unit[HVF_SB_MAX];
    real slope[HVF_SB_MAX];
    real coef[3];
    real var_index;
    real chi2;
    real top;
    real peak;
    real level;
    real sigma;
    real moment[5];
    real total;
    real mean;
    int subbands;

    subbands = (HVF_SB_MAX < 32) ? HVF_SB_MAX : 32;
    for (int i = 0; i < HVF_JOB_W; i += 32) job[i+:32] = $urandom;
    job[HVF_JOB_BANK_LSB] = 1'b1;
    job[HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W] = HVF_WIN_W'(ON);
    job[HVF_JOB_WIN_LSB+HVF_WENT_PRE_LSB+:HVF_WIN_W] = HVF_WIN_W'(FLANK / 2);
    job[HVF_JOB_WIN_LSB+HVF_WENT_POST_LSB+:HVF_WIN_W] = HVF_WIN_W'(FLANK / 2);
    job[HVF_JOB_WIN_LSB+HVF_WENT_TAIL_LSB+:HVF_WIN_W] = '0;
    if (cfg_bank_param[HVF_BP_W+HVF_BP_MODE_LSB] !== 1'b1)
      fail("bank 1 is not in running power law mode");

    // abscissae and the level that keeps F and Q inside their widths
    top = (HVF_Q_W - 6) / 2;
    if (top > HVF_F_W - 8) top = HVF_F_W - 8;
    peak = -1.0e9;
    for (int i = 0; i < subbands; i++) begin
      real x;
      x = X_CENTRE + X_SPAN * ((i + 0.5) / subbands - 0.5);
      xs[i] = real'($rtoi($floor(x * 16384.0 + 0.5))) / 16384.0;
      x = INDEX * xs[i] + CURVATURE * xs[i] * xs[i];
      if (x > peak) peak = x;
    end
    level = top - peak - log2_real(real'(FLANK * CHANNELS));
    sigma = 1.0e300;
    for (int i = 0; i < subbands; i++) begin
      real f;
      f = $pow(2.0, level + INDEX * xs[i] + CURVATURE * xs[i] * xs[i]) * FLANK * CHANNELS;
      if (f / 5.0 < sigma) sigma = f / 5.0;
    end

    for (int i = 0; i < subbands; i++) begin
      real f;
      real q;
      f = $floor(
          $pow(2.0, level + INDEX * xs[i] + CURVATURE * xs[i] * xs[i]) * FLANK * CHANNELS + 0.5);
      q = $floor(sigma * sigma * (FLANK - 1) / (ON * (FLANK + ON)) + 0.5);
      sb[i].f = HVF_F_W'(real_wide(f));
      sb[i].q = HVF_Q_W'(real_wide(q));
      f = wide_real(128'(sb[i].f));
      q = wide_real(128'(sb[i].q));
      ys[i] = log2_real(f) - log2_real(real'(FLANK)) - log2_real(real'(CHANNELS));
      ws[i] = (f * LN2) * (f * LN2) * (FLANK - 1) / (ON * (FLANK + ON) * q);
    end

    // index coefficient of every y, from fits of unit vectors
    for (int i = 0; i < subbands; i++) begin
      for (int k = 0; k < subbands; k++) unit[k] = (k == i) ? 1.0 : 0.0;
      reference_fit(subbands, xs, unit, ws, 3, coef, var_index, chi2);
      slope[i] = coef[1];
    end

    res.job = job;
    res.subbands = subbands;
    res.flags = '0;
    res.drop = HVF_DROP_NONE;
    res.used = subbands;
    res.pair = 0;
    res.singular = 1'b0;
    res.borderline = 1'b0;
    res.bound_case = 1'b1;
    for (int i = 0; i < subbands; i++) begin
      real y;
      int  e;
      real m;
      y = ys[i] + ((slope[i] < 0.0) ? -1.0 : 1.0) * (Y_ERROR - 0.5 / Y_SCALE);
      sb[i].y = HVF_Y_W'($rtoi($floor(y * Y_SCALE + 0.5)));
      e = $rtoi($floor(log2_real(ws[i])));
      m = $floor(ws[i] / $pow(2.0, e - 17) + 0.5);
      if (m >= 262144.0) begin
        m = 131072.0;
        e++;
      end
      sb[i].wm = HVF_WM_W'($rtoi(m));
      sb[i].we = HVF_WE_W'(e);
      sb[i].x = HVF_LF_W'($rtoi(xs[i] * 16384.0));
      sb[i].count = HVF_SBCH_W'(CHANNELS);
      sb[i].flags = '0;
      sb[i].drop = HVF_DROP_NONE;
      sb[i].idx = HVF_SB_W'(i);
      sb[i].last = (i == subbands - 1);
      sb[i].job = job;
      sb[i].tail = '0;
      sb[i].p = random_p(sb[i].q, job[HVF_JOB_DMODE_LSB]);
    end

    // the case must be well clear of the singular rule
    total = 0.0;
    mean  = 0.0;
    for (int i = 0; i < subbands; i++) begin
      total += ws[i];
      mean += ws[i] * xs[i];
    end
    mean /= total;
    for (int k = 0; k < 5; k++) moment[k] = 0.0;
    for (int i = 0; i < subbands; i++) begin
      for (int k = 0; k < 5; k++) moment[k] += ws[i] * $pow(xs[i] - mean, k) / total;
    end
    res.det = moment[2] * moment[4] - moment[3] * moment[3] - $pow(moment[2], 3);
    if (res.det < 1.0e-12 || res.det < 1.1 * det_thresh[1])
      fail($sformatf("bound case is near singular, normalized determinant %e", res.det));

    reference_fit(subbands, xs, ys, ws, 3, coef, var_index, chi2);
    res.amp   = coef[0];
    res.index = coef[1];
    res.curv  = coef[2];
    res.err   = $sqrt(var_index);
    res.chi2  = chi2;
    add_arrivals(sb, subbands, ON, res);
    expected.push_back(res);
  endtask

  // source holds its subband until taken, and drops it in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      log_sb_valid <= 1'b0;
    end else if (!log_sb_valid || log_sb_ready) begin
      if (stimulus.size() != 0 && ($urandom % 100) < valid_percent) begin
        log_sb_valid <= 1'b1;
        in_sb <= stimulus.pop_front();
      end else begin
        log_sb_valid <= 1'b0;
      end
    end
    fit_res_ready <= ($urandom % 100) < ready_percent;
    fit_vec_ready <= ($urandom % 100) < ready_percent;
  end

  function automatic real fixed_real(input logic [HVF_RES_W-1:0] value, input int frac);
    return real'($signed(value)) / $pow(2.0, frac);
  endfunction

  task automatic compare(input string name, input real got, input real want, input real limit,
                         inout real worst);
    real diff;
    diff = got - want;
    if (diff < 0.0) diff = -diff;
    if (diff > worst) worst = diff;
    if (diff > limit) fail($sformatf("%s %f, expected %f", name, got, want));
  endtask

  // an offset is compared in units of its float64 error, beyond half a step
  task automatic compare_scaled(input string name, input real got, input real want,
                                input real scale, inout real worst);
    real rel;
    rel = got - want;
    if (rel < 0.0) rel = -rel;
    rel = (rel > HALF_STEP) ? (rel - HALF_STEP) / scale : 0.0;
    if (rel > worst) worst = rel;
    if (rel > DM_OFFSET_REL_LIMIT) begin
      fail($sformatf("%s %f, expected %f with error %f", name, got, want, scale));
    end
  endtask

  task automatic check_dm(input result_t res);
    real rel;
    real want;
    bit  zero;
    if (fit_res_dm_count !== 7'(res.dm_used)) begin
      fail($sformatf("DM count %0d, expected %0d", fit_res_dm_count, res.dm_used));
    end
    zero = (fit_res_dm === '0) && (fit_res_dm_err === '0) && (fit_res_arr === '0) &&
        (fit_res_arr_err === '0) && (fit_res_dm_chi2 === '0);
    if (!res.dm_on) begin
      dm_nearest++;
      if (fit_res_dm_singular !== 1'b0 || !zero) fail("DM fields set in nearest mode");
      return;
    end
    if (res.dm_used == res.subbands) dm_used_seen[3]++;
    else if (res.dm_used <= 2) dm_used_seen[res.dm_used]++;
    if (res.dm_borderline) begin
      if (fit_res_dm_singular === 1'b1 && !zero) fail("DM_SINGULAR result with values");
      return;
    end
    if (fit_res_dm_singular !== res.dm_singular) begin
      fail($sformatf(
           "DM_SINGULAR %b, expected %b (normalized determinant %e, %0d used)",
           fit_res_dm_singular,
           res.dm_singular,
           res.dm_det,
           res.dm_used
           ));
      return;
    end
    if (res.dm_singular) begin
      dm_singulars++;
      if (res.dm_used >= 2 && res.dm_det > 0.0 && res.dm_det > det_thresh[res.job[HVF_JOB_BANK_LSB]] / 3.0)
        dm_det_below++;
      if (!zero) fail("DM_SINGULAR result with values");
      return;
    end
    dm_fitted++;
    if (res.pair != 2 && res.job[HVF_JOB_WIN_LSB+HVF_WENT_TAIL_LSB+:HVF_WIN_W] != 0)
      tail_dm_fitted++;
    if (res.dm_det < 3.0 * det_thresh[res.job[HVF_JOB_BANK_LSB]]) dm_det_above++;
    if (res.singular) dm_alone++;
    compare_scaled("DM offset", fixed_real(fit_res_dm, HVF_RES_FRAC), res.dm, res.dm_err, worst_dm);
    compare_scaled("arrival offset", fixed_real(fit_res_arr, HVF_RES_FRAC), res.arr, res.arr_err,
                   worst_arr);
    compare_scaled("DM offset error", real'(fit_res_dm_err) / 65536.0, res.dm_err, res.dm_err,
                   worst_dm_err);
    compare_scaled("arrival offset error", real'(fit_res_arr_err) / 65536.0, res.arr_err,
                   res.arr_err, worst_arr_err);
    want = res.dm_chi2;
    if (want > DM_CHI2_MAX) begin
      want = DM_CHI2_MAX;
      dm_chi2_held++;
    end
    rel = real'(fit_res_dm_chi2) / 256.0 - want;
    if (rel < 0.0) rel = -rel;
    if (rel > CHI2_LIMIT) rel = (rel - CHI2_LIMIT) / want;
    else rel = 0.0;
    if (rel > worst_dm_chi2) worst_dm_chi2 = rel;
    if (rel > CHI2_REL_LIMIT) begin
      fail($sformatf("DM chi-square %f, expected %f", real'(fit_res_dm_chi2) / 256.0, want));
    end
  endtask

  task automatic check_result(input result_t res);
    real got_err;
    real rel;
    results++;
    if (fit_res_job !== res.job) fail("job descriptor changed");
    if (fit_res_drop !== res.drop)
      fail($sformatf("drop %0d, expected %0d", fit_res_drop, res.drop));
    if (fit_res_count !== 7'(res.used))
      fail($sformatf("count %0d, expected %0d", fit_res_count, res.used));
    if (fit_res_vec !== cfg_vector_en) fail("vector flag differs from the enable");
    if (res.pair == 1) begin
      pair_spectral = {
        fit_res_index,
        fit_res_err,
        fit_res_curv,
        fit_res_amp,
        fit_res_chi2,
        fit_res_count,
        fit_res_flags
      };
    end
    if (res.pair == 2) begin
      tail_pairs++;
      if ({fit_res_index, fit_res_err, fit_res_curv, fit_res_amp, fit_res_chi2, fit_res_count,
           fit_res_flags} !== pair_spectral) begin
        fail("spectral result changed with the tails");
      end
    end
    check_dm(res);
    if (res.borderline) begin
      if ((fit_res_flags & ~(1 << HVF_FLAG_SINGULAR)) !== (res.flags & ~(1 << HVF_FLAG_SINGULAR))) begin
        fail($sformatf("flags %b, expected %b", fit_res_flags, res.flags));
      end
      return;
    end
    if (fit_res_flags !== res.flags) begin
      fail($sformatf(
           "flags %b, expected %b (normalized determinant %e, %0d used)",
           fit_res_flags,
           res.flags,
           res.det,
           res.used
           ));
    end
    if (res.singular) begin
      singulars++;
      if (fit_res_index !== '0 || fit_res_err !== '0 || fit_res_curv !== '0 || fit_res_amp !== '0 ||
          fit_res_chi2 !== '0) begin
        fail("singular result not zero");
      end
      return;
    end
    fitted++;
    compare("index", fixed_real(fit_res_index, HVF_RES_FRAC), res.index, INDEX_LIMIT, worst_index);
    if (res.bound_case) begin
      bound_index = fixed_real(fit_res_index, HVF_RES_FRAC) - res.index;
      if (bound_index < 0.0) bound_index = -bound_index;
    end
    compare("amplitude", fixed_real(fit_res_amp, HVF_RES_FRAC), res.amp, AMP_LIMIT, worst_amp);
    compare("curvature", fixed_real(fit_res_curv, HVF_RES_FRAC), res.curv,
            CURV_LIMIT + CURV_REL_LIMIT * (res.curv < 0.0 ? -res.curv : res.curv), worst_curv);
    // the error is compared beyond half a step of its 16-bit fraction
    got_err = real'(fit_res_err) / 65536.0;
    rel = got_err - res.err;
    if (rel < 0.0) rel = -rel;
    rel = (rel > HALF_STEP) ? (rel - HALF_STEP) / res.err : 0.0;
    if (rel > worst_err) worst_err = rel;
    if (rel > ERROR_LIMIT) fail($sformatf("index error %f, expected %f", got_err, res.err));
    rel = real'(fit_res_chi2) / 256.0 - res.chi2;
    if (rel < 0.0) rel = -rel;
    if (rel > CHI2_LIMIT) rel = (rel - CHI2_LIMIT) / res.chi2;
    else rel = 0.0;
    if (rel > worst_chi2) worst_chi2 = rel;
    if (rel > CHI2_REL_LIMIT)
      fail($sformatf("chi-square %f, expected %f", real'(fit_res_chi2) / 256.0, res.chi2));
  endtask

  // handshakes to a file, for comparing two runs of the same seed
  int     dump_file = 0;
  longint dump_cycle = 0;

  initial begin
    string dump_path;
    if ($value$plusargs("dump=%s", dump_path)) begin
      dump_file = $fopen(dump_path, "w");
      if (dump_file == 0) fail($sformatf("cannot open %s", dump_path));
    end
  end

  always @(posedge clk) begin
    dump_cycle++;
    if (dump_file != 0 && rst_n) begin
      if (log_sb_valid && log_sb_ready) begin
        $fwrite(dump_file, "%0d sb %h %h\n", dump_cycle, in_sb.job, in_sb.idx);
      end
      if (fit_res_valid && fit_res_ready) begin
        $fwrite(dump_file, "%0d res %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
                dump_cycle, fit_res_job, fit_res_index, fit_res_err, fit_res_curv, fit_res_amp,
                fit_res_chi2, fit_res_count, fit_res_flags, fit_res_drop, fit_res_vec, fit_res_dm,
                fit_res_dm_err, fit_res_arr, fit_res_arr_err, fit_res_dm_chi2, fit_res_dm_count,
                fit_res_dm_singular);
      end
      if (fit_vec_valid && fit_vec_ready) begin
        $fwrite(dump_file, "%0d vec %h %h\n", dump_cycle, fit_vec_data, fit_vec_last);
      end
      $fflush(dump_file);
    end
  end

  // scoreboard
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      fail("watchdog expired");
      $finish;
    end
    if (!rst_n) begin
      expected.delete();
      vector_open = 1'b0;
      if (log_sb_ready || fit_res_valid || fit_vec_valid) fail("handshake active in reset");
    end else begin
      if (fit_vec_valid && fit_vec_ready) begin
        if (!vector_open) begin
          fail("vector word without a result");
        end else begin
          if (fit_vec_data !== vector_job.words[vector_words]) begin
            fail($sformatf(
                 "vector word %0d %h, expected %h",
                 vector_words,
                 fit_vec_data,
                 vector_job.words[vector_words]
                 ));
          end
          if (vector_words % HVF_VEC_SB_WORDS == 4 && fit_vec_data[29:0] != 0) p_high_checked++;
          if (vector_words % HVF_VEC_SB_WORDS == 6 && fit_vec_data[63:32] != 0) dm_words_checked++;
          vector_words++;
          if (fit_vec_last !== (vector_words == HVF_VEC_SB_WORDS * vector_job.subbands))
            fail("vector last misplaced");
          if (fit_vec_last) begin
            vector_open = 1'b0;
            vectors++;
            vectors_by_mode[vector_job.job[HVF_JOB_DMODE_LSB]]++;
          end
        end
      end
      if (fit_res_valid && fit_res_ready) begin
        if (vector_open) fail("result inside a vector");
        if (expected.size() == 0) begin
          fail("result without a job");
        end else begin
          vector_job = expected.pop_front();
          check_result(vector_job);
          vector_open  = fit_res_vec;
          vector_words = 0;
        end
      end
    end
  end

  task automatic set_banks(input real thresh0, input real thresh1);
    logic [HVF_DET_W-1:0] code;
    for (int bank = 0; bank < 2; bank++) begin
      code = (bank == 0) ? HVF_DET_W'($rtoi(thresh0 * 4294967296.0)) :
          HVF_DET_W'($rtoi(thresh1 * 4294967296.0));
      cfg_bank_param[bank*HVF_BP_W+HVF_BP_MODE_LSB] = bank[0];
      cfg_bank_param[bank*HVF_BP_W+HVF_BP_DET_LSB+:HVF_DET_W] = code;
      det_thresh[bank] = real'(code) / 4294967296.0;
    end
  endtask

  task automatic run_jobs(input int count, input int valid_p, input int ready_p);
    valid_percent = valid_p;
    ready_percent = ready_p;
    for (int k = 0; k < count; k++) begin
      int kind;
      kind = ($urandom % 10 == 0) ? $urandom_range(3, 1) : 0;
      add_job($urandom_range(HVF_SB_MAX, 4), kind);
    end
    wait_idle();
  endtask

  task automatic wait_idle();
    int waited;
    waited = 0;
    while ((stimulus.size() != 0 || expected.size() != 0 || vector_open) && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    if (expected.size() != 0) fail($sformatf("%0d results missing", expected.size()));
  endtask

  task automatic measure_stream(input int subbands, input string figure);
    int first;
    int last_seen;
    int start_results;
    valid_percent = 100;
    ready_percent = 100;
    force_linear  = 1'b1;
    for (int k = 0; k < STREAM_JOBS; k++) add_job(subbands, 0);
    force_linear = 1'b0;
    start_results = results;
    first = 0;
    last_seen = 0;
    while (expected.size() != 0) begin
      @(posedge clk);
      if (fit_res_valid && fit_res_ready) begin
        if (results == start_results) first = cycles;
        last_seen = cycles;
      end
    end
    $display("FIGURE %s %0d", figure, (last_seen - first) / (STREAM_JOBS - 1));
    if ((last_seen - first) / (STREAM_JOBS - 1) > CYCLES_PER_JOB_BASE + 4 * subbands) begin
      fail($sformatf("%0d cycles per job", (last_seen - first) / (STREAM_JOBS - 1)));
    end
  endtask

  initial begin
    set_banks(0.0, 0.0);
    set_refs(0.5, 6.0);
    if ($test$plusargs("no_arrival")) arrival_enable = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #4 rst_n = 1'b1;

    // the shortest jobs, then the same with every subband in both fits
    measure_stream(HVF_SB_MAX, "fit_cycles_per_job");
    measure_stream(4, "fit_cycles_per_short_job");
    clean_jobs = 1'b1;
    measure_stream(4, "fit_cycles_per_short_clean_job");
    clean_jobs = 1'b0;
    run_jobs(JOBS_PER_PHASE, 100, 100);
    cfg_vector_en = 1'b1;
    run_jobs(JOBS_PER_PHASE, 60, 40);
    set_banks(1.0e-4, 1.0e-7);
    run_jobs(JOBS_PER_PHASE, 90, 70);
    cfg_vector_en = 1'b0;
    set_banks(0.999, 0.9);
    run_jobs(10, 100, 100);
    set_banks(0.0, 0.0);

    // reset in the middle of a job, then a subband in the first cycle after it
    cfg_vector_en = 1'b1;
    add_job(HVF_SB_MAX, 0);
    add_job(HVF_SB_MAX, 0);
    repeat (HVF_SB_MAX + 40) @(posedge clk);
    #3 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    stimulus.delete();
    #1 add_job(4, 0);
    #3 rst_n = 1'b1;
    wait_idle();
    run_jobs(JOBS_PER_PHASE / 2, 80, 80);
    add_bound_job();
    wait_idle();
    if (bound_index < 0.0) fail("bound case not checked");

    // DM fit: none, one, two and every subband used
    force_linear  = 1'b1;
    valid_percent = 90;
    ready_percent = 70;
    for (int target = 0; target < 4; target++) begin
      dm_target = (target == 3) ? HVF_SB_MAX : target;
      for (int k = 0; k < 4; k++) add_job($urandom_range(HVF_SB_MAX, 4), 0);
    end
    dm_target = -1;
    wait_idle();

    // arrivals far off their line, so the DM chi-square saturates
    dm_noise = 400.0;
    for (int k = 0; k < 6; k++) add_job($urandom_range(HVF_SB_MAX, 4), 0);
    dm_noise = 1.0;
    wait_idle();

    // spectral fit too few or singular, DM fit not
    force_bank = 1;
    for (int k = 0; k < 6; k++) begin
      add_job($urandom_range(HVF_SB_MAX, 4), 1);
      add_job($urandom_range(HVF_SB_MAX, 4), 2);
    end
    force_bank = -1;
    wait_idle();

    // DM threshold on both sides: spreads of r near the threshold
    set_banks(1.0e-4, 1.0e-4);
    for (int k = 0; k < 10; k++) begin
      set_refs(dm_uniform(0.0, 4.0), $sqrt(12.0e-4 * dm_uniform(0.3, 3.0)));
      run_jobs(6, 100, 100);
    end
    force_linear = 1'b0;
    set_banks(0.0, 0.0);
    set_refs(0.5, 6.0);

    // DM fit of tau + X / 2 with odd tails, in both delay modes, with vectors
    tail_jobs = 1'b1;
    cfg_vector_en = 1'b1;
    force_linear = 1'b1;
    clean_jobs = 1'b1;
    run_jobs(JOBS_PER_PHASE / 2, 90, 70);
    clean_jobs = 1'b0;
    run_jobs(JOBS_PER_PHASE / 2, 80, 80);
    force_linear = 1'b0;
    run_jobs(JOBS_PER_PHASE / 4, 100, 100);

    // spectral fit unchanged by the tails
    valid_percent = 90;
    ready_percent = 80;
    for (int k = 0; k < 10; k++) begin
      force_linear = k[0];
      add_tail_pair($urandom_range(HVF_SB_MAX, 4));
    end
    force_linear = 1'b0;
    tail_jobs = 1'b0;
    cfg_vector_en = 1'b0;
    wait_idle();
    if (tail_dm_fitted < 20 || tail_pairs < 10) begin
      fail($sformatf("too few tail cases: %0d DM fits, %0d pairs", tail_dm_fitted, tail_pairs));
    end

    if (fitted < JOBS_PER_PHASE || singulars < 5 || vectors < 10) begin
      fail($sformatf(
           "too few cases: %0d fitted, %0d singular, %0d vectors", fitted, singulars, vectors));
    end
    if (dm_fitted < 20 || dm_singulars < 5 || dm_nearest < 20 || dm_alone == 0 ||
        dm_det_below == 0 || dm_det_above == 0 || dm_used_seen[0] == 0 || dm_used_seen[1] == 0 ||
        dm_used_seen[2] == 0 || dm_used_seen[3] == 0 || arrival_subbands == 0 || dm_chi2_held == 0 ||
        dm_words_checked == 0) begin
      fail($sformatf(
           "too few DM cases: %0d fitted, %0d singular, %0d nearest, %0d alone, threshold %0d/%0d, used 0/1/2/all %0d/%0d/%0d/%0d, %0d ARRIVAL, %0d tau words, %0d saturated",
           dm_fitted,
           dm_singulars,
           dm_nearest,
           dm_alone,
           dm_det_below,
           dm_det_above,
           dm_used_seen[0],
           dm_used_seen[1],
           dm_used_seen[2],
           dm_used_seen[3],
           arrival_subbands,
           dm_words_checked,
           dm_chi2_held
           ));
    end
    if (vectors_by_mode[0] == 0 || vectors_by_mode[1] == 0 || p_high_checked == 0) begin
      fail($sformatf(
           "vectors per mode %0d and %0d, %0d with the top of P",
           vectors_by_mode[0],
           vectors_by_mode[1],
           p_high_checked
           ));
    end
    $display("results %0d, fitted %0d, singular %0d, vectors %0d (nearest %0d, linear %0d)",
             results, fitted, singulars, vectors, vectors_by_mode[0], vectors_by_mode[1]);
    $display("FIGURE fit_index_worst %0.5f", worst_index);
    $display("FIGURE fit_index_bound_case %0.5f", bound_index);
    $display("FIGURE fit_error_worst_rel %0.5f", worst_err);
    $display("FIGURE fit_amp_worst %0.5f", worst_amp);
    $display("FIGURE fit_curv_worst %0.5f", worst_curv);
    $display("FIGURE fit_chi2_worst_rel %0.5f", worst_chi2);
    $display(
        "DM fits %0d, DM_SINGULAR %0d, nearest %0d, DM fit alone %0d, threshold %0d below and %0d above",
        dm_fitted, dm_singulars, dm_nearest, dm_alone, dm_det_below, dm_det_above);
    $display("FIGURE fit_dm_offset_worst_rel %0.5f", worst_dm);
    $display("FIGURE fit_arrival_offset_worst_rel %0.5f", worst_arr);
    $display("FIGURE fit_dm_error_worst_rel %0.5f", worst_dm_err);
    $display("FIGURE fit_arrival_error_worst_rel %0.5f", worst_arr_err);
    $display("FIGURE fit_dm_chi2_worst_rel %0.5f", worst_dm_chi2);
    $display("DM fits with tails %0d, pairs with and without tails %0d", tail_dm_fitted,
             tail_pairs);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
