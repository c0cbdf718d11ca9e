module tb_hvf_mask;

  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int ROW_LANES = 8;
  localparam int TBL_AW = HVF_CH_W - 3;
  localparam int GAIN_GROUPS = HVF_GAINS_PER_BEAM;
  // subbands past their credit return wait in the result queue
  localparam int AFTER_CREDIT_MAX = 4;

  typedef struct {
    logic [HVF_FWORD_W-1:0]  data;
    logic [HVF_SB_W-1:0]     sb;
    logic [HVF_SBGRP_W-1:0]  group;
    logic                    sb_end;
    logic                    token;
    logic [HVF_FLAGS_W-1:0]  flags;
    logic [HVF_REASON_W-1:0] drop;
    logic                    job_end;
    logic [HVF_JOB_W-1:0]    job;
    logic [HVF_WIN_W-1:0]    tail;
    int                      words;
  } word_t;

  typedef struct {
    logic signed [127:0]     f;
    logic [127:0]            q;
    logic [127:0]            p;
    logic signed [127:0]     t;
    int                      x;
    int                      count;
    logic [HVF_FLAGS_W-1:0]  flags;
    logic [HVF_REASON_W-1:0] drop;
    logic [HVF_SB_W-1:0]     idx;
    logic                    last;
    logic [HVF_JOB_W-1:0]    job;
    bit                      token;
    int                      reason;
    int                      boundary;
    int                      margin;
    int                      width;
    int                      tail;
    bit                      linear;
  } result_t;

  logic                               clk = 1'b0;
  logic                               rst_n = 1'b1;
  logic                               int_fw_valid = 1'b0;
  logic [            HVF_FWORD_W-1:0] int_fw_data = '0;
  logic [               HVF_SB_W-1:0] int_fw_sb = '0;
  logic [            HVF_SBGRP_W-1:0] int_fw_group = '0;
  logic                               int_fw_sb_end = 1'b0;
  logic                               int_fw_token = 1'b0;
  logic [            HVF_FLAGS_W-1:0] int_fw_flags = '0;
  logic [           HVF_REASON_W-1:0] int_fw_drop = '0;
  logic                               int_fw_job_end = 1'b0;
  logic [              HVF_JOB_W-1:0] int_fw_job = '0;
  logic [              HVF_WIN_W-1:0] int_fw_tail = '0;
  logic [             2*HVF_BP_W-1:0] cfg_bank_param = '0;
  logic [2*HVF_WCODES*HVF_EDGE_W-1:0] cfg_bank_edge = '0;
  wire                                msk_tbl_rd_en;
  wire                                msk_tbl_rd_bank;
  wire  [                 TBL_AW-1:0] msk_tbl_rd_addr;
  wire  [             HVF_BEAM_W-1:0] msk_tbl_rd_beam;
  wire  [     ROW_LANES*HVF_LF_W-1:0] cfg_lf_rd_data;
  wire  [              ROW_LANES-1:0] cfg_mask_rd_data;
  wire  [             HVF_GAIN_W-1:0] cfg_gain_rd_data;
  wire                                msk_credit_valid;
  wire  [          HVF_POOLCNT_W-1:0] msk_credit_words;
  wire                                msk_sb_valid;
  logic                               msk_sb_ready = 1'b0;
  wire  [                HVF_F_W-1:0] msk_sb_f;
  wire  [                HVF_Q_W-1:0] msk_sb_q;
  wire  [                HVF_P_W-1:0] msk_sb_p;
  wire  [                HVF_T_W-1:0] msk_sb_t;
  wire  [               HVF_LF_W-1:0] msk_sb_x;
  wire  [             HVF_SBCH_W-1:0] msk_sb_count;
  wire  [            HVF_FLAGS_W-1:0] msk_sb_flags;
  wire  [           HVF_REASON_W-1:0] msk_sb_drop;
  wire  [               HVF_SB_W-1:0] msk_sb_idx;
  wire                                msk_sb_last;
  wire  [              HVF_JOB_W-1:0] msk_sb_job;
  wire  [              HVF_WIN_W-1:0] msk_sb_tail;

  hvf_mask dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .int_fw_valid    (int_fw_valid),
      .int_fw_data     (int_fw_data),
      .int_fw_sb       (int_fw_sb),
      .int_fw_group    (int_fw_group),
      .int_fw_sb_end   (int_fw_sb_end),
      .int_fw_token    (int_fw_token),
      .int_fw_flags    (int_fw_flags),
      .int_fw_drop     (int_fw_drop),
      .int_fw_job_end  (int_fw_job_end),
      .int_fw_job      (int_fw_job),
      .int_fw_tail     (int_fw_tail),
      .cfg_bank_param  (cfg_bank_param),
      .cfg_bank_edge   (cfg_bank_edge),
      .msk_tbl_rd_en   (msk_tbl_rd_en),
      .msk_tbl_rd_bank (msk_tbl_rd_bank),
      .msk_tbl_rd_addr (msk_tbl_rd_addr),
      .msk_tbl_rd_beam (msk_tbl_rd_beam),
      .cfg_lf_rd_data  (cfg_lf_rd_data),
      .cfg_mask_rd_data(cfg_mask_rd_data),
      .cfg_gain_rd_data(cfg_gain_rd_data),
      .msk_credit_valid(msk_credit_valid),
      .msk_credit_words(msk_credit_words),
      .msk_sb_valid    (msk_sb_valid),
      .msk_sb_ready    (msk_sb_ready),
      .msk_sb_f        (msk_sb_f),
      .msk_sb_q        (msk_sb_q),
      .msk_sb_p        (msk_sb_p),
      .msk_sb_t        (msk_sb_t),
      .msk_sb_x        (msk_sb_x),
      .msk_sb_count    (msk_sb_count),
      .msk_sb_flags    (msk_sb_flags),
      .msk_sb_drop     (msk_sb_drop),
      .msk_sb_idx      (msk_sb_idx),
      .msk_sb_last     (msk_sb_last),
      .msk_sb_job      (msk_sb_job),
      .msk_sb_tail     (msk_sb_tail)
  );

  always #5 clk = ~clk;

  // bank tables
  logic signed [  HVF_LF_W-1:0] tbl_lf                    [2] [           HVF_CH_MAX];
  logic                         tbl_mask                  [2] [           HVF_CH_MAX];
  logic        [HVF_GAIN_W-1:0] tbl_gain                  [2] [HVF_BEAMS*GAIN_GROUPS];
  int                           bank_mult                 [2];
  int                           tbl_edge                  [2] [           HVF_WCODES];

  int                           errors = 0;
  int                           cycle = 0;
  int                           credits = HVF_POOL_WORDS;
  int                           credit_due                [$];
  int                           sb_sent = 0;
  int                           sb_taken = 0;
  int                           in_flight_max = 0;
  int                           results_checked = 0;
  int                           masked_seen = 0;
  int                           thresh_masked = 0;
  int                           negative_x = 0;
  int                           stalls_with_pool_full = 0;
  int                           linear_pct = 50;
  int                           linear_results = 0;
  int                           p_nonzero = 0;
  int                           p_masked_h = 0;
  int                           h_peak_kept = 0;
  int                           ready_pct = 80;
  int                           arrival_set = 0;
  int                           arrival_clear = 0;
  int                           arrival_by_window = 0;
  int                           arrival_by_margin = 0;
  int                           negative_t = 0;
  int                           boundary_seen             [3];
  int                           edge_zero_measured = 0;
  int                           edge_wide_measured = 0;
  int                           forced_seen               [3];
  int                           boundary_report = 0;
  int                           t_bits_max = 0;
  int                           idle_pct = 10;
  int                           tail_results = 0;
  int                           tail_changes = 0;
  int                           tail_tokens = 0;
  int                           tail_boundary_seen        [3];
  int                           tail_forced = 0;
  int                           tail_compare_two = 0;
  int                           tail_widest = 0;
  int                           previous_tail = -1;
  logic                         in_reset = 1'b0;
  word_t                        words                     [$];
  result_t                      expected                  [$];

  // watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles, %0d words to send, %0d results expected", cycle, words.size(),
             expected.size());
      $finish;
    end
  end

  // table read port of hvf_cfg, junk when not read
  logic [ROW_LANES*HVF_LF_W+ROW_LANES+HVF_GAIN_W-1:0] tbl_pipe[HVF_TBL_LAT];
  always @(posedge clk) begin
    logic [ROW_LANES*HVF_LF_W+ROW_LANES+HVF_GAIN_W-1:0] value;
    if (msk_tbl_rd_en) begin
      int bank;
      int ch0;
      bank = int'(msk_tbl_rd_bank);
      ch0  = int'(msk_tbl_rd_addr) * ROW_LANES;
      for (int lane = 0; lane < ROW_LANES; lane++) begin
        value[lane*HVF_LF_W+:HVF_LF_W] = tbl_lf[bank][ch0+lane];
        value[ROW_LANES*HVF_LF_W+lane] = tbl_mask[bank][ch0+lane];
      end
      value[ROW_LANES*HVF_LF_W+ROW_LANES+:HVF_GAIN_W] =
          tbl_gain[bank][int'(msk_tbl_rd_beam)*GAIN_GROUPS+ch0/HVF_GAIN_GRP];
    end else begin
      for (int part = 0; part < ($bits(value) + 31) / 32; part++) begin
        value[part*32+:32] = $urandom;
      end
    end
    tbl_pipe[0] <= value;
    for (int stage = 1; stage < HVF_TBL_LAT; stage++) tbl_pipe[stage] <= tbl_pipe[stage-1];
  end

  assign cfg_lf_rd_data   = tbl_pipe[HVF_TBL_LAT-1][0+:ROW_LANES*HVF_LF_W];
  assign cfg_mask_rd_data = tbl_pipe[HVF_TBL_LAT-1][ROW_LANES*HVF_LF_W+:ROW_LANES];
  assign cfg_gain_rd_data = tbl_pipe[HVF_TBL_LAT-1][ROW_LANES*HVF_LF_W+ROW_LANES+:HVF_GAIN_W];

  function automatic void set_mult(input int bank, input int mult);
    bank_mult[bank] = mult;
    cfg_bank_param[bank*HVF_BP_W+HVF_BP_MULT_LSB+:HVF_MULT_W] = HVF_MULT_W'(mult);
  endfunction

  function automatic void set_edge(input int bank, input int code, input int margin);
    tbl_edge[bank][code] = margin;
    cfg_bank_edge[(bank*HVF_WCODES+code)*HVF_EDGE_W+:HVF_EDGE_W] = HVF_EDGE_W'(margin);
  endfunction

  // margins: zero, inside a window of up to 48 rows, and past any window
  function automatic void fill_edges();
    for (int bank = 0; bank < 2; bank++) begin
      for (int code = 0; code < HVF_WCODES; code++) begin
        case ($urandom % 6)
          0: set_edge(bank, code, 0);
          1: set_edge(bank, code, 65535);
          2: set_edge(bank, code, int'($urandom % 1024));
          default: set_edge(bank, code, int'($urandom % (128 * 48 + 1)));
        endcase
      end
    end
  endfunction

  function automatic void fill_tables(input int mask_pct);
    for (int bank = 0; bank < 2; bank++) begin
      for (int ch = 0; ch < HVF_CH_MAX; ch++) begin
        tbl_lf[bank][ch]   = HVF_LF_W'($urandom);
        tbl_mask[bank][ch] = (int'($urandom % 100) < mask_pct);
      end
      for (int e = 0; e < HVF_BEAMS * GAIN_GROUPS; e++) begin
        case ($urandom % 8)
          0: tbl_gain[bank][e] = '1;
          1: tbl_gain[bank][e] = HVF_GAIN_W'($urandom % 4);
          default: tbl_gain[bank][e] = HVF_GAIN_W'($urandom);
        endcase
      end
    end
  endfunction

  // reference model of one subband
  function automatic int bin_of(input longint v);
    int lead;
    int below;
    int raw;
    if (v <= 0) return 0;
    lead = 0;
    for (int bit_index = 0; bit_index < 63; bit_index++) if (v[bit_index]) lead = bit_index;
    below = (lead > 0) ? int'(v[lead-1]) : 0;
    raw   = 2 * lead + below - HVF_HIST_OFFSET;
    if (raw < 0) raw = 0;
    if (raw > HVF_HIST_BINS - 1) raw = HVF_HIST_BINS - 1;
    return raw;
  endfunction

  function automatic longint floor_div(input longint num, input longint den);
    longint quotient = num / den;
    if ((num % den != 0) && (num < 0)) quotient = quotient - 1;
    return quotient;
  endfunction

  // one channel's sums from a real set of samples: k samples of a and the rest b
  function automatic void make_sums(input int count, input int kind, output longint sum,
                                    output longint sum_sq);
    int k = int'($urandom % (count + 1));
    int a;
    int b;
    case (kind)
      0: begin
        a = int'($urandom % 256);
        b = a;
      end
      1: begin
        a = 60 + int'($urandom % 60);
        b = a + int'($urandom % 6);
      end
      2: begin
        a = int'($urandom % 40);
        b = 200 + int'($urandom % 56);
        k = count / 2;
      end
      default: begin
        a = 255;
        b = 0;
        k = count / 2;
      end
    endcase
    if (b > 255) b = 255;
    sum = longint'(k) * a + longint'(count - k) * b;
    sum_sq = longint'(k) * a * a + longint'(count - k) * b * b;
  endfunction

  // edge fractions come up often, so h = 0, 255 and 2^14 are all seen
  function automatic int pick_frac();
    int edge_values[4] = '{0, 1, 128, 255};
    if (($urandom % 3) == 0) return edge_values[$urandom%4];
    return int'($urandom % 256);
  endfunction

  // centred moment of one channel from fresh on-pulse samples; kinds 3 and 4 put full-scale
  // samples where the weight is positive or negative
  function automatic longint make_moment(input int on, input bit linear, input int f,
                                         input int kind);
    longint moment = 0;
    int     last = linear ? on : on - 1;
    for (int p = 0; p <= last; p++) begin
      longint weight = 256;
      longint t;
      longint x;
      if (linear && p == 0) weight = 256 - f;
      if (linear && p == on) weight = f;
      t = weight * (2 * p - on + 1) - ((linear && p >= 1) ? 2 * longint'(f) : 0);
      case (kind)
        3: x = (t > 0) ? 255 : 0;
        4: x = (t < 0) ? 255 : 0;
        default: x = longint'($urandom % 256);
      endcase
      moment += t * x;
    end
    return moment;
  endfunction

  // ARRIVAL from the exact integers
  function automatic bit arrival_of(input result_t r, input int on, input bit linear,
                                    input int margin, output int reason);
    logic signed [127:0] lhs;
    logic signed [127:0] rhs;
    logic signed [127:0] scale;
    logic [HVF_FLAGS_W-1:0] unmeasured = '0;
    reason = 0;
    unmeasured[HVF_FLAG_GAP] = 1'b1;
    unmeasured[HVF_FLAG_RACE] = 1'b1;
    unmeasured[HVF_FLAG_RDERR] = 1'b1;
    unmeasured[HVF_FLAG_MASKED] = 1'b1;
    unmeasured[HVF_FLAG_TABLE] = 1'b1;
    if (r.token || r.f <= 0 || r.q == 0 || (r.flags & unmeasured) != '0) return 1'b0;
    reason = 1;
    if (on == 1 || (linear && on <= 2)) return 1'b1;
    reason = 2;
    scale = 256 * on - 2 * margin;
    lhs = 256 * ((r.t < 0) ? -r.t : r.t);
    rhs = scale * r.f;
    return lhs > rhs;
  endfunction

  // reference of one subband from its channel sums, and its words
  task automatic finish_subband(input logic [HVF_JOB_W-1:0] job, input int sb, input int sb_ch,
                                input logic [HVF_FLAGS_W-1:0] flags,
                                input logic [HVF_REASON_W-1:0] drop, input bit job_end,
                                input longint son[], input longint s1[], input longint s2[],
                                input longint h[], input longint moment[], input int tail = 0);
    int      bank = int'(job[HVF_JOB_BANK_LSB]);
    int      beam = int'(job[HVF_JOB_BEAM_LSB+:HVF_BEAM_W]);
    int      width = int'(job[HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W]) + tail;
    int      pre = int'(job[HVF_JOB_WIN_LSB+HVF_WENT_PRE_LSB+:HVF_WIN_W]);
    int      post = int'(job[HVF_JOB_WIN_LSB+HVF_WENT_POST_LSB+:HVF_WIN_W]);
    int      code = int'(job[HVF_JOB_WCODE_LSB+:HVF_WCODE_W]);
    bit      linear = (job[HVF_JOB_DMODE_LSB] == HVF_DELAY_LINEAR);
    int      n_off = pre + post;
    int      groups = sb_ch / HVF_LANES;
    int      ch0 = sb * sb_ch;
    longint  v                                                              [];
    int      hist                                                           [HVF_HIST_BINS];
    int      n0 = 0;
    int      target;
    int      cum = 0;
    int      median = HVF_HIST_BINS - 1;
    int      reason;
    longint  m_value;
    longint  threshold;
    result_t r;
    longint  lsum = 0;
    r.f = '0;
    r.q = '0;
    r.p = '0;
    r.t = '0;
    r.x = 0;
    r.count = 0;
    r.flags = flags;
    r.drop = drop;
    r.idx = HVF_SB_W'(sb);
    r.last = job_end;
    r.job = job;
    r.token = 1'b0;
    r.boundary = -1;
    r.margin = tbl_edge[bank][code];
    r.width = width;
    r.tail = tail;
    r.linear = linear;
    v = new[sb_ch];
    foreach (hist[bin]) hist[bin] = 0;
    for (int ch = 0; ch < sb_ch; ch++) begin
      v[ch] = longint'(n_off) * s2[ch] - s1[ch] * s1[ch];
      if (!tbl_mask[bank][ch0+ch]) begin
        n0++;
        hist[bin_of(v[ch])]++;
      end
    end
    target = (n0 + 1) / 2;
    for (int bin = 0; bin < HVF_HIST_BINS; bin++) begin
      cum += hist[bin];
      if (cum >= target) begin
        median = bin;
        break;
      end
    end
    m_value = longint'(2 + (median + HVF_HIST_OFFSET) % 2) << ((median + HVF_HIST_OFFSET) / 2 - 1);
    threshold = longint'(bank_mult[bank]) * m_value;
    for (int ch = 0; ch < sb_ch; ch++) begin
      longint gain = longint'(tbl_gain[bank][beam*GAIN_GROUPS+(ch0+ch)/HVF_GAIN_GRP]);
      longint x = longint'(n_off) * son[ch] - 256 * longint'(width) * s1[ch];
      logic signed [127:0] x_wide = x;
      logic signed [127:0] m_wide = moment[ch];
      logic signed [127:0] gain_wide = gain;
      if (tbl_mask[bank][ch0+ch]) begin
        if (h[ch] != 0) p_masked_h++;
        continue;
      end
      if (256 * v[ch] > threshold) begin
        thresh_masked++;
        if (h[ch] != 0) p_masked_h++;
        continue;
      end
      r.count++;
      r.f += gain_wide * x_wide;
      r.t += gain_wide * m_wide;
      r.q += 128'(gain * gain) * 128'(v[ch]);
      r.p += 128'(gain * gain) * 128'(v[ch]) * 128'(h[ch]);
      if (h[ch] == 16384) h_peak_kept++;
      lsum += longint'(tbl_lf[bank][ch0+ch]);
    end
    r.t = r.t * n_off;
    if (r.count == 0) begin
      r.flags[HVF_FLAG_MASKED] = 1'b1;
    end else begin
      r.x = int'(floor_div(2 * lsum + r.count, 2 * r.count));
    end
    if (arrival_of(r, width, linear, tbl_edge[bank][code], reason)) begin
      r.flags[HVF_FLAG_ARRIVAL] = 1'b1;
    end
    r.reason = reason;
    for (int g = 0; g < groups; g++) begin
      word_t w;
      for (int lane = 0; lane < HVF_LANES; lane++) begin
        int ch = g * HVF_LANES + lane;
        w.data[lane*HVF_FW_LANE_W+:HVF_FW_LANE_W] = {
          HVF_H_W'(h[ch]),
          HVF_MOM_W'(moment[ch]),
          HVF_SQS_W'(s2[ch]),
          HVF_OFS_W'(s1[ch]),
          HVF_ONS_W'(son[ch])
        };
      end
      w.sb = HVF_SB_W'(sb);
      w.group = HVF_SBGRP_W'(g);
      w.sb_end = (g == groups - 1);
      w.token = 1'b0;
      w.flags = flags;
      w.drop = drop;
      w.job_end = job_end && w.sb_end;
      w.job = job;
      w.tail = HVF_WIN_W'(tail);
      w.words = groups;
      words.push_back(w);
    end
    expected.push_back(r);
  endtask

  task automatic make_token(input logic [HVF_JOB_W-1:0] job, input int sb,
                            input logic [HVF_FLAGS_W-1:0] flags,
                            input logic [HVF_REASON_W-1:0] drop, input bit job_end,
                            input int tail = 0);
    word_t   w;
    result_t r;
    r.f = '0;
    r.q = '0;
    r.p = '0;
    r.t = '0;
    r.x = 0;
    r.count = 0;
    r.flags = flags;
    r.drop = drop;
    r.idx = HVF_SB_W'(sb);
    r.last = job_end;
    r.job = job;
    r.token = 1'b1;
    r.reason = 0;
    r.boundary = -1;
    r.margin = 0;
    r.width = 0;
    r.tail = tail;
    r.linear = 1'b0;
    w.data = '0;
    w.sb = HVF_SB_W'(sb);
    w.group = '0;
    w.sb_end = 1'b1;
    w.token = 1'b1;
    w.flags = flags;
    w.drop = drop;
    w.job_end = job_end;
    w.job = job;
    w.tail = HVF_WIN_W'(tail);
    w.words = 0;
    words.push_back(w);
    expected.push_back(r);
  endtask

  task automatic make_subband(input logic [HVF_JOB_W-1:0] job, input int sb, input int sb_ch,
                              input bit token, input logic [HVF_FLAGS_W-1:0] flags,
                              input logic [HVF_REASON_W-1:0] drop, input bit job_end,
                              input int noisy_pct, input int full_pct, input bit linear,
                              input int tail = 0);
    int     width = int'(job[HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W]) + tail;
    int     pre = int'(job[HVF_JOB_WIN_LSB+HVF_WENT_PRE_LSB+:HVF_WIN_W]);
    int     post = int'(job[HVF_JOB_WIN_LSB+HVF_WENT_POST_LSB+:HVF_WIN_W]);
    int     n_off = pre + post;
    longint son                                                            [];
    longint s1                                                             [];
    longint s2                                                             [];
    longint h                                                              [];
    longint moment                                                         [];
    if (token) begin
      make_token(job, sb, flags, drop, job_end, tail);
      return;
    end
    son    = new[sb_ch];
    s1     = new[sb_ch];
    s2     = new[sb_ch];
    h      = new[sb_ch];
    moment = new[sb_ch];
    for (int ch = 0; ch < sb_ch; ch++) begin
      int     kind = (int'($urandom % 100) < noisy_pct) ? 2 : 1;
      int     f = 0;
      longint on_sq;
      if (int'($urandom % 100) < full_pct) kind = 3;
      if (($urandom % 20) == 0) kind = 0;
      make_sums(n_off, kind, s1[ch], s2[ch]);
      h[ch] = 0;
      if (linear) begin
        // the first row of the window at weight 256 - f, the rows inside at 256, one more at f
        longint first_x = (kind == 3) ? 255 : longint'($urandom % 256);
        longint next_x = (kind == 3) ? 255 : longint'($urandom % 256);
        f = pick_frac();
        make_sums(width - 1, (kind == 3) ? 3 : int'($urandom % 3), son[ch], on_sq);
        if (kind == 3) son[ch] = longint'(width - 1) * 255;
        son[ch] = longint'(256 - f) * first_x + 256 * son[ch] + longint'(f) * next_x;
        h[ch]   = longint'(f) * (256 - f);
      end else begin
        make_sums(width, (kind == 3) ? 3 : int'($urandom % 3), son[ch], on_sq);
        if (kind == 3) son[ch] = longint'(width) * 255;
        son[ch] = 256 * son[ch];
      end
      // full-scale channels push T to one end, the sign set by the subband
      moment[ch] = make_moment(width, linear, f, (kind == 3) ? 3 + (sb % 2) : 0);
    end
    finish_subband(job, sb, sb_ch, flags, drop, job_end, son, s1, s2, h, moment, tail);
  endtask

  function automatic logic [HVF_JOB_W-1:0] make_desc(input int bank, input int beam, input int on,
                                                     input int pre, input int post,
                                                     input bit linear, input int code = -1);
    logic [HVF_JOB_W+31:0] bits;
    for (int part = 0; part <= HVF_JOB_W / 32; part++) bits[part*32+:32] = $urandom;
    bits[HVF_JOB_BANK_LSB] = bank[0];
    bits[HVF_JOB_BEAM_LSB+:HVF_JOB_BEAM_W] = HVF_JOB_BEAM_W'(beam);
    bits[HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W] = HVF_WIN_W'(on);
    bits[HVF_JOB_WIN_LSB+HVF_WENT_PRE_LSB+:HVF_WIN_W] = HVF_WIN_W'(pre);
    bits[HVF_JOB_WIN_LSB+HVF_WENT_POST_LSB+:HVF_WIN_W] = HVF_WIN_W'(post);
    bits[HVF_JOB_DMODE_LSB] = linear ? HVF_DELAY_LINEAR : HVF_DELAY_NEAREST;
    if (code >= 0) bits[HVF_JOB_WCODE_LSB+:HVF_WCODE_W] = HVF_WCODE_W'(code);
    return bits[HVF_JOB_W-1:0];
  endfunction

  // a tail for each subband, never the one of the subband before it when there is a choice
  function automatic int pick_tail(input int tail_max, input int previous);
    int tail;
    if (tail_max == 0) return 0;
    do begin
      case ($urandom % 4)
        0: tail = 0;
        1: tail = 1;
        2: tail = tail_max;
        default: tail = int'($urandom % (tail_max + 1));
      endcase
    end while (tail == previous);
    return tail;
  endfunction

  task automatic make_job(input int sb_ch, input int subbands, input int token_pct,
                          input int drop_at, input int noisy_pct, input int full_pct,
                          input bit max_window, input bit tails = 1'b0);
    int bank = int'($urandom % 2);
    int beam = int'($urandom % HVF_BEAMS);
    int on = 1 + int'($urandom % ((HVF_WIN_MAX < 48) ? HVF_WIN_MAX : 48));
    int pre = int'($urandom % 33);
    int post = int'($urandom % 33);
    logic [HVF_JOB_W-1:0] job;
    bit linear = (int'($urandom % 100) < linear_pct);
    int tail_max = 0;
    int tail = -1;
    if (pre > HVF_WIN_MAX) pre = HVF_WIN_MAX;
    if (post > HVF_WIN_MAX) post = HVF_WIN_MAX;
    if (pre + post < 2) post = 2;
    if (max_window) begin
      on   = HVF_WIN_MAX;
      pre  = HVF_WIN_MAX;
      post = HVF_WIN_MAX;
    end
    // the sum of on and every tail stays within the window, up to it for the largest window
    if (tails) begin
      if (max_window) on = 1 + int'($urandom % (HVF_WIN_MAX - 1));
      else if (on == HVF_WIN_MAX) on = HVF_WIN_MAX - 1;
      tail_max = HVF_WIN_MAX - on;
      if (!max_window && tail_max > 48) tail_max = 1 + int'($urandom % 48);
    end
    job = make_desc(bank, beam, on, pre, post, linear);
    if (tails) job[HVF_JOB_WIN_LSB+HVF_WENT_TAIL_LSB+:HVF_WIN_W] = HVF_WIN_W'(tail_max);
    for (int sb = 0; sb < subbands; sb++) begin
      bit                      token = (int'($urandom % 100) < token_pct);
      logic [ HVF_FLAGS_W-1:0] flags = '0;
      logic [HVF_REASON_W-1:0] drop = '0;
      if (drop_at >= 0 && sb >= drop_at) begin
        drop  = HVF_DROP_GENERATION;
        token = (sb > drop_at);
      end else if (token) begin
        flags[HVF_FLAG_GAP] = 1'b1;
      end else if (($urandom % 6) == 0) begin
        case ($urandom % 3)
          0: flags[HVF_FLAG_RACE] = 1'b1;
          1: flags[HVF_FLAG_RDERR] = 1'b1;
          default: flags[HVF_FLAG_TABLE] = 1'b1;
        endcase
      end
      tail = tails ? pick_tail(tail_max, tail) : 0;
      // the first subband of a largest-window job fills the window, whatever the draw gave
      if (tails && max_window && sb == 0) tail = tail_max;
      make_subband(job, sb, sb_ch, token, flags, drop, sb == subbands - 1, noisy_pct, full_pct,
                   linear, tail);
    end
  endtask

  // Two unmasked channels at gain 1 carry the subband, the first with all of the moment, so
  // 256 |T| - (256 W - 2 E) F is 256 N |M| - K X. Both sides are even, and the search over S_on takes the nearest values
  // reachable on each side, which are 256 N away in nearest mode with E = 0. Class 0 is
  // equality, 1 just above and 2 just below.
  task automatic make_boundary_subband(
      input logic [HVF_JOB_W-1:0] job, input int sb, input int sb_ch, input bit job_end,
      input int cls, input bit negative, input logic [HVF_FLAGS_W-1:0] flags = '0,
      input int tail = 0);
    int     bank = int'(job[HVF_JOB_BANK_LSB]);
    int     width = int'(job[HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W]) + tail;
    int     pre = int'(job[HVF_JOB_WIN_LSB+HVF_WENT_PRE_LSB+:HVF_WIN_W]);
    int     post = int'(job[HVF_JOB_WIN_LSB+HVF_WENT_POST_LSB+:HVF_WIN_W]);
    int     code = int'(job[HVF_JOB_WCODE_LSB+:HVF_WCODE_W]);
    bit     linear = (job[HVF_JOB_DMODE_LSB] == HVF_DELAY_LINEAR);
    int     n_off = pre + post;
    longint scale = 256 * longint'(width) - 2 * longint'(tbl_edge[bank][code]);
    longint modulus = 256 * longint'(n_off);
    longint level = 5 + longint'($urandom % 50);
    longint mixed = 1 + longint'($urandom % (n_off - 1));
    int     f = linear ? 1 + int'($urandom % 255) : 0;
    longint best_son = 0;
    longint best_mag = 0;
    longint best_gap = -1;
    int     best_other = 0;
    longint son                                                             [];
    longint s1                                                              [];
    longint s2                                                              [];
    longint h                                                               [];
    longint moment                                                          [];
    son    = new[sb_ch];
    s1     = new[sb_ch];
    s2     = new[sb_ch];
    h      = new[sb_ch];
    moment = new[sb_ch];
    foreach (son[ch]) begin
      son[ch] = 0;
      s1[ch] = 0;
      s2[ch] = 0;
      h[ch] = 0;
      moment[ch] = 0;
    end
    s1[0]  = longint'(n_off) * level + mixed;
    s2[0]  = longint'(n_off - mixed) * level * level + mixed * (level + 1) * (level + 1);
    h[0]   = longint'(f) * (256 - f);
    son[1] = 256 * longint'(width) * (level + 1);
    // a second channel without moment moves S_1 so that equality can be reached for every N
    for (int other = 0; other < n_off && best_gap != 0; other++) begin
      longint x_other = longint'(n_off) * son[1] - 256 * longint'(width) *
          (longint'(n_off) * level + other);
      for (int step = 0; step < 1024; step++) begin
        longint son_try = linear ? 256 * longint'(width) * (level + 1) + 1 + step :
            256 * (longint'(width) * (level + 1) + 1 + step);
        longint x = longint'(n_off) * son_try - 256 * longint'(width) * s1[0] + x_other;
        longint product = scale * x;
        longint rem;
        longint gap;
        longint mag;
        if (x <= 0) continue;
        if (scale <= 0) begin
          best_son   = son_try;
          best_other = other;
          best_mag   = (cls == 1) ? 1 + longint'($urandom % 1000) : 0;
          best_gap   = 0;
          break;
        end
        rem = product % modulus;
        case (cls)
          0: begin
            gap = (rem == 0) ? 0 : -1;
            mag = product / modulus;
          end
          1: begin
            gap = modulus - rem;
            mag = product / modulus + 1;
          end
          default: begin
            gap = (rem == 0) ? modulus : rem;
            mag = product / modulus - ((rem == 0) ? 1 : 0);
          end
        endcase
        if (gap >= 0 && (best_gap < 0 || gap < best_gap)) begin
          best_gap   = gap;
          best_son   = son_try;
          best_other = other;
          best_mag   = mag;
        end
        if (best_gap == 0 || (best_gap == 2 && cls != 0)) break;
      end
      if (best_gap == 2 && cls != 0) break;
    end
    if (best_son == 0) begin
      errors++;
      $error("no boundary subband of class %0d for W %0d, N %0d, E %0d", cls, width, n_off,
             tbl_edge[bank][code]);
    end
    s1[1] = longint'(n_off) * level + best_other;
    s2[1] = longint'(n_off - best_other) * level * level + best_other * (level + 1) * (level + 1);
    son[0] = best_son;
    moment[0] = negative ? -best_mag : best_mag;
    finish_subband(job, sb, sb_ch, flags, '0, job_end, son, s1, s2, h, moment, tail);
    if (scale > 0 && !(width == 1 || (linear && width <= 2)) && flags == '0) begin
      expected[$].boundary = cls;
      if (boundary_report < 64) begin
        boundary_report++;
        $display(
            "boundary class %0d: W %0d N %0d E %0d %s, 256|T| - KF = %0d", cls, width, n_off,
            tbl_edge[bank][code], linear ? "linear" : "nearest",
            256 * ((expected[$].t < 0) ? -expected[$].t : expected[$].t) - 128'(scale) * expected[$].f);
      end
    end
  endtask

  // six boundary subbands (each class with both signs), one flagged TABLE and a token
  task automatic make_boundary_job(input int bank, input int code, input int on, input int pre,
                                   input int post, input bit linear, input int margin,
                                   input int tail_even = 0, input int tail_odd = 0);
    logic [  HVF_JOB_W-1:0] job;
    logic [HVF_FLAGS_W-1:0] flags = '0;
    set_edge(bank, code, margin);
    job = make_desc(bank, int'($urandom % HVF_BEAMS), on, pre, post, linear, code);
    if (tail_even != 0 || tail_odd != 0) begin
      job[HVF_JOB_WIN_LSB+HVF_WENT_TAIL_LSB+:HVF_WIN_W] =
          HVF_WIN_W'((tail_even > tail_odd) ? tail_even : tail_odd);
    end
    for (int sb = 0; sb < 6; sb++) begin
      make_boundary_subband(job, sb, 32, 1'b0, sb / 2, sb % 2, '0, (sb % 2) ? tail_odd : tail_even);
    end
    flags[HVF_FLAG_TABLE] = 1'b1;
    make_boundary_subband(job, 6, 32, 1'b0, 1, 1'b0, flags, tail_even);
    flags = '0;
    flags[HVF_FLAG_GAP] = 1'b1;
    make_token(job, 7, flags, '0, 1'b1, tail_odd);
  endtask

  // driver: credits are taken before the words of a subband, one before a token
  int words_left_in_sb = 0;

  task automatic send(input word_t w);
    int_fw_valid   <= 1'b1;
    int_fw_data    <= w.data;
    int_fw_sb      <= w.sb;
    int_fw_group   <= w.group;
    int_fw_sb_end  <= w.sb_end;
    int_fw_token   <= w.token;
    int_fw_flags   <= w.flags;
    int_fw_drop    <= w.drop;
    int_fw_job_end <= w.job_end;
    int_fw_job     <= w.job;
    int_fw_tail    <= w.tail;
  endtask

  function automatic bit can_send(input word_t w);
    if (w.token) return credits >= 1;
    if (words_left_in_sb > 0) return 1'b1;
    return credits >= w.words;
  endfunction

  // credits come back in subband order, b32 for data and one for a token
  function automatic void take_credit(input word_t w);
    int cost = w.token ? 1 : w.words;
    credits -= cost;
    credit_due.push_back(cost);
  endfunction

  always @(posedge clk) begin
    if (!in_reset && rst_n) begin
      if (msk_credit_valid) begin
        if (credit_due.size() == 0) begin
          errors++;
          $error("credit of %0d returned with none due", msk_credit_words);
        end else begin
          int due;
          due = credit_due.pop_front();
          if (int'(msk_credit_words) != due) begin
            errors++;
            $error("credit of %0d returned, expected %0d", msk_credit_words, due);
          end
        end
        credits += int'(msk_credit_words);
        if (credits > HVF_POOL_WORDS) begin
          errors++;
          $error("credits %0d above the pool size", credits);
        end
      end
      if (words.size() > 0 && int'($urandom % 100) >= idle_pct && can_send(words[0])) begin
        word_t w;
        w = words.pop_front();
        if (w.token) begin
          take_credit(w);
        end else if (words_left_in_sb == 0) begin
          take_credit(w);
          words_left_in_sb = w.words;
        end
        if (!w.token) words_left_in_sb--;
        if (w.sb_end) sb_sent++;
        send(w);
      end else begin
        int_fw_valid <= 1'b0;
        if (words.size() > 0 && !words[0].token && credits < words[0].words && !msk_sb_ready) begin
          stalls_with_pool_full++;
        end
      end
      msk_sb_ready <= (int'($urandom % 100) < ready_pct);
    end else begin
      int_fw_valid <= 1'b0;
      msk_sb_ready <= 1'b0;
    end
  end

  // subbands sent and not yet taken at the output
  always @(negedge clk) begin
    if (sb_sent - sb_taken > in_flight_max) in_flight_max = sb_sent - sb_taken;
  end

  // monitor
  always @(posedge clk) begin
    if (!in_reset && rst_n && msk_sb_valid && msk_sb_ready) begin
      if (expected.size() == 0) begin
        errors++;
        $error("unexpected subband %0d", msk_sb_idx);
      end else begin
        result_t r;
        r = expected.pop_front();
        results_checked++;
        if (r.flags[HVF_FLAG_MASKED]) masked_seen++;
        if (r.job[HVF_JOB_DMODE_LSB] == HVF_DELAY_LINEAR) linear_results++;
        if (r.p != 0) p_nonzero++;
        if (r.x < 0) negative_x++;
        sb_taken++;
        if (msk_sb_f !== HVF_F_W'(r.f) || msk_sb_q !== HVF_Q_W'(r.q)) begin
          errors++;
          $error("subband %0d: F %0d Q %0d, expected %0d %0d", r.idx, $signed(msk_sb_f), msk_sb_q,
                 r.f, r.q);
        end
        if (msk_sb_t !== HVF_T_W'(r.t) || (r.t >>> (HVF_T_W - 1)) != ((r.t < 0) ? -1 : 0)) begin
          errors++;
          $error("subband %0d: T %0d, expected %0d", r.idx, $signed(msk_sb_t), r.t);
        end
        if (msk_sb_flags[HVF_FLAG_ARRIVAL] !== r.flags[HVF_FLAG_ARRIVAL]) begin
          errors++;
          $error("subband %0d: ARRIVAL %b, expected %b (W %0d, E %0d, %s, T %0d, F %0d)", r.idx,
                 msk_sb_flags[HVF_FLAG_ARRIVAL], r.flags[HVF_FLAG_ARRIVAL], r.width, r.margin,
                 r.linear ? "linear" : "nearest", r.t, r.f);
        end
        if (r.t < 0) negative_t++;
        for (int bit_index = 0; bit_index < 127; bit_index++) begin
          if (((r.t < 0) ? -r.t : r.t) >> bit_index != 0 && bit_index + 1 > t_bits_max) begin
            t_bits_max = bit_index + 1;
          end
        end
        if (r.reason != 0) begin
          if (r.flags[HVF_FLAG_ARRIVAL]) arrival_set++;
          else arrival_clear++;
          if (r.reason == 1 && r.width == 1) forced_seen[r.linear?1 : 0]++;
          if (r.reason == 1 && r.width == 2) forced_seen[2]++;
          if (r.reason == 2 && r.margin == 0) edge_zero_measured++;
          if (r.reason == 2 && 2 * r.margin >= 256 * r.width) edge_wide_measured++;
          if (r.reason == 2 && r.flags[HVF_FLAG_ARRIVAL]) arrival_by_margin++;
          if (r.reason == 1) arrival_by_window++;
        end
        if (r.boundary >= 0) boundary_seen[r.boundary]++;
        if (msk_sb_p !== HVF_P_W'(r.p) || (r.p >> HVF_P_W) != 0) begin
          errors++;
          $error("subband %0d: P %0d, expected %0d", r.idx, msk_sb_p, r.p);
        end
        if (msk_sb_count !== HVF_SBCH_W'(r.count) || msk_sb_x !== HVF_LF_W'(r.x)) begin
          errors++;
          $error("subband %0d: n %0d x %0d, expected %0d %0d", r.idx, msk_sb_count,
                 $signed(msk_sb_x), r.count, r.x);
        end
        if (msk_sb_flags !== r.flags || msk_sb_drop !== r.drop || msk_sb_idx !== r.idx ||
            msk_sb_last !== r.last) begin
          errors++;
          $error("subband %0d: flags %h drop %0d idx %0d last %b, expected %h %0d %0d %b", r.idx,
                 msk_sb_flags, msk_sb_drop, msk_sb_idx, msk_sb_last, r.flags, r.drop, r.idx,
                 r.last);
        end
        if (msk_sb_job !== r.job) begin
          errors++;
          $error("subband %0d: job descriptor differs", r.idx);
        end
        if (msk_sb_tail !== HVF_WIN_W'(r.tail)) begin
          errors++;
          $error("subband %0d: tail %0d, expected %0d", r.idx, msk_sb_tail, r.tail);
        end
        if (r.tail != 0) begin
          if (r.token) tail_tokens++;
          else tail_results++;
          if (r.boundary >= 0) tail_boundary_seen[r.boundary]++;
          if (r.reason == 1) tail_forced++;
          if (r.reason == 2 && r.width == 2) tail_compare_two++;
          if (!r.token && r.width == HVF_WIN_MAX) tail_widest++;
        end
        if (previous_tail >= 0 && r.tail != previous_tail) tail_changes++;
        previous_tail = r.tail;
      end
    end
  end

  task automatic wait_drained(input int limit);
    int waited = 0;
    while ((words.size() > 0 || expected.size() > 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (40) @(posedge clk);
    if (credits != HVF_POOL_WORDS || credit_due.size() != 0) begin
      errors++;
      $error("%0d credits returned of %0d, %0d returns missing", credits, HVF_POOL_WORDS,
             credit_due.size());
    end
  endtask

  function automatic int random_sb_ch(input int max_subbands);
    int sb_ch;
    do begin
      case ($urandom % 5)
        0: sb_ch = 32;
        1: sb_ch = 64;
        2: sb_ch = 1024;
        default: sb_ch = 32 * (1 + int'($urandom % 32));
      endcase
    end while (sb_ch * max_subbands > HVF_CH_MAX);
    return sb_ch;
  endfunction

  // cycles from the first to the last result of back-to-back subbands, in hundredths
  task automatic measure_rate(input int sb_ch, input int jobs, output int hundredths);
    int first_cycle;
    int first_count;
    int subbands = (HVF_CH_MAX / sb_ch < 8) ? HVF_CH_MAX / sb_ch : 8;
    ready_pct  = 100;
    idle_pct   = 0;
    linear_pct = 0;
    for (int index = 0; index < jobs; index++) make_job(sb_ch, subbands, 0, -1, 10, 0, 1'b0);
    while (expected.size() == subbands * jobs) @(posedge clk);
    first_cycle = cycle;
    first_count = results_checked;
    while (expected.size() > 0) @(posedge clk);
    hundredths = 100 * (cycle - first_cycle) / (results_checked - first_count);
    linear_pct = 50;
    wait_drained(100000);
  endtask

  initial begin
    int rate_narrow;
    int rate_wide;
    #1 rst_n = 1'b0;
    fill_tables(10);
    fill_edges();
    set_mult(0, 768);
    set_mult(1, 512 + int'($urandom % 1024));
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // subband rate: the divider of the mean log-frequency sets it for one-row subbands
    measure_rate(32, 16, rate_narrow);
    measure_rate(256, 8, rate_wide);
    $display("rate: %0d.%02d cycles a subband of 32 channels, %0d.%02d of 256", rate_narrow / 100,
             rate_narrow % 100, rate_wide / 100, rate_wide % 100);
    if (rate_narrow > 1200) begin
      errors++;
      $error("subbands of 32 channels take %0d.%02d cycles each, more than 12", rate_narrow / 100,
             rate_narrow % 100);
    end

    // every subband width once, no gaps and no stall
    ready_pct = 100;
    idle_pct  = 0;
    make_job(32, 4, 0, -1, 10, 0, 1'b0);
    make_job(64, 4, 0, -1, 10, 0, 1'b0);
    make_job(1024, HVF_CH_MAX / 1024, 0, -1, 10, 0, 1'b0);
    make_job(96, 4, 0, -1, 10, 0, 1'b0);
    wait_drained(100000);

    // random jobs with tokens, drops and output backpressure
    for (int phase = 0; phase < 4; phase++) begin
      ready_pct = (phase == 0) ? 90 : (phase == 1) ? 30 : 60;
      idle_pct  = (phase == 2) ? 0 : 20;
      for (int index = 0; index < 12; index++) begin
        automatic int subbands = 4 + int'($urandom % 5);
        automatic int sb_ch = random_sb_ch(subbands);
        automatic int drop_at = (($urandom % 6) == 0) ? int'($urandom % subbands) : -1;
        make_job(sb_ch, subbands, 15, drop_at, 15, 0, 1'b0);
      end
      wait_drained(600000);
    end

    // a long stall fills the pool, then the credits hold the words back
    ready_pct = 0;
    idle_pct  = 0;
    for (int index = 0; index < 6; index++) make_job(32, 8, 0, -1, 10, 0, 1'b0);
    repeat (3000) @(posedge clk);
    if (credits != 0 && words.size() > 0) begin
      errors++;
      $error("pool not filled under a stall: %0d credits left", credits);
    end
    ready_pct = 70;
    wait_drained(200000);

    // a flood of token subbands under a long stall: the credits hold them back
    ready_pct = 0;
    idle_pct = 0;
    in_flight_max = 0;
    for (int index = 0; index < 48; index++) begin
      make_job(32, 4, 100, ((index % 8) == 5) ? 0 : -1, 10, 0, 1'b0);
    end
    repeat (20000) @(posedge clk);
    if (words.size() == 0 || can_send(words[0])) begin
      errors++;
      $error("token flood not held back: %0d credits, %0d words waiting", credits, words.size());
    end
    if (in_flight_max < HVF_POOL_WORDS || in_flight_max > HVF_POOL_WORDS + AFTER_CREDIT_MAX) begin
      errors++;
      $error("%0d subbands in flight at most, expected %0d to %0d", in_flight_max, HVF_POOL_WORDS,
             HVF_POOL_WORDS + AFTER_CREDIT_MAX);
    end
    $display("token flood: %0d subbands in flight at most", in_flight_max);
    ready_pct = 60;
    wait_drained(400000);

    // full scale, largest window, extreme tables and multiples
    fill_tables(0);
    for (int ch = 0; ch < HVF_CH_MAX; ch++) tbl_lf[0][ch] = (ch % 2) ? 16'sh7fff : -16'sh8000;
    for (int ch = 0; ch < HVF_CH_MAX; ch++) tbl_lf[1][ch] = -16'sh8000;
    for (int e = 0; e < HVF_BEAMS * GAIN_GROUPS; e++) begin
      tbl_gain[0][e] = '1;
      tbl_gain[1][e] = '1;
    end
    set_mult(0, 65535);
    set_mult(1, 65535);
    ready_pct  = 80;
    linear_pct = 0;
    make_job(1024, HVF_CH_MAX / 1024, 0, -1, 0, 100, 1'b1);
    make_job(256, 4, 0, -1, 50, 50, 1'b1);
    linear_pct = 100;
    make_job(1024, HVF_CH_MAX / 1024, 0, -1, 0, 100, 1'b1);
    make_job(256, 4, 0, -1, 50, 50, 1'b1);
    linear_pct = 50;
    wait_drained(200000);

    // arrival boundaries, E = 0 and E past the window, W = 1 and 2 in both modes
    fill_tables(0);
    for (int e = 0; e < HVF_BEAMS * GAIN_GROUPS; e++) begin
      tbl_gain[0][e] = 1;
      tbl_gain[1][e] = 1;
    end
    set_mult(0, 65535);
    set_mult(1, 65535);
    ready_pct = 80;
    idle_pct  = 10;
    make_boundary_job(0, 0, 2, 1, 1, 1'b0, 0);
    make_boundary_job(1, 0, 3, 2, 2, 1'b0, 0);
    make_boundary_job(0, 1, 3, 1, 2, 1'b1, 0);
    make_boundary_job(1, 1, 4, 2, 3, 1'b1, 100);
    make_boundary_job(0, 2, 5, 3, 4, 1'b1, 301);
    make_boundary_job(1, 2, 4, 1, 1, 1'b0, 200);
    make_boundary_job(0, 3, 8, 4, 5, 1'b1, 1000);
    make_boundary_job(1, 3, 6, 4, 4, 1'b0, 767);
    make_boundary_job(0, 4, 3, 2, 1, 1'b1, 383);
    make_boundary_job(1, 4, 7, 16, 16, 1'b1, 0);
    make_boundary_job(0, 5, 4, 2, 2, 1'b1, 512);
    make_boundary_job(1, 5, 6, 3, 3, 1'b0, 65535);
    make_boundary_job(0, 6, 1, 2, 2, 1'b0, 0);
    make_boundary_job(1, 6, 1, 3, 2, 1'b1, 0);
    make_boundary_job(0, 7, 2, 2, 3, 1'b1, 0);
    make_boundary_job(1, 7, 2, 1, 2, 1'b1, 65535);
    wait_drained(200000);
    fill_edges();

    // everything masked: statically, or by a zero multiple
    fill_tables(100);
    make_job(64, 4, 0, -1, 10, 0, 1'b0);
    wait_drained(100000);
    fill_tables(0);
    set_mult(0, 0);
    set_mult(1, 0);
    make_job(128, 4, 0, -1, 10, 0, 1'b0);
    wait_drained(100000);
    set_mult(0, 300);
    set_mult(1, 2000);
    fill_tables(20);

    // reset in mid-traffic, with a word in the first cycle after it
    ready_pct = 50;
    idle_pct  = 10;
    for (int index = 0; index < 6; index++) make_job(random_sb_ch(4), 4, 10, -1, 15, 0, 1'b0);
    while (words.size() > 40) @(posedge clk);
    @(negedge clk);
    in_reset = 1'b1;
    rst_n = 1'b0;
    @(posedge clk);
    @(negedge clk);
    words.delete();
    expected.delete();
    credits = HVF_POOL_WORDS;
    credit_due.delete();
    sb_sent = 0;
    sb_taken = 0;
    words_left_in_sb = 0;
    make_job(32, 4, 0, -1, 15, 0, 1'b0);
    begin
      automatic word_t w = words.pop_front();
      take_credit(w);
      words_left_in_sb = w.words - 1;
      if (w.sb_end) sb_sent++;
      send(w);
    end
    rst_n = 1'b1;
    in_reset = 1'b0;
    for (int index = 0; index < 8; index++) make_job(random_sb_ch(4), 4, 10, -1, 15, 0, 1'b0);
    wait_drained(400000);

    // tails: one-word subbands back to back, each with another width than the one before
    ready_pct = 100;
    idle_pct  = 0;
    for (int index = 0; index < 8; index++) make_job(32, 8, 0, -1, 10, 20, 1'b0, 1'b1);
    make_job(64, 4, 0, -1, 10, 20, 1'b0, 1'b1);
    make_job(256, 4, 0, -1, 10, 20, 1'b0, 1'b1);
    wait_drained(200000);

    // tails with tokens, drops and output backpressure
    for (int phase = 0; phase < 2; phase++) begin
      ready_pct = (phase == 0) ? 90 : 40;
      idle_pct  = (phase == 0) ? 0 : 20;
      for (int index = 0; index < 12; index++) begin
        automatic int subbands = 4 + int'($urandom % 5);
        automatic int sb_ch = random_sb_ch(subbands);
        automatic int drop_at = (($urandom % 6) == 0) ? int'($urandom % subbands) : -1;
        make_job(sb_ch, subbands, 15, drop_at, 15, 10, 1'b0, 1'b1);
      end
      wait_drained(600000);
    end

    // on and tail filling the largest window at full scale
    fill_tables(0);
    for (int e = 0; e < HVF_BEAMS * GAIN_GROUPS; e++) begin
      tbl_gain[0][e] = '1;
      tbl_gain[1][e] = '1;
    end
    set_mult(0, 65535);
    set_mult(1, 65535);
    ready_pct  = 80;
    linear_pct = 0;
    make_job(1024, HVF_CH_MAX / 1024, 0, -1, 0, 100, 1'b1, 1'b1);
    make_job(256, 4, 0, -1, 50, 50, 1'b1, 1'b1);
    linear_pct = 100;
    make_job(1024, HVF_CH_MAX / 1024, 0, -1, 0, 100, 1'b1, 1'b1);
    make_job(256, 4, 0, -1, 50, 50, 1'b1, 1'b1);
    linear_pct = 50;
    wait_drained(200000);

    // arrival boundaries with another tail on every other subband, and W = 1 or 2 from a tail
    for (int e = 0; e < HVF_BEAMS * GAIN_GROUPS; e++) begin
      tbl_gain[0][e] = 1;
      tbl_gain[1][e] = 1;
    end
    idle_pct = 10;
    make_boundary_job(0, 8, 2, 1, 1, 1'b0, 0, 0, 3);
    make_boundary_job(1, 8, 3, 2, 2, 1'b1, 100, 5, 1);
    make_boundary_job(0, 9, 4, 2, 3, 1'b1, 301, 2, 9);
    make_boundary_job(1, 9, 5, 3, 4, 1'b0, 767, 7, 0);
    make_boundary_job(0, 10, 3, 16, 16, 1'b1, 512, 0, 12);
    make_boundary_job(1, 10, 6, 4, 4, 1'b0, 1000, 3, 2);
    make_boundary_job(0, 11, 1, 2, 2, 1'b0, 0, 0, 1);
    make_boundary_job(1, 11, 1, 3, 2, 1'b1, 0, 0, 1);
    make_boundary_job(0, 12, 1, 2, 3, 1'b1, 200, 1, 2);
    make_boundary_job(1, 12, 2, 1, 2, 1'b0, 383, 1, 0);
    wait_drained(200000);
    fill_edges();

    if (words.size() != 0 || expected.size() != 0) begin
      errors++;
      $error("%0d words and %0d results left over", words.size(), expected.size());
    end
    if (masked_seen == 0 || thresh_masked == 0 || negative_x == 0 || stalls_with_pool_full == 0)
    begin
      errors++;
      $error("coverage hole: %0d masked, %0d over threshold, %0d negative x, %0d pool stalls",
             masked_seen, thresh_masked, negative_x, stalls_with_pool_full);
    end
    if (arrival_set == 0 || arrival_clear == 0 || arrival_by_margin == 0 ||
        arrival_by_window == 0 || negative_t == 0 || edge_zero_measured == 0 ||
        edge_wide_measured == 0) begin
      errors++;
      $error({"coverage hole: ARRIVAL %0d set, %0d clear, %0d by compare, %0d by window, ",
              "%0d negative T, %0d measured with E = 0, %0d with E >= 128 W"}, arrival_set,
               arrival_clear, arrival_by_margin, arrival_by_window, negative_t, edge_zero_measured,
               edge_wide_measured);
    end
    if (boundary_seen[0] < 12 || boundary_seen[1] < 12 || boundary_seen[2] < 12 ||
        forced_seen[0] == 0 || forced_seen[1] == 0 || forced_seen[2] == 0) begin
      errors++;
      $error({"coverage hole: boundary %0d equal, %0d above, %0d below, W = 1 %0d nearest ",
              "%0d linear, W = 2 linear %0d"}, boundary_seen[0], boundary_seen[1],
               boundary_seen[2], forced_seen[0], forced_seen[1], forced_seen[2]);
    end
    $display("ARRIVAL: %0d set (%0d by compare, %0d by window), %0d clear, %0d negative T",
             arrival_set, arrival_by_margin, arrival_by_window, arrival_clear, negative_t);
    $display("boundary: %0d equal, %0d above, %0d below", boundary_seen[0], boundary_seen[1],
             boundary_seen[2]);
    $display("largest |T| has %0d bits, T is %0d bits signed", t_bits_max, HVF_T_W);
    if (linear_results == 0 || p_nonzero == 0 || p_masked_h == 0 || h_peak_kept == 0) begin
      errors++;
      $error("coverage hole: %0d linear subbands, %0d with P, %0d masked with h, %0d peak h",
             linear_results, p_nonzero, p_masked_h, h_peak_kept);
    end
    $display("%0d linear subbands, %0d with nonzero P", linear_results, p_nonzero);
    if (tail_results < 100 || tail_changes < 100 || tail_tokens == 0 || tail_widest == 0 ||
        tail_boundary_seen[0] < 6 || tail_boundary_seen[1] < 6 || tail_boundary_seen[2] < 6 ||
        tail_forced == 0 || tail_compare_two == 0) begin
      errors++;
      $error({"coverage hole: tails on %0d subbands, %0d tokens, %0d changes, %0d at the ",
              "largest window, boundary %0d %0d %0d, W = 2 from a tail %0d forced %0d compared"},
               tail_results, tail_tokens, tail_changes, tail_widest, tail_boundary_seen[0],
               tail_boundary_seen[1], tail_boundary_seen[2], tail_forced, tail_compare_two);
    end
    $display("tails: %0d subbands, %0d tokens, %0d changes, boundary %0d %0d %0d", tail_results,
             tail_tokens, tail_changes, tail_boundary_seen[0], tail_boundary_seen[1],
             tail_boundary_seen[2]);
    $display("%0d subbands checked, %0d masked subbands, %0d channels over threshold",
             results_checked, masked_seen, thresh_masked);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
