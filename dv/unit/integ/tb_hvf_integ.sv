module tb_hvf_integ;

  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int RANDOM_JOBS = 60;
  localparam int JOBS_BEFORE_RESET = 25;

  typedef struct {
    logic                    slot;
    logic [HVF_SB_W-1:0]     sb;
    logic [HVF_ROWOFF_W-1:0] row;
    logic [HVF_SBGRP_W-1:0]  group;
    logic [HVF_GROUP_W-1:0]  chgroup;
    logic                    first;
    logic                    last;
    logic                    sb_end;
    logic                    token;
    logic [HVF_FLAGS_W-1:0]  flags;
    logic [HVF_REASON_W-1:0] drop;
    logic                    job_end;
    logic [HVF_BEAT_W-1:0]   data;
    logic [HVF_WIN_W-1:0]    tail;
    int                      job;
  } beat_t;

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
    logic                    slot;
  } word_t;

  typedef struct {
    logic [HVF_JOB_W-1:0] desc;
    int                   delay[HVF_CH_MAX];
    int                   frac[HVF_CH_MAX];
    logic                 slot;
  } job_t;

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b1;

  logic                    fch_bt_valid = 1'b0;
  logic                    fch_bt_slot = 1'b0;
  logic [    HVF_SB_W-1:0] fch_bt_sb = '0;
  logic [HVF_ROWOFF_W-1:0] fch_bt_row = '0;
  logic [ HVF_SBGRP_W-1:0] fch_bt_group = '0;
  logic [ HVF_GROUP_W-1:0] fch_bt_chgroup = '0;
  logic                    fch_bt_first = 1'b0;
  logic                    fch_bt_last = 1'b0;
  logic                    fch_bt_sb_end = 1'b0;
  logic                    fch_bt_token = 1'b0;
  logic [ HVF_FLAGS_W-1:0] fch_bt_flags = '0;
  logic [HVF_REASON_W-1:0] fch_bt_drop = '0;
  logic                    fch_bt_job_end = 1'b0;
  logic [  HVF_BEAT_W-1:0] fch_bt_data = '0;
  logic [   HVF_WIN_W-1:0] fch_bt_tail = '0;
  logic [ 2*HVF_JOB_W-1:0] dly_slot_job = '0;
  logic [ HVF_DWORD_W-1:0] dly_rd_data = '0;
  wire                     int_dly_rd_en;
  wire                     int_dly_rd_slot;
  wire  [ HVF_GROUP_W-1:0] int_dly_rd_group;
  wire                     int_slot_free;
  wire                     int_slot_free_id;
  wire                     int_fw_valid;
  wire  [ HVF_FWORD_W-1:0] int_fw_data;
  wire  [    HVF_SB_W-1:0] int_fw_sb;
  wire  [ HVF_SBGRP_W-1:0] int_fw_group;
  wire                     int_fw_sb_end;
  wire                     int_fw_token;
  wire  [ HVF_FLAGS_W-1:0] int_fw_flags;
  wire  [HVF_REASON_W-1:0] int_fw_drop;
  wire                     int_fw_job_end;
  wire  [   HVF_JOB_W-1:0] int_fw_job;
  wire  [   HVF_WIN_W-1:0] int_fw_tail;

  hvf_integ dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .fch_bt_valid    (fch_bt_valid),
      .fch_bt_slot     (fch_bt_slot),
      .fch_bt_sb       (fch_bt_sb),
      .fch_bt_row      (fch_bt_row),
      .fch_bt_group    (fch_bt_group),
      .fch_bt_chgroup  (fch_bt_chgroup),
      .fch_bt_first    (fch_bt_first),
      .fch_bt_last     (fch_bt_last),
      .fch_bt_sb_end   (fch_bt_sb_end),
      .fch_bt_token    (fch_bt_token),
      .fch_bt_flags    (fch_bt_flags),
      .fch_bt_drop     (fch_bt_drop),
      .fch_bt_job_end  (fch_bt_job_end),
      .fch_bt_data     (fch_bt_data),
      .fch_bt_tail     (fch_bt_tail),
      .dly_slot_job    (dly_slot_job),
      .dly_rd_data     (dly_rd_data),
      .int_dly_rd_en   (int_dly_rd_en),
      .int_dly_rd_slot (int_dly_rd_slot),
      .int_dly_rd_group(int_dly_rd_group),
      .int_slot_free   (int_slot_free),
      .int_slot_free_id(int_slot_free_id),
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
      .int_fw_tail     (int_fw_tail)
  );

  always #5 clk = ~clk;

  int    errors = 0;
  int    cycle = 0;
  int    words_checked = 0;
  int    tokens_checked = 0;
  int    forwards_near = 0;
  int    frees_seen = 0;
  int    jobs_made = 0;
  beat_t beats[$];
  word_t expected[$];
  job_t  jobs[int];
  logic  slot_busy[2] = '{1'b0, 1'b0};
  logic  slot_junk[2] = '{1'b0, 1'b0};
  int    slot_delay[2][HVF_CH_MAX];
  int    slot_frac[2][HVF_CH_MAX];
  logic  in_reset = 1'b0;

  // linear-mode cases reached by the data: edge samples at f = 0, 1, 128 and 255 (lag 0 and lag
  // on), on = 1, first row of the moved post-flank, and h on every lane
  int    edge_hits[4][2] = '{default: 0};
  int    on_one_words = 0;
  int    post_moved = 0;
  int    linear_words = 0;
  int    nearest_words = 0;
  logic  h_lane_seen[HVF_LANES] = '{default: 1'b0};

  // moment cases: words by window (on = 1, 2, 3 and the largest) and mode, and the signs of M
  localparam int ON_CLASSES = 4;
  int    moment_words[ON_CLASSES][2] = '{default: 0};
  int    moment_edges[4][ON_CLASSES] = '{default: 0};
  int    moment_positive = 0;
  int    moment_negative = 0;
  longint moment_largest = 0;

  // the bank's SCALE table (16 fractional bits) for the tails of the jobs made next
  int    scale_table[HVF_SB_MAX] = '{default: 0};

  // tail cases: words with a tail by width class and mode, W = 2 from on 1 and a tail of 1 in
  // linear mode, and subbands whose width differs from the one before
  int    tail_words[ON_CLASSES][2] = '{default: 0};
  int    linear_two_from_tail = 0;
  int    width_changes = 0;

  // one-beat subbands at back-to-back rows: beats, cycles and forwarded updates of the phase
  bit    rate_phase = 1'b0;
  int    rate_beats = 0;
  int    rate_chained = 0;
  int    rate_forwards = 0;
  longint rate_first_cycle = -1;
  longint rate_last_cycle = -1;

  // every word leaves a fixed time after the beat that ends it, so the integrator never stalls
  longint word_due[$];
  longint latency_first = -1;

  // watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles, %0d beats and %0d words left", cycle, beats.size(),
             expected.size());
      $finish;
    end
  end

  // delay ram of hvf_delay: one cycle, junk when not read
  always @(posedge clk) begin
    if (int_dly_rd_en) begin
      for (int lane = 0; lane < HVF_LANES; lane++) begin
        automatic int ch = int'(int_dly_rd_group) * HVF_LANES + lane;
        dly_rd_data[lane*HVF_DENTRY_W+HVF_DENT_ROWS_LSB+:HVF_DELAY_W] <=
            HVF_DELAY_W'(slot_delay[int_dly_rd_slot][ch]);
        dly_rd_data[lane*HVF_DENTRY_W+HVF_DENT_FRAC_LSB+:HVF_DFRAC_W] <=
            HVF_DFRAC_W'(slot_frac[int_dly_rd_slot][ch]);
      end
    end else begin
      for (int part = 0; part < HVF_DWORD_W / 32; part++) dly_rd_data[part*32+:32] <= $urandom;
    end
  end

  function automatic logic [HVF_JOB_W-1:0] random_desc();
    logic [HVF_JOB_W+31:0] bits;
    for (int part = 0; part <= HVF_JOB_W / 32; part++) bits[part*32+:32] = $urandom;
    return bits[HVF_JOB_W-1:0];
  endfunction

  // fractions of a linear-mode job
  localparam int FRAC_RANDOM = 0;
  localparam int FRAC_EDGES = 1;
  localparam int FRAC_EDGE_VALUES[4] = '{0, 1, 128, 255};

  // edge values by lane, turning with the job so every lane sees each of them
  function automatic int pick_frac(input int kind, input int ch, input int index);
    if (kind == FRAC_EDGES) return FRAC_EDGE_VALUES[(ch+index)%4];
    if (($urandom % 4) == 0) return FRAC_EDGE_VALUES[$urandom%4];
    return int'($urandom % 256);
  endfunction

  // data of a job: random, full scale, or full scale only where the moment weight is positive
  // (late) or negative (early), which gives the largest |M| of the window
  localparam int DATA_RANDOM = 0;
  localparam int DATA_FULL = 1;
  localparam int DATA_LATE = 2;
  localparam int DATA_EARLY = 3;

  // moment weight of lag p written from the integration formula, W being the on-pulse width
  function automatic longint moment_weight(input int p, input int width, input int f,
                                           input bit linear);
    longint weight = 256;
    if (linear && p == 0) weight = 256 - f;
    else if (linear && p == width) weight = f;
    return weight * (2 * p - width + 1) - ((p >= 1) ? 2 * longint'(f) : 0);
  endfunction

  function automatic int on_class(input int width);
    if (width == HVF_WIN_MAX) return 3;
    if (width <= 3) return width - 1;
    return -1;
  endfunction

  // tail of a subband, rounded up from the entry's tail times the subband's scale
  function automatic int subband_tail(input int tail, input int sb);
    return int'((longint'(tail) * scale_table[sb] + 65535) >>> 16);
  endfunction

  // the weights of a window sum to zero, alone and times a, and stay within 256 (on - 1)
  task automatic check_moment_weights(input int on, input int f, input bit linear);
    longint sum = 0;
    longint sum_a = 0;
    for (int p = 0; p < on + (linear ? 1 : 0); p++) begin
      longint t = moment_weight(p, on, f, linear);
      longint a = 256;
      if (linear && p == 0) a = 256 - f;
      else if (linear && p == on) a = f;
      sum += t;
      sum_a += a * t;
      if (t > 256 * longint'(on - 1) || t < -256 * longint'(on - 1)) begin
        errors++;
        $error("moment weight %0d at on %0d f %0d p %0d out of range", t, on, f, p);
      end
    end
    if (sum != 0 || sum_a != 0) begin
      errors++;
      $error("moment weights at on %0d f %0d linear %b sum to %0d and %0d", on, f, linear, sum,
             sum_a);
    end
  endtask

  function automatic void note_edge(input int f, input bit at_end);
    foreach (FRAC_EDGE_VALUES[value]) begin
      if (f == FRAC_EDGE_VALUES[value]) edge_hits[value][at_end]++;
    end
  endfunction

  // one job of beats as the fetch releases them, and its expected words
  task automatic make_job(input int groups_per_sb, input int subbands, input int on, input int pre,
                          input int post, input int guard, input int delay_base,
                          input int delay_spread, input int token_pct, input int drop_at,
                          input int flag_pct, input int data_kind, input bit linear = 1'b0,
                          input int frac_kind = FRAC_RANDOM, input int tail = 0);
    job_t                    job;
    int                      index = jobs_made;
    int                      width_before = -1;
    logic [  HVF_WENT_W-1:0] win;
    logic [ HVF_FLAGS_W-1:0] sb_flags;
    logic [HVF_REASON_W-1:0] drop_now;
    logic [HVF_REASON_W-1:0] drop_seen;
    jobs_made++;
    job.slot = index[0];
    job.desc = random_desc();
    win = '0;
    win[HVF_WENT_ON_LSB+:HVF_WIN_W] = HVF_WIN_W'(on);
    win[HVF_WENT_PRE_LSB+:HVF_WIN_W] = HVF_WIN_W'(pre);
    win[HVF_WENT_POST_LSB+:HVF_WIN_W] = HVF_WIN_W'(post);
    win[HVF_WENT_GUARD_LSB+:HVF_GUARD_W] = HVF_GUARD_W'(guard);
    win[HVF_WENT_TAIL_LSB+:HVF_WIN_W] = HVF_WIN_W'(tail);
    if (on + tail > HVF_WIN_MAX) begin
      errors++;
      $error("job %0d: on %0d and tail %0d make no valid window entry", index, on, tail);
    end
    job.desc[HVF_JOB_WIN_LSB+:HVF_WENT_W] = win;
    job.desc[HVF_JOB_DMODE_LSB] = linear ? HVF_DELAY_LINEAR : HVF_DELAY_NEAREST;
    for (int ch = 0; ch < HVF_CH_MAX; ch++) begin
      job.delay[ch] = delay_base + ((delay_spread > 0) ? int'($urandom % (delay_spread + 1)) : 0);
      job.frac[ch]  = linear ? pick_frac(frac_kind, ch, index) : 0;
    end
    drop_seen = '0;
    for (int sb = 0; sb < subbands; sb++) begin
      longint son                              [HVF_SBGRP_MAX][HVF_LANES];
      longint s1                               [HVF_SBGRP_MAX][HVF_LANES];
      longint s2                               [HVF_SBGRP_MAX][HVF_LANES];
      longint h                                [HVF_SBGRP_MAX][HVF_LANES];
      longint mom                              [HVF_SBGRP_MAX][HVF_LANES];
      int     dmin = 1 << 30;
      int     dmax = 0;
      int     first_row;
      int     last_row;
      bit     token;
      int     sb_tail = subband_tail(tail, sb);
      int     width = on + sb_tail;
      int     span = width + (linear ? 1 : 0);
      if (width_before >= 0 && width != width_before) width_changes++;
      width_before = width;
      drop_now = (drop_at >= 0 && sb >= drop_at) ? HVF_DROP_GENERATION : HVF_DROP_NONE;
      token = (drop_at >= 0 && sb > drop_at) || (int'($urandom % 100) < token_pct);
      sb_flags = '0;
      for (int g = 0; g < groups_per_sb; g++) begin
        for (int lane = 0; lane < HVF_LANES; lane++) begin
          int d = job.delay[(sb*groups_per_sb+g)*HVF_LANES+lane];
          int f = job.frac[(sb*groups_per_sb+g)*HVF_LANES+lane];
          son[g][lane] = 0;
          s1[g][lane]  = 0;
          s2[g][lane]  = 0;
          mom[g][lane] = 0;
          h[g][lane]   = longint'(f) * (256 - f);
          if (d < dmin) dmin = d;
          if (d > dmax) dmax = d;
        end
      end
      first_row = dmin - pre - guard;
      last_row  = dmax + span + guard + post - 1;
      if (token) begin
        beat_t b;
        word_t w;
        b.slot = job.slot;
        b.sb = HVF_SB_W'(sb);
        b.row = '0;
        b.group = '0;
        b.chgroup = HVF_GROUP_W'(sb * groups_per_sb);
        b.first = 1'b1;
        b.last = 1'b1;
        b.sb_end = 1'b1;
        b.token = 1'b1;
        b.flags = (drop_now == HVF_DROP_NONE) ? HVF_FLAGS_W'(1 << HVF_FLAG_GAP) : '0;
        b.drop = drop_now;
        b.job_end = (sb == subbands - 1);
        for (int part = 0; part < HVF_BEAT_W / 32; part++) b.data[part*32+:32] = $urandom;
        b.tail = HVF_WIN_W'(sb_tail);
        b.job  = index;
        beats.push_back(b);
        if (drop_seen == '0) drop_seen = b.drop;
        w.data = '0;
        w.sb = b.sb;
        w.group = '0;
        w.sb_end = 1'b1;
        w.token = 1'b1;
        w.flags = b.flags;
        w.drop = drop_seen;
        w.job_end = b.job_end;
        w.job = job.desc;
        w.tail = b.tail;
        w.slot = job.slot;
        expected.push_back(w);
        continue;
      end
      for (int row = first_row; row <= last_row; row++) begin
        for (int g = 0; g < groups_per_sb; g++) begin
          beat_t b;
          b.slot = job.slot;
          b.sb = HVF_SB_W'(sb);
          b.row = HVF_ROWOFF_W'(row);
          b.group = HVF_SBGRP_W'(g);
          b.chgroup = HVF_GROUP_W'(sb * groups_per_sb + g);
          b.first = (row == first_row);
          b.last = (row == last_row);
          b.sb_end = b.last && (g == groups_per_sb - 1);
          b.token = 1'b0;
          b.flags = (int'($urandom % 1000) < flag_pct) ? HVF_FLAGS_W'(1 << ($urandom % 3)) : '0;
          b.drop = drop_now;
          b.job_end = b.sb_end && (sb == subbands - 1);
          for (int part = 0; part < HVF_BEAT_W / 32; part++) b.data[part*32+:32] = $urandom;
          if (data_kind == DATA_FULL) b.data = '1;
          if (data_kind == DATA_LATE || data_kind == DATA_EARLY) begin
            for (int lane = 0; lane < HVF_LANES; lane++) begin
              int p = row - job.delay[(sb*groups_per_sb+g)*HVF_LANES+lane];
              if (p >= 0 && p < span) begin
                bit late = (2 * p - width + 1 > 0);
                bit early = (2 * p - width + 1 < 0);
                bit high = (data_kind == DATA_LATE) ? late : early;
                b.data[lane*HVF_SAMPLE_W+:HVF_SAMPLE_W] = high ? '1 : '0;
              end
            end
          end
          b.tail = HVF_WIN_W'(sb_tail);
          b.job  = index;
          beats.push_back(b);
          sb_flags |= b.flags;
          if (drop_seen == '0) drop_seen = b.drop;
          for (int lane = 0; lane < HVF_LANES; lane++) begin
            int d = job.delay[(sb*groups_per_sb+g)*HVF_LANES+lane];
            int f = job.frac[(sb*groups_per_sb+g)*HVF_LANES+lane];
            int p = row - d;
            longint x = longint'(b.data[lane*HVF_SAMPLE_W+:HVF_SAMPLE_W]);
            if (p >= 0 && p < span) begin
              int weight = 256;
              if (linear && p == 0) weight = 256 - f;
              else if (linear && p == width) weight = f;
              son[g][lane] += x * weight;
              mom[g][lane] += x * moment_weight(p, width, f, linear);
              if (linear && (p == 0 || p == width)) begin
                note_edge(f, p == width);
                foreach (FRAC_EDGE_VALUES[value]) begin
                  if (f == FRAC_EDGE_VALUES[value] && on_class(width) >= 0) begin
                    moment_edges[value][on_class(width)]++;
                  end
                end
              end
            end else if ((p >= -(guard + pre) && p < -guard) ||
                         (p >= span + guard && p < span + guard + post)) begin
              s1[g][lane] += x;
              s2[g][lane] += x * x;
              if (linear && p == span + guard) post_moved++;
            end
          end
          if (b.last) begin
            word_t w;
            for (int lane = 0; lane < HVF_LANES; lane++) begin
              w.data[lane*HVF_FW_LANE_W+:HVF_FW_LANE_W] = {
                HVF_H_W'(h[g][lane]),
                HVF_MOM_W'(mom[g][lane]),
                HVF_SQS_W'(s2[g][lane]),
                HVF_OFS_W'(s1[g][lane]),
                HVF_ONS_W'(son[g][lane])
              };
            end
            if (linear && width == 1) on_one_words++;
            if (on_class(width) >= 0) moment_words[on_class(width)][linear]++;
            if (sb_tail > 0 && on_class(width) >= 0) tail_words[on_class(width)][linear]++;
            if (linear && on == 1 && sb_tail == 1) linear_two_from_tail++;
            for (int lane = 0; lane < HVF_LANES; lane++) begin
              if (mom[g][lane] > 0) moment_positive++;
              if (mom[g][lane] < 0) moment_negative++;
              if (mom[g][lane] > moment_largest) moment_largest = mom[g][lane];
              if (-mom[g][lane] > moment_largest) moment_largest = -mom[g][lane];
            end
            w.sb = b.sb;
            w.group = b.group;
            w.sb_end = b.sb_end;
            w.token = 1'b0;
            w.flags = sb_flags;
            w.drop = drop_seen;
            w.job_end = b.job_end;
            w.job = job.desc;
            w.tail = b.tail;
            w.slot = job.slot;
            expected.push_back(w);
          end
        end
      end
    end
    jobs[index] = job;
  endtask

  task automatic make_random_job();
    int groups_choice[3] = '{1, 2, 8};
    int groups = groups_choice[$urandom%3];
    int subbands = 1 + int'($urandom % 4);
    int on = 1 + int'($urandom % 6);
    int pre = int'($urandom % 5);
    int post = int'($urandom % 5);
    int guard = int'($urandom % 3);
    int base = int'($urandom % 40);
    int spread = int'($urandom % 5);
    int drop_at = -1;
    int token_pct = (($urandom % 4) == 0) ? 40 : 0;
    if (pre + post < 2) post = 2 - pre;
    if (($urandom % 8) == 0) drop_at = int'($urandom % subbands);
    // a far delay now and then, to reach the top of the row range
    if (($urandom % 10) == 0) base = 60000 + int'($urandom % 5000);
    make_job(groups, subbands, on, pre, post, guard, base, spread, token_pct, drop_at, 30,
             DATA_RANDOM, $urandom % 2);
  endtask

  // scales for the tails: a fixed pattern with 1.0, 0, 1/2 and the smallest step, or random
  localparam int SCALE_PATTERN[8] = '{'h10000, 0, 'h8000, 1, 'h5555, 'hffff, 'h4000, 'hc000};

  task automatic set_scales(input bit random_values);
    foreach (scale_table[sb]) begin
      if (!random_values) scale_table[sb] = SCALE_PATTERN[sb%8];
      else if (($urandom % 4) == 0) scale_table[sb] = SCALE_PATTERN[$urandom%8];
      else scale_table[sb] = int'($urandom % 'h10001);
    end
  endtask

  task automatic make_random_tail_job();
    int groups_choice[3] = '{1, 2, 8};
    int groups = groups_choice[$urandom%3];
    int subbands = 1 + int'($urandom % 4);
    int on = 1 + int'($urandom % 6);
    int tail = int'($urandom % 9);
    int pre = int'($urandom % 5);
    int post = int'($urandom % 5);
    int guard = int'($urandom % 3);
    int base = int'($urandom % 40);
    int spread = int'($urandom % 5);
    int drop_at = -1;
    int token_pct = (($urandom % 4) == 0) ? 40 : 0;
    if (pre + post < 2) post = 2 - pre;
    if (on + tail > HVF_WIN_MAX) tail = HVF_WIN_MAX - on;
    if (($urandom % 8) == 0) drop_at = int'($urandom % subbands);
    set_scales(1'b1);
    make_job(groups, subbands, on, pre, post, guard, base, spread, token_pct, drop_at, 30,
             DATA_RANDOM, $urandom % 2, FRAC_RANDOM, tail);
  endtask

  // driver: waits for the slot of each job, then releases its beats with random gaps
  int idle_pct = 20;
  int current_job = -1;

  task automatic drive_clear();
    fch_bt_valid   <= 1'b0;
    fch_bt_token   <= 1'b0;
    fch_bt_job_end <= 1'b0;
  endtask

  task automatic drive_one(input beat_t b);
    fch_bt_valid   <= 1'b1;
    fch_bt_slot    <= b.slot;
    fch_bt_sb      <= b.sb;
    fch_bt_row     <= b.row;
    fch_bt_group   <= b.group;
    fch_bt_chgroup <= b.chgroup;
    fch_bt_first   <= b.first;
    fch_bt_last    <= b.last;
    fch_bt_sb_end  <= b.sb_end;
    fch_bt_token   <= b.token;
    fch_bt_flags   <= b.flags;
    fch_bt_drop    <= b.drop;
    fch_bt_job_end <= b.job_end;
    fch_bt_data    <= b.data;
    fch_bt_tail    <= b.tail;
    // the rising edge that samples the beat, whether it is driven at a rising or a falling edge
    if (b.last) word_due.push_back(($time - 5) / 10 * 10 + 15);
  endtask

  // a slot's descriptor and delays hold from the job's first beat until its slot is freed
  function automatic bit try_start(input int index);
    logic slot = jobs[index].slot;
    if (slot_busy[slot]) return 1'b0;
    slot_busy[slot] = 1'b1;
    dly_slot_job[slot*HVF_JOB_W+:HVF_JOB_W] = jobs[index].desc;
    for (int ch = 0; ch < HVF_CH_MAX; ch++) begin
      slot_delay[slot][ch] = jobs[index].delay[ch];
      slot_frac[slot][ch]  = jobs[index].frac[ch];
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    // a freed slot holds junk until the driver loads it again; both happen in this block so
    // that a job started in the cycle its slot is freed keeps its descriptor
    for (int slot = 0; slot < 2; slot++) begin
      if (slot_junk[slot] && !slot_busy[slot]) begin
        dly_slot_job[slot*HVF_JOB_W+:HVF_JOB_W] = random_desc();
        slot_junk[slot] = 1'b0;
      end
    end
    if (in_reset) begin
      drive_clear();
    end else if (beats.size() > 0 && (int'($urandom % 100) >= idle_pct)) begin
      if (beats[0].job != current_job) begin
        if (try_start(beats[0].job)) begin
          current_job = beats[0].job;
          drive_one(beats.pop_front());
        end else begin
          drive_clear();
        end
      end else begin
        drive_one(beats.pop_front());
      end
    end else begin
      drive_clear();
    end
  end

  // monitor
  always @(posedge clk) begin
    if (rst_n && !in_reset) begin
      if (int_slot_free) begin
        frees_seen++;
        if (!(int_fw_valid && int_fw_job_end)) begin
          errors++;
          $error("slot %0d freed without a job-end word", int_slot_free_id);
        end
        if (!slot_busy[int_slot_free_id]) begin
          errors++;
          $error("slot %0d freed while not in use", int_slot_free_id);
        end
        slot_busy[int_slot_free_id] = 1'b0;
        slot_junk[int_slot_free_id] = 1'b1;
      end
      if (int_fw_valid) begin
        if (expected.size() == 0) begin
          errors++;
          $error("unexpected word sb %0d group %0d", int_fw_sb, int_fw_group);
        end else begin
          word_t w;
          w = expected.pop_front();
          words_checked++;
          if (w.token) tokens_checked++;
          else if (w.job[HVF_JOB_DMODE_LSB] == HVF_DELAY_LINEAR) linear_words++;
          else nearest_words++;
          check_latency();
          for (int lane = 0; lane < HVF_LANES; lane++) begin
            if (w.data[lane*HVF_FW_LANE_W+HVF_STATE_W+:HVF_H_W] != '0 &&
                int_fw_data === w.data) begin
              h_lane_seen[lane] = 1'b1;
            end
          end
          if (int_fw_data !== w.data) begin
            errors++;
            $error("word sb %0d group %0d: data differs", w.sb, w.group);
            for (int lane = 0; lane < HVF_LANES; lane++) begin
              if (int_fw_data[lane*HVF_FW_LANE_W+:HVF_FW_LANE_W] !==
                  w.data[lane*HVF_FW_LANE_W+:HVF_FW_LANE_W]) begin
                $display("  lane %0d: got %h expected %h", lane,
                         int_fw_data[lane*HVF_FW_LANE_W+:HVF_FW_LANE_W],
                         w.data[lane*HVF_FW_LANE_W+:HVF_FW_LANE_W]);
              end
            end
          end
          if ({int_fw_sb, int_fw_group, int_fw_sb_end, int_fw_token, int_fw_job_end} !==
              {w.sb, w.group, w.sb_end, w.token, w.job_end}) begin
            errors++;
            $error(
                "word tags sb %0d group %0d end %b token %b job_end %b, expected %0d %0d %b %b %b",
                int_fw_sb, int_fw_group, int_fw_sb_end, int_fw_token, int_fw_job_end, w.sb,
                w.group, w.sb_end, w.token, w.job_end);
          end
          if (int_fw_flags !== w.flags || int_fw_drop !== w.drop) begin
            errors++;
            $error("word sb %0d group %0d: flags %h drop %0d, expected %h %0d", w.sb, w.group,
                   int_fw_flags, int_fw_drop, w.flags, w.drop);
          end
          if (int_fw_job !== w.job) begin
            errors++;
            $error("word sb %0d group %0d: job descriptor differs", w.sb, w.group);
          end
          if (int_fw_tail !== w.tail) begin
            errors++;
            $error("word sb %0d group %0d: tail %0d, expected %0d", w.sb, w.group, int_fw_tail,
                   w.tail);
          end
          if (int_fw_job_end && int_slot_free_id !== w.slot) begin
            errors++;
            $error("job end on slot %0d, expected %0d", int_slot_free_id, w.slot);
          end
        end
      end
    end
  end

  task automatic check_latency();
    longint latency;
    if (word_due.size() == 0) begin
      errors++;
      $error("word with no beat that ends it");
      return;
    end
    latency = ($time - word_due.pop_front()) / 10;
    if (latency_first < 0) latency_first = latency;
    if (latency != latency_first) begin
      errors++;
      $error("word left %0d cycles after its last beat, the first word took %0d", latency,
             latency_first);
    end
  endtask

  // back-to-back hits on one state word
  always @(posedge clk) begin
    if (dut.int_fwd1_s5 || dut.int_fwd2_s5) forwards_near++;
  end

  always @(posedge clk) begin
    if (rate_phase && rst_n) begin
      if (fch_bt_valid) begin
        if (rate_first_cycle < 0) rate_first_cycle = $time / 10;
        rate_last_cycle = $time / 10;
        rate_beats++;
        if (!fch_bt_first && !fch_bt_token) rate_chained++;
      end
      if (dut.int_fwd1_s5) rate_forwards++;
    end
  end

  task automatic wait_drained(input int limit);
    int waited = 0;
    while ((beats.size() > 0 || expected.size() > 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
  endtask

  initial begin
    static int groups_choice[3] = '{1, 2, 8};
    foreach (FRAC_EDGE_VALUES[value]) begin
      for (int on = 1; on <= 5; on++) begin
        check_moment_weights(on, FRAC_EDGE_VALUES[value], 1'b1);
        check_moment_weights(on, 0, 1'b0);
      end
      check_moment_weights(HVF_WIN_MAX, FRAC_EDGE_VALUES[value], 1'b1);
    end
    check_moment_weights(HVF_WIN_MAX, 0, 1'b0);
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // every subband width at back-to-back rows, no gaps
    idle_pct = 0;
    for (int index = 0; index < 3; index++) begin
      make_job(groups_choice[index], 3, 2, 2, 1, 1, 5, 3, 0, -1, 0, DATA_RANDOM);
    end
    wait_drained(200000);

    // linear mode, the same widths back to back, edge fractions by lane, on = 1 and on = 3
    for (int index = 0; index < 3; index++) begin
      make_job(groups_choice[index], 3, 1, 2, 2, 1, 5, 3, 0, -1, 0, DATA_RANDOM, 1'b1, FRAC_EDGES);
      make_job(groups_choice[index], 2, 3, 1, 2, 0, 7, 2, 0, -1, 0, DATA_RANDOM, 1'b1, FRAC_EDGES);
    end
    // nearest mode at on = 1, 2 and 3
    for (int index = 0; index < 3; index++) begin
      make_job(groups_choice[index], 2, 1 + index, 2, 1, 1, 6, 3, 0, -1, 0, DATA_RANDOM);
    end
    // the largest whole-row delay, and delay 0
    make_job(2, 2, 2, 2, 2, 1, 65535 - 3, 3, 0, -1, 0, DATA_RANDOM, 1'b1, FRAC_EDGES);
    make_job(1, 2, 1, 1, 2, 0, 0, 0, 0, -1, 0, DATA_RANDOM, 1'b1, FRAC_EDGES);
    // nearest and linear jobs alternating on the two slots
    for (int index = 0; index < 4; index++) begin
      make_job(1, 2, 2, 1, 1, 1, 3, 2, 0, -1, 0, DATA_RANDOM, index[0], FRAC_RANDOM);
    end
    wait_drained(200000);

    // one-beat subbands with one delay at back-to-back rows in both modes: every row after the
    // first updates the word written in the cycle before, with no gap in the beats
    rate_phase = 1'b1;
    for (int index = 0; index < 8; index++) begin
      make_job(1, 4, 1 + index / 2, 2, 3, index / 2, 9, 0, 0, -1, 0, DATA_RANDOM, index[0],
               FRAC_EDGES);
    end
    wait_drained(200000);
    rate_phase = 1'b0;
    if (rate_beats == 0 || rate_last_cycle - rate_first_cycle + 1 != rate_beats) begin
      errors++;
      $error("beat rate: %0d beats over %0d cycles", rate_beats,
             rate_last_cycle - rate_first_cycle + 1);
    end
    if (rate_forwards != rate_chained) begin
      errors++;
      $error("beat rate: %0d rows forwarded from the cycle before, expected %0d", rate_forwards,
             rate_chained);
    end

    // random streams, before a reset in mid-traffic
    idle_pct = 20;
    for (int index = 0; index < JOBS_BEFORE_RESET; index++) begin
      if (index % 5 == 0) idle_pct = int'($urandom % 60);
      make_random_job();
    end
    while (beats.size() > 100) @(posedge clk);
    @(negedge clk);
    in_reset = 1'b1;
    rst_n = 1'b0;
    @(posedge clk);
    @(negedge clk);
    beats.delete();
    expected.delete();
    word_due.delete();
    slot_busy   = '{1'b0, 1'b0};
    current_job = -1;
    // the first beat after reset is sampled at the first edge with rst_n high
    make_job(1, 2, 3, 2, 2, 0, 4, 2, 0, -1, 0, DATA_RANDOM);
    void'(try_start(beats[0].job));
    current_job = beats[0].job;
    drive_one(beats.pop_front());
    rst_n = 1'b1;
    in_reset = 1'b0;
    for (int index = JOBS_BEFORE_RESET; index < RANDOM_JOBS; index++) begin
      if (index % 5 == 0) idle_pct = int'($urandom % 60);
      make_random_job();
    end
    wait_drained(1000000);

    // the largest window at full scale fills every sum, and full scale on one side of the
    // window's middle gives the largest moment of either sign
    idle_pct = 0;
    make_job(1, 2, HVF_WIN_MAX, HVF_WIN_MAX, HVF_WIN_MAX, 3, 10, 4, 0, -1, 0, DATA_FULL);
    make_job(2, 1, HVF_WIN_MAX, HVF_WIN_MAX, HVF_WIN_MAX, 0, 0, 0, 0, -1, 0, DATA_FULL);
    make_job(1, 2, HVF_WIN_MAX, HVF_WIN_MAX, HVF_WIN_MAX, 2, 10, 4, 0, -1, 0, DATA_FULL, 1'b1,
             FRAC_EDGES);
    make_job(2, 1, HVF_WIN_MAX, HVF_WIN_MAX, HVF_WIN_MAX, 0, 0, 0, 0, -1, 0, DATA_FULL, 1'b1,
             FRAC_RANDOM);
    make_job(1, 1, HVF_WIN_MAX, 1, 1, 0, 12, 0, 0, -1, 0, DATA_LATE);
    make_job(1, 1, HVF_WIN_MAX, 1, 1, 0, 12, 0, 0, -1, 0, DATA_EARLY);
    make_job(1, 2, HVF_WIN_MAX, 1, 1, 1, 12, 2, 0, -1, 0, DATA_LATE, 1'b1, FRAC_EDGES);
    make_job(1, 2, HVF_WIN_MAX, 1, 1, 1, 12, 2, 0, -1, 0, DATA_EARLY, 1'b1, FRAC_EDGES);
    wait_drained(1000000);

    // tails: the width changes at every subband boundary, in both modes and at every subband
    // width, with the beats back to back
    set_scales(1'b0);
    for (int index = 0; index < 6; index++) begin
      make_job(groups_choice[index%3], 4, 2, 2, 2, 1, 5, 3, 0, -1, 0, DATA_RANDOM, index >= 3,
               FRAC_EDGES, 5);
    end
    make_job(1, 4, 3, 1, 2, 0, 7, 2, 30, -1, 0, DATA_RANDOM, 1'b1, FRAC_RANDOM, 6);
    make_job(2, 4, 1, 2, 1, 2, 4, 4, 0, 2, 0, DATA_RANDOM, 1'b0, FRAC_RANDOM, 3);
    wait_drained(200000);

    // moment weights at W = 1, 2 and 3 and the largest W, reached through the tail; W = 2 from
    // on 1 and a tail of 1 in linear mode, and a tail under a scale of zero
    foreach (scale_table[sb]) scale_table[sb] = 'h10000;
    for (int mode = 0; mode < 2; mode++) begin
      make_job(1, 2, 1, 2, 2, 1, 5, 3, 0, -1, 0, DATA_RANDOM, mode[0], FRAC_EDGES, 1);
      make_job(2, 2, 1, 1, 2, 0, 6, 2, 0, -1, 0, DATA_RANDOM, mode[0], FRAC_EDGES, 2);
      make_job(1, 2, 2, 2, 1, 1, 4, 3, 0, -1, 0, DATA_RANDOM, mode[0], FRAC_EDGES, 1);
      make_job(1, 2, HVF_WIN_MAX - 3, 2, 2, 1, 10, 4, 0, -1, 0, DATA_FULL, mode[0], FRAC_EDGES, 3);
      make_job(1, 1, 1, 1, 1, 0, 12, 0, 0, -1, 0, DATA_LATE, mode[0], FRAC_EDGES, HVF_WIN_MAX - 1);
      make_job(1, 1, 1, 1, 1, 0, 12, 0, 0, -1, 0, DATA_EARLY, mode[0], FRAC_EDGES, HVF_WIN_MAX - 1);
    end
    foreach (scale_table[sb]) scale_table[sb] = 0;
    make_job(1, 2, 1, 2, 2, 1, 5, 3, 0, -1, 0, DATA_RANDOM, 1'b1, FRAC_EDGES, 7);
    wait_drained(1000000);

    // one-beat subbands at back-to-back rows whose tails differ from one subband to the next
    foreach (scale_table[sb]) scale_table[sb] = SCALE_PATTERN[(sb*3)%8];
    rate_beats = 0;
    rate_chained = 0;
    rate_forwards = 0;
    rate_first_cycle = -1;
    rate_phase = 1'b1;
    for (int index = 0; index < 8; index++) begin
      make_job(1, 4, 1 + index / 2, 2, 3, index / 2, 9, 0, 0, -1, 0, DATA_RANDOM, index[0],
               FRAC_EDGES, 1 + index);
    end
    wait_drained(200000);
    rate_phase = 1'b0;
    if (rate_beats == 0 || rate_last_cycle - rate_first_cycle + 1 != rate_beats) begin
      errors++;
      $error("beat rate with tails: %0d beats over %0d cycles", rate_beats,
             rate_last_cycle - rate_first_cycle + 1);
    end
    if (rate_forwards != rate_chained) begin
      errors++;
      $error("beat rate with tails: %0d rows forwarded from the cycle before, expected %0d",
             rate_forwards, rate_chained);
    end

    // random streams with tails and random scales
    for (int index = 0; index < RANDOM_JOBS / 2; index++) begin
      if (index % 5 == 0) idle_pct = int'($urandom % 60);
      make_random_tail_job();
    end
    wait_drained(1000000);

    if (beats.size() != 0 || expected.size() != 0) begin
      errors++;
      $error("%0d beats and %0d words left over", beats.size(), expected.size());
    end
    if (tokens_checked == 0 || forwards_near == 0 || frees_seen == 0) begin
      errors++;
      $error("coverage hole: %0d tokens, %0d forwarded reads, %0d slot frees", tokens_checked,
             forwards_near, frees_seen);
    end
    foreach (FRAC_EDGE_VALUES[value]) begin
      if (edge_hits[value][0] == 0 || edge_hits[value][1] == 0) begin
        errors++;
        $error("coverage hole: f = %0d at lag 0 %0d times, at lag on %0d times",
               FRAC_EDGE_VALUES[value], edge_hits[value][0], edge_hits[value][1]);
      end
    end
    foreach (h_lane_seen[lane]) begin
      if (!h_lane_seen[lane]) begin
        errors++;
        $error("coverage hole: no nonzero h checked on lane %0d", lane);
      end
    end
    if (on_one_words == 0 || post_moved == 0 || linear_words == 0 || nearest_words == 0) begin
      errors++;
      $error("coverage hole: %0d on = 1 words, %0d moved post-flank samples, %0d and %0d words",
             on_one_words, post_moved, linear_words, nearest_words);
    end
    for (int index = 0; index < ON_CLASSES; index++) begin
      if (moment_words[index][0] == 0 || moment_words[index][1] == 0) begin
        errors++;
        $error("coverage hole: on class %0d has %0d nearest and %0d linear words", index,
               moment_words[index][0], moment_words[index][1]);
      end
    end
    foreach (moment_edges[value, index]) begin
      if (moment_edges[value][index] == 0) begin
        errors++;
        $error("coverage hole: no edge sample at f = %0d in on class %0d", FRAC_EDGE_VALUES[value],
               index);
      end
    end
    for (int index = 1; index < ON_CLASSES; index++) begin
      if (tail_words[index][0] == 0 || tail_words[index][1] == 0) begin
        errors++;
        $error("coverage hole: width class %0d has %0d nearest and %0d linear words with a tail",
               index, tail_words[index][0], tail_words[index][1]);
      end
    end
    if (linear_two_from_tail == 0 || width_changes == 0) begin
      errors++;
      $error("coverage hole: %0d linear words of W = 2 from on 1, %0d width changes",
             linear_two_from_tail, width_changes);
    end
    if (moment_positive == 0 || moment_negative == 0) begin
      errors++;
      $error("coverage hole: %0d positive and %0d negative moments", moment_positive,
             moment_negative);
    end
    $display("%0d positive and %0d negative moments, largest |M| %0d", moment_positive,
             moment_negative, moment_largest);
    $display("%0d beats in %0d cycles at back-to-back rows, %0d forwarded from the cycle before",
             rate_beats, rate_last_cycle - rate_first_cycle + 1, rate_forwards);
    $display("%0d words checked, %0d tokens, %0d forwarded reads, %0d jobs", words_checked,
             tokens_checked, forwards_near, jobs_made);
    $display("%0d linear and %0d nearest words, latency %0d cycles for every word", linear_words,
             nearest_words, latency_first);
    $display("%0d subband width changes, %0d linear words of W = 2 from a tail", width_changes,
             linear_two_from_tail);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
