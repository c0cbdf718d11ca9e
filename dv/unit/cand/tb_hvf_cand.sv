module tb_hvf_cand;

  `include "hvf_params.vh"
  `include "hvf_defs.vh"

  localparam int WATCHDOG_CYCLES = 300000;
  localparam int DEPTH = 4096;
  localparam int MARGIN = 16;
  localparam int ADMIT_WINDOW = 40;
  localparam int DROP_LATENCY = 80;
  localparam int CLOCK_PERIOD = 10;
  localparam logic [3:0] KIND_JOB = 4'd0;

  logic                               clk = 1'b0;
  logic                               rst_n = 1'b1;

  // ports
  logic                               s_axis_cand_tvalid = 1'b0;
  logic                               s_axis_cand_tready;
  logic [             HVF_CAND_W-1:0] s_axis_cand_tdata = '0;
  logic                               cfg_enable = 1'b0;
  logic                               cfg_active_valid = 1'b0;
  logic                               cfg_active_bank = 1'b0;
  logic [             2*HVF_BP_W-1:0] cfg_bank_param;
  logic [2*HVF_WCODES*HVF_WENT_W-1:0] cfg_bank_win;
  logic [            HVF_DEPTH_W-1:0] cfg_ring_depth = HVF_DEPTH_W'(DEPTH);
  logic [                       15:0] cfg_margin = 16'(MARGIN);
  logic [                       31:0] cfg_age_tick = '0;
  logic [                       31:0] cfg_timeout = '1;
  logic                               cfg_intake_hold = 1'b0;
  logic                               cfg_gen_bump = 1'b0;
  logic                               ing_bc_valid = 1'b0;
  logic [             HVF_BEAM_W-1:0] ing_bc_beam = '0;
  logic                               ing_bc_started = 1'b0;
  logic [              HVF_SEQ_W-1:0] ing_bc_issued = '0;
  logic [              HVF_SEQ_W-1:0] ing_bc_committed = '0;
  logic [              HVF_SEQ_W-1:0] ing_bc_oldest = '0;
  logic [              HVF_SEQ_W-1:0] ing_bc_gen_start = '0;
  logic [            HVF_DEPTH_W-1:0] ing_bc_issued_slot = '0;
  logic [              HVF_GEN_W-1:0] ing_bc_gen = '0;
  logic [         HVF_RANGE_OP_W-1:0] ing_bc_range_op = '0;
  logic [            HVF_RANGE_W-1:0] ing_bc_range_idx = '0;
  logic [              HVF_SEQ_W-1:0] ing_bc_range_first = '0;
  logic [              HVF_SEQ_W-1:0] ing_bc_range_last = '0;
  logic ing_bc_range_clear = 1'b0;
  logic                               cnd_ref_take;
  logic [              HVF_EVT_W-1:0] cnd_evt;
  logic                               cnd_job_valid;
  logic                               cnd_job_ready = 1'b0;
  logic [              HVF_JOB_W-1:0] cnd_job;
  logic                               cnd_job_stale;
  logic                               cnd_drop_valid;
  logic                               cnd_drop_ready = 1'b0;
  logic [              HVF_JOB_W-1:0] cnd_drop_job;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  hvf_cand dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_cand_tvalid(s_axis_cand_tvalid),
      .s_axis_cand_tready(s_axis_cand_tready),
      .s_axis_cand_tdata (s_axis_cand_tdata),
      .cfg_enable        (cfg_enable),
      .cfg_active_valid  (cfg_active_valid),
      .cfg_active_bank   (cfg_active_bank),
      .cfg_bank_param    (cfg_bank_param),
      .cfg_bank_win      (cfg_bank_win),
      .cfg_ring_depth    (cfg_ring_depth),
      .cfg_margin        (cfg_margin),
      .cfg_age_tick      (cfg_age_tick),
      .cfg_timeout       (cfg_timeout),
      .cfg_intake_hold   (cfg_intake_hold),
      .cfg_gen_bump      (cfg_gen_bump),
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
      .cnd_ref_take      (cnd_ref_take),
      .cnd_evt           (cnd_evt),
      .cnd_job_valid     (cnd_job_valid),
      .cnd_job_ready     (cnd_job_ready),
      .cnd_job           (cnd_job),
      .cnd_job_stale     (cnd_job_stale),
      .cnd_drop_valid    (cnd_drop_valid),
      .cnd_drop_ready    (cnd_drop_ready),
      .cnd_drop_job      (cnd_drop_job)
  );

  int errors = 0;
  int cycle = 0;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: test still running after %0d cycles", cycle);
      $finish;
    end
  end

  // banks: C_MAX, epoch and window entries
  int bank_cmax[2];
  int bank_epoch[2];
  bit bank_linear[2];
  int win_on[2][HVF_WCODES];
  int win_pre[2][HVF_WCODES];
  int win_post[2][HVF_WCODES];
  int win_guard[2][HVF_WCODES];
  int win_tail[2][HVF_WCODES];
  int bank_smax[2];

  // the configuration unit presents an entry whose on + tail is too long with on 0
  function automatic int on_field(input int bank, input int w);
    if (win_tail[bank][w] != 0 && win_on[bank][w] + win_tail[bank][w] > HVF_WIN_MAX) return 0;
    return win_on[bank][w];
  endfunction

  always_comb begin
    cfg_bank_param = '0;
    cfg_bank_win   = '0;
    for (int b = 0; b < 2; b++) begin
      cfg_bank_param[b*HVF_BP_W+HVF_BP_VALID_LSB] = 1'b1;
      cfg_bank_param[b*HVF_BP_W+HVF_BP_EPOCH_LSB+:HVF_EPOCH_W] = HVF_EPOCH_W'(bank_epoch[b]);
      cfg_bank_param[b*HVF_BP_W+HVF_BP_CMAX_LSB+:HVF_CONST_W] = HVF_CONST_W'(bank_cmax[b]);
      cfg_bank_param[b*HVF_BP_W+HVF_BP_DMODE_LSB] = bank_linear[b];
      cfg_bank_param[b*HVF_BP_W+HVF_BP_SMAX_LSB+:HVF_SCALE_W] = HVF_SCALE_W'(bank_smax[b]);
      for (int w = 0; w < HVF_WCODES; w++) begin
        int base;
        base = (b * HVF_WCODES + w) * HVF_WENT_W;
        cfg_bank_win[base+HVF_WENT_ON_LSB+:HVF_WIN_W] = HVF_WIN_W'(on_field(b, w));
        cfg_bank_win[base+HVF_WENT_PRE_LSB+:HVF_WIN_W] = HVF_WIN_W'(win_pre[b][w]);
        cfg_bank_win[base+HVF_WENT_POST_LSB+:HVF_WIN_W] = HVF_WIN_W'(win_post[b][w]);
        cfg_bank_win[base+HVF_WENT_GUARD_LSB+:HVF_GUARD_W] = HVF_GUARD_W'(win_guard[b][w]);
        cfg_bank_win[base+HVF_WENT_TAIL_LSB+:HVF_WIN_W] = HVF_WIN_W'(win_tail[b][w]);
      end
    end
  end

  function automatic bit window_ok(input int bank, input int w);
    return win_on[bank][w] >= 1 && win_on[bank][w] <= HVF_WIN_MAX && win_pre[bank][w] <= HVF_WIN_MAX &&
        win_post[bank][w] <= HVF_WIN_MAX && win_pre[bank][w] + win_post[bank][w] >= 2 &&
        win_guard[bank][w] <= 1023 && win_on[bank][w] + win_tail[bank][w] <= HVF_WIN_MAX;
  endfunction

  // longest tail of a job, rounded up to whole rows
  function automatic int tail_max(input int bank, input int w);
    longint unsigned product;
    product = longint'(win_tail[bank][w]) * longint'(bank_smax[bank]);
    return int'((product + 65535) / 65536);
  endfunction

  // ring state per beam, announced on the broadcast
  bit beam_started[HVF_BEAMS];
  logic [31:0] beam_issued[HVF_BEAMS];
  logic [31:0] beam_committed[HVF_BEAMS];
  logic [31:0] beam_oldest[HVF_BEAMS];
  logic [31:0] beam_gen_start[HVF_BEAMS];
  logic [7:0] beam_gen[HVF_BEAMS];

  function automatic bit older(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] diff;
    diff = a - b;
    return diff[31];
  endfunction

  // candidates, keyed by host tag
  typedef struct {
    logic [5:0] beam;
    logic [31:0] seq;
    int dm;
    int wcode;
    int snr;
    logic [15:0] tag;
    int bank;
    bit active;
    bit enable;
    bit linear;
    int epoch;
    int intake;
    logic [3:0] static_reason;
    logic [31:0] first;
    logic [31:0] last;
    logic [7:0] gen;
    logic [HVF_WENT_W-1:0] win;
    bit gen_seen;
    longint moved_time;
    bit exp_seen;
    bit future_seen;
    bit ready_seen;
    logic [3:0] admit_reason;
    int crowd;
    bit done;
    int out_cycle;
    bit out_job;
    logic [3:0] out_reason;
  } cand_t;

  cand_t cands[int];
  int cand_order[$];
  int phase_first = 0;
  int next_tag = 1;
  int outstanding = 0;
  int jobs_out[$];
  int drops_out = 0;
  int intakes = 0;
  int cand_last_take = 0;
  longint cand_last_take_time = 0;

  function automatic logic [3:0] admission_reason(inout cand_t c);
    longint unsigned product;
    int dmax;
    int span;
    int xmax;
    if (!c.enable || !c.active) return HVF_DROP_DISABLED;
    if (c.beam >= 32 || !window_ok(c.bank, c.wcode)) return HVF_DROP_BAD_PARAM;
    // linear mode: D = D8 >> 8 with D8 rounded to 1/256 row, and one row more
    product = longint'(c.dm) * longint'(bank_cmax[c.bank]);
    if (c.linear) dmax = int'(((product + (64'd1 << 11)) >> 12) >> 8);
    else dmax = int'((product + (64'd1 << 19)) >> 20);
    xmax = tail_max(c.bank, c.wcode);
    c.first = c.seq - 32'(win_pre[c.bank][c.wcode] + win_guard[c.bank][c.wcode]);
    c.last = c.seq + 32'(dmax + win_on[c.bank][c.wcode] + xmax + int'(c.linear) +
                         win_guard[c.bank][c.wcode] + win_post[c.bank][c.wcode] - 1);
    if (dmax >= int'(cfg_ring_depth) || dmax >= 65536) return HVF_DROP_BAD_DM;
    span = dmax + win_on[c.bank][c.wcode] + xmax + int'(c.linear) + win_pre[c.bank][c.wcode] +
        win_post[c.bank][c.wcode] + 2 * win_guard[c.bank][c.wcode];
    if (span > int'(cfg_ring_depth) - int'(cfg_margin)) return HVF_DROP_TOO_LONG;
    return HVF_DROP_NONE;
  endfunction

  // pointer conditions of a candidate against its beam now
  function automatic void pointer_checks(input cand_t c, output bit gen_bad, output bit expired,
                                         output bit future, output bit ready);
    int b;
    logic [31:0] ahead;
    b = int'(c.beam[4:0]);
    gen_bad = !beam_started[b] || beam_gen[b] != c.gen || older(c.first, beam_gen_start[b]);
    expired = older(c.first, beam_oldest[b] + 32'(cfg_margin));
    ahead = c.last - beam_committed[b];
    future = !ahead[31] && ahead >= 32'(cfg_ring_depth);
    ready = older(c.last, beam_committed[b]);
  endfunction

  // intake
  logic [HVF_CAND_W-1:0] to_send[$];
  int valid_percent = 100;

  always @(posedge clk) begin
    if (!rst_n) begin
      // a candidate may wait through reset, to be offered in the first cycle after it
      s_axis_cand_tvalid <= to_send.size() > 0;
      if (to_send.size() > 0) s_axis_cand_tdata <= to_send[0];
    end else begin
      if (cnd_ref_take !== (s_axis_cand_tvalid && s_axis_cand_tready && cfg_active_valid))
        fail($sformatf(
             "cnd_ref_take %b at intake %b with active %b",
             cnd_ref_take,
             s_axis_cand_tvalid && s_axis_cand_tready,
             cfg_active_valid
             ));
      if (s_axis_cand_tvalid && s_axis_cand_tready) begin
        take_candidate(s_axis_cand_tdata);
        void'(to_send.pop_front());
      end
      if (!s_axis_cand_tvalid || s_axis_cand_tready) begin
        if (to_send.size() > 0 && ($urandom % 100) < valid_percent) begin
          s_axis_cand_tvalid <= 1'b1;
          s_axis_cand_tdata  <= to_send[0];
        end else begin
          s_axis_cand_tvalid <= 1'b0;
        end
      end
    end
  end

  task automatic take_candidate(input logic [HVF_CAND_W-1:0] data);
    cand_t c;
    bit gen_bad;
    bit expired;
    bit future;
    bit ready;
    c.seq = data[31:0];
    c.dm = int'(data[47:32]);
    c.wcode = int'(data[51:48]);
    c.beam = data[57:52];
    c.snr = int'(data[79:64]);
    c.tag = data[95:80];
    c.bank = int'(cfg_active_bank);
    c.active = cfg_active_valid;
    c.enable = cfg_enable;
    c.linear = bank_linear[c.bank];
    c.epoch = cfg_active_valid ? bank_epoch[c.bank] : 0;
    c.intake = cycle;
    c.win = cfg_bank_win[(c.bank*HVF_WCODES+c.wcode)*HVF_WENT_W+:HVF_WENT_W];
    c.first = '0;
    c.last = '0;
    c.static_reason = admission_reason(c);
    c.gen = beam_gen[c.beam[4:0]];
    c.done = 0;
    c.crowd = outstanding + 1;
    c.admit_reason = HVF_DROP_NONE;
    pointer_checks(c, gen_bad, expired, future, ready);
    c.gen_seen = gen_bad;
    c.moved_time = -1;
    c.exp_seen = expired;
    c.future_seen = future;
    c.ready_seen = ready;
    if (c.static_reason == HVF_DROP_NONE) begin
      if (gen_bad) c.admit_reason = HVF_DROP_GENERATION;
      else if (expired) c.admit_reason = HVF_DROP_EXPIRED;
      else if (future) c.admit_reason = HVF_DROP_FUTURE;
    end
    if (cands.exists(int'(c.tag))) fail($sformatf("tag %0d sent twice", c.tag));
    cands[int'(c.tag)] = c;
    cand_order.push_back(int'(c.tag));
    outstanding++;
    foreach (cands[tag])
      if (!cands[tag].done && cands[tag].crowd < outstanding) cands[tag].crowd = outstanding;
    intakes++;
  endtask

  // after a pointer change, note what each waiting candidate of the beam has seen
  task automatic note_beam(input int b);
    foreach (cands[tag]) begin
      if (!cands[tag].done && cands[tag].beam == 6'(b) && cands[tag].static_reason == HVF_DROP_NONE) begin
        bit gen_bad;
        bit expired;
        bit future;
        bit ready;
        pointer_checks(cands[tag], gen_bad, expired, future, ready);
        cands[tag].gen_seen |= gen_bad;
        if (beam_gen[b] != cands[tag].gen && cands[tag].moved_time < 0)
          cands[tag].moved_time = $time;
        cands[tag].exp_seen |= expired;
        cands[tag].ready_seen |= ready;
        if (cycle - cands[tag].intake <= ADMIT_WINDOW) cands[tag].future_seen |= future;
      end
    end
  endtask

  // outputs
  int job_ready_percent = 100;
  int drop_ready_percent = 100;
  bit job_offered = 1'b0;
  longint job_offer_time;
  int stale_jobs = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cnd_job_ready  <= 1'b0;
      cnd_drop_ready <= 1'b0;
      job_offered = 1'b0;
    end else begin
      cnd_job_ready  <= ($urandom % 100) < job_ready_percent;
      cnd_drop_ready <= ($urandom % 100) < drop_ready_percent;
      // the job was set valid at the edge before the one that first sees it
      if (cnd_job_valid && !job_offered) begin
        job_offered = 1'b1;
        job_offer_time = $time - CLOCK_PERIOD;
      end
      if (cnd_job_valid && cnd_job_ready) begin
        check_stale(cnd_job, cnd_job_stale);
        take_output(cnd_job, 1'b1);
        job_offered = 1'b0;
      end
      if (cnd_drop_valid && cnd_drop_ready) take_output(cnd_drop_job, 1'b0);
    end
  end

  // the unit answers for broadcasts up to the cycle before the job is offered: a change of the
  // beam's generation by then either dropped the job or marks it stale
  task automatic check_stale(input logic [HVF_JOB_W-1:0] desc, input bit stale);
    int tag;
    tag = int'(desc[HVF_JOB_TAG_LSB+:HVF_TAG_W]);
    if (!cands.exists(tag)) return;
    if (stale) stale_jobs++;
    if (stale && cands[tag].moved_time < 0)
      fail($sformatf("job tag %0d marked stale without a generation change", tag));
    if (!stale && cands[tag].moved_time >= 0 && cands[tag].moved_time <= job_offer_time)
      fail($sformatf(
           "job tag %0d offered at %0t after a generation change at %0t, without its stale mark",
           tag,
           job_offer_time,
           cands[tag].moved_time
           ));
  endtask

  task automatic take_output(input logic [HVF_JOB_W-1:0] desc, input bit is_job);
    int tag;
    logic [3:0] reason;
    tag = int'(desc[HVF_JOB_TAG_LSB+:HVF_TAG_W]);
    reason = desc[HVF_JOB_DROP_LSB+:HVF_REASON_W];
    if (!cands.exists(tag)) begin
      fail($sformatf("%s for unknown tag %0d", is_job ? "job" : "drop", tag));
      return;
    end
    if (cands[tag].done) begin
      fail($sformatf("second outcome for tag %0d", tag));
      return;
    end
    cands[tag].done = 1;
    cands[tag].out_cycle = cycle;
    cands[tag].out_job = is_job;
    cands[tag].out_reason = reason;
    outstanding--;
    if (is_job) jobs_out.push_back(tag);
    else drops_out++;
    check_fields(cands[tag], desc, is_job);
  endtask

  task automatic check_fields(input cand_t c, input logic [HVF_JOB_W-1:0] desc, input bit is_job);
    string who;
    who = $sformatf("%s tag %0d", is_job ? "job" : "drop", c.tag);
    if (desc[HVF_JOB_BEAM_LSB+:HVF_JOB_BEAM_W] !== c.beam) fail({who, ": beam"});
    if (desc[HVF_JOB_SEQ_LSB+:HVF_SEQ_W] !== c.seq) fail({who, ": sequence"});
    if (desc[HVF_JOB_DM_LSB+:HVF_DM_W] !== 16'(c.dm)) fail({who, ": DM code"});
    if (desc[HVF_JOB_WCODE_LSB+:HVF_WCODE_W] !== 4'(c.wcode)) fail({who, ": width code"});
    if (desc[HVF_JOB_SNR_LSB+:HVF_SNR_W] !== 16'(c.snr)) fail({who, ": S/N"});
    if (desc[HVF_JOB_EPOCH_LSB+:HVF_EPOCH_W] !== 8'(c.epoch))
      fail($sformatf(
           "%s: epoch %0d, expected %0d", who, desc[HVF_JOB_EPOCH_LSB+:HVF_EPOCH_W], c.epoch));
    if (desc[HVF_JOB_REF_LSB] !== c.active) fail({who, ": REF bit"});
    if (desc[HVF_JOB_DMODE_LSB] !== (c.active && c.linear))
      fail($sformatf("%s: delay mode %b, bank's %b", who, desc[HVF_JOB_DMODE_LSB], c.linear));
    if (c.active && desc[HVF_JOB_BANK_LSB] !== 1'(c.bank)) fail({who, ": bank"});
    if (desc[HVF_JOB_FLAGS_LSB+:HVF_FLAGS_W] !== '0) fail({who, ": flags set"});
    if (is_job) begin
      if (desc[HVF_JOB_DROP_LSB+:HVF_REASON_W] !== HVF_DROP_NONE) fail({who, ": drop reason set"});
      if (desc[HVF_JOB_GEN_LSB+:HVF_GEN_W] !== c.gen) fail({who, ": generation"});
      if (desc[HVF_JOB_FIRST_LSB+:HVF_SEQ_W] !== c.first || desc[HVF_JOB_LAST_LSB+:HVF_SEQ_W] !== c.last)
        fail($sformatf(
             "%s: rows %0d..%0d, expected %0d..%0d",
             who,
             desc[HVF_JOB_FIRST_LSB+:HVF_SEQ_W],
             desc[HVF_JOB_LAST_LSB+:HVF_SEQ_W],
             c.first,
             c.last
             ));
      if (desc[HVF_JOB_WIN_LSB+:HVF_WENT_W] !== c.win) fail({who, ": window entry"});
    end else if (desc[HVF_JOB_DROP_LSB+:HVF_REASON_W] == HVF_DROP_NONE) begin
      fail({who, ": no reason"});
    end
  endtask

  // event counters
  int evt_in = 0;
  int evt_admit = 0;
  int evt_dispatch = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      evt_in += int'(cnd_evt[HVF_EVT_CAND_IN]);
      evt_admit += int'(cnd_evt[HVF_EVT_CAND_ADMIT]);
      evt_dispatch += int'(cnd_evt[HVF_EVT_DISPATCH]);
      if ((cnd_evt & ~((32'd1 << HVF_EVT_CAND_IN) | (32'd1 << HVF_EVT_CAND_ADMIT) |
                       (32'd1 << HVF_EVT_DISPATCH))) != '0)
        fail($sformatf("unexpected event bits %h", cnd_evt));
    end
  end

  // broadcast driver
  task automatic announce(input int b);
    @(posedge clk);
    ing_bc_valid <= 1'b1;
    ing_bc_beam <= HVF_BEAM_W'(b);
    ing_bc_started <= beam_started[b];
    ing_bc_issued <= beam_issued[b];
    ing_bc_committed <= beam_committed[b];
    ing_bc_oldest <= beam_oldest[b];
    ing_bc_gen_start <= beam_gen_start[b];
    ing_bc_issued_slot <= HVF_DEPTH_W'($urandom);
    ing_bc_gen <= beam_gen[b];
    ing_bc_range_op <= HVF_RANGE_OP_W'($urandom_range(0, 2));
    ing_bc_range_idx <= HVF_RANGE_W'($urandom);
    ing_bc_range_first <= 32'($urandom);
    ing_bc_range_last <= 32'($urandom);
    @(posedge clk);
    ing_bc_valid <= 1'b0;
    note_beam(b);
  endtask

  task automatic set_beam(input int b, input logic [31:0] gen_start, input logic [31:0] oldest,
                          input logic [31:0] committed);
    beam_started[b] = 1'b1;
    beam_gen_start[b] = gen_start;
    beam_oldest[b] = oldest;
    beam_committed[b] = committed;
    beam_issued[b] = committed;
    announce(b);
  endtask

  task automatic restart_beam(input int b, input logic [31:0] seq);
    beam_gen[b] = beam_gen[b] + 8'd1;
    beam_gen_start[b] = seq;
    beam_oldest[b] = seq;
    beam_committed[b] = seq;
    beam_issued[b] = seq;
    announce(b);
  endtask

  // candidate helpers
  function automatic logic [HVF_CAND_W-1:0] cand_beat(input int beam, input logic [31:0] seq,
                                                      input int dm, input int wcode, input int snr);
    logic [HVF_CAND_W-1:0] beat;
    beat = {
      32'($urandom), 16'(next_tag), 16'(snr), 6'($urandom), 6'(beam), 4'(wcode), 16'(dm), seq
    };
    next_tag = (next_tag % 65535) + 1;
    return beat;
  endfunction

  task automatic send(input int beam, input logic [31:0] seq, input int dm, input int wcode,
                      input int snr);
    to_send.push_back(cand_beat(beam, seq, dm, wcode, snr));
  endtask

  task automatic wait_sent(input int limit);
    int waited;
    waited = 0;
    while ((to_send.size() > 0 || s_axis_cand_tvalid) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail("candidates not taken");
    repeat (16) @(posedge clk);
  endtask

  task automatic wait_done(input int limit);
    int waited;
    waited = 0;
    while ((to_send.size() > 0 || s_axis_cand_tvalid || outstanding > 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit)
      fail($sformatf("%0d candidates without an outcome after %0d cycles", outstanding, limit));
  endtask

  // outcome checks
  function automatic string outcome_name(input cand_t c);
    if (!c.done) return "nothing";
    if (c.out_job) return "a job";
    return $sformatf("drop reason %0d", c.out_reason);
  endfunction

  task automatic expect_outcome(input int tag, input bit job, input logic [3:0] reason);
    if (!cands.exists(tag)) begin
      fail($sformatf("tag %0d was never taken", tag));
    end else if (!cands[tag].done || cands[tag].out_job != job || (!job && cands[tag].out_reason != reason)) begin
      fail($sformatf(
           "tag %0d gave %s, expected %s",
           tag,
           outcome_name(
               cands[tag]
           ),
           job ? "a job" : $sformatf(
               "drop reason %0d", reason
           )
           ));
    end
  endtask

  // every candidate since the phase start, against what the admission model says
  task automatic check_admission(input bit strict);
    for (int i = phase_first; i < cand_order.size(); i++) begin
      cand_t c;
      c = cands[cand_order[i]];
      if (!c.done) begin
        fail($sformatf("tag %0d has no outcome", c.tag));
      end else if (c.static_reason != HVF_DROP_NONE) begin
        expect_outcome(int'(c.tag), 1'b0, c.static_reason);
      end else if (strict && c.admit_reason != HVF_DROP_NONE) begin
        expect_outcome(int'(c.tag), 1'b0, c.admit_reason);
      end else if (!plausible(c)) begin
        fail($sformatf("tag %0d gave %s, which its history does not allow", c.tag, outcome_name(c)
             ));
      end
    end
    phase_first = cand_order.size();
  endtask

  function automatic bit plausible(input cand_t c);
    if (c.out_job) return c.ready_seen;
    case (c.out_reason)
      HVF_DROP_GENERATION: return c.gen_seen;
      HVF_DROP_EXPIRED: return c.exp_seen;
      HVF_DROP_FUTURE: return c.future_seen;
      HVF_DROP_TIMEOUT: return (c.out_cycle - c.intake) >= int'(cfg_timeout);
      HVF_DROP_QUEUE_FULL, HVF_DROP_EVICTED: return c.crowd >= HVF_QUEUE;
      default: return 0;
    endcase
  endfunction

  task automatic check_events();
    if (evt_in != intakes) fail($sformatf("CAND_IN counted %0d of %0d intakes", evt_in, intakes));
    if (evt_dispatch != jobs_out.size())
      fail($sformatf("DISPATCH counted %0d of %0d jobs", evt_dispatch, jobs_out.size()));
  endtask

  // jobs since a mark, in output order
  task automatic expect_job_order(input int mark, input int tags[$]);
    if (jobs_out.size() - mark != tags.size()) begin
      fail($sformatf("%0d jobs since the mark, expected %0d", jobs_out.size() - mark, tags.size()));
      return;
    end
    foreach (tags[i]) begin
      if (jobs_out[mark+i] != tags[i]) begin
        fail($sformatf(
             "job %0d is tag %0d (S/N %0d), expected tag %0d (S/N %0d)",
             i,
             jobs_out[mark+i],
             cands[jobs_out[mark+i]].snr,
             tags[i],
             cands[tags[i]].snr
             ));
        return;
      end
    end
  endtask

  // queue model for phases without dispatch or pointer changes
  typedef struct {
    int tag;
    int snr;
    int order;
  } entry_t;

  entry_t model_queue[$];
  int model_order = 0;

  // admit into the model, or return the tag that leaves
  function automatic void model_admit(input int tag, input int snr, output int gone,
                                      output bit refused);
    int victim;
    gone = -1;
    refused = 0;
    if (model_queue.size() < HVF_QUEUE) begin
      model_queue.push_back('{tag, snr, model_order++});
      return;
    end
    victim = 0;
    foreach (model_queue[i]) begin
      if (model_queue[i].snr < model_queue[victim].snr ||
          (model_queue[i].snr == model_queue[victim].snr && model_queue[i].order > model_queue[victim].order))
        victim = i;
    end
    if (model_queue[victim].snr < snr) begin
      gone = model_queue[victim].tag;
      model_queue.delete(victim);
      model_queue.push_back('{tag, snr, model_order++});
    end else begin
      refused = 1;
    end
  endfunction

  function automatic void model_dispatch_order(output int tags[$]);
    entry_t sorted[$];
    sorted = model_queue;
    sorted.sort() with (-(longint'(item.snr) << 32) + longint'(item.order));
    tags.delete();
    foreach (sorted[i]) tags.push_back(sorted[i].tag);
  endfunction

  // stimulus
  task automatic set_windows();
    for (int b = 0; b < 2; b++) begin
      for (int w = 0; w < HVF_WCODES; w++) begin
        win_on[b][w] = $urandom_range(1, HVF_WIN_MAX < 64 ? HVF_WIN_MAX : 64);
        win_pre[b][w] = $urandom_range(1, HVF_WIN_MAX < 64 ? HVF_WIN_MAX : 64);
        win_post[b][w] = $urandom_range(1, HVF_WIN_MAX < 64 ? HVF_WIN_MAX : 64);
        win_guard[b][w] = $urandom_range(0, 40);
        win_tail[b][w] = 0;
      end
      // entry 0: on 16, pre 16, post 16, guard 8, so first = s - 24 and last = s + D + 39
      win_on[b][0] = 16;
      win_pre[b][0] = 16;
      win_post[b][0] = 16;
      win_guard[b][0] = 8;
      // entries 1 to 5 are invalid in one field each
      win_on[b][1] = 0;
      win_on[b][2] = HVF_WIN_MAX + 1;
      win_pre[b][3] = HVF_WIN_MAX + 1;
      win_post[b][4] = HVF_WIN_MAX + 1;
      win_pre[b][5] = 1;
      win_post[b][5] = 0;
      // entry 6 is the longest window, entry 7 the shortest
      win_on[b][6] = HVF_WIN_MAX;
      win_pre[b][6] = HVF_WIN_MAX;
      win_post[b][6] = HVF_WIN_MAX;
      win_guard[b][6] = 1023;
      win_on[b][7] = 1;
      win_pre[b][7] = 0;
      win_post[b][7] = 2;
      win_guard[b][7] = 0;
    end
  endtask

  task automatic reset_dut();
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    cands.delete();
    cand_order.delete();
    to_send.delete();
    jobs_out.delete();
    model_queue.delete();
    phase_first = 0;
    outstanding = 0;
    drops_out = 0;
    intakes = 0;
    evt_in = 0;
    evt_admit = 0;
    evt_dispatch = 0;
    clear_beams();
  endtask

  function automatic void clear_beams();
    for (int b = 0; b < HVF_BEAMS; b++) begin
      beam_started[b] = 0;
      beam_gen[b] = 0;
      beam_gen_start[b] = 0;
      beam_oldest[b] = 0;
      beam_committed[b] = 0;
      beam_issued[b] = 0;
    end
  endfunction

  task automatic standard_beams();
    for (int b = 0; b < HVF_BEAMS; b++) set_beam(b, 32'd1000, 32'd1000, 32'd5000);
  endtask

  // drop times after a pointer change
  task automatic expect_drop_by(input int tag, input logic [3:0] reason, input int event_cycle);
    expect_outcome(tag, 1'b0, reason);
    if (cands.exists(
            tag
        ) && cands[tag].done && cands[tag].out_cycle - event_cycle > DROP_LATENCY + 8)
      fail($sformatf(
           "tag %0d dropped %0d cycles after its cause", tag, cands[tag].out_cycle - event_cycle));
  endtask

  task automatic phase_intake_checks();
    int mark;
    // no bank, then a bank with the block disabled
    cfg_enable = 1'b0;
    cfg_active_valid = 1'b0;
    send(0, 32'd2000, 10, 0, 100);
    wait_sent(200);
    cfg_active_valid = 1'b1;
    send(0, 32'd2000, 10, 0, 100);
    wait_done(200);
    cfg_enable = 1'b1;
    standard_beams();
    beam_started[31] = 1'b0;
    announce(31);

    // one failing check each, then pairs that show the order
    send(32, 32'd2000, 10, 0, 100);
    send(63, 32'd2000, 10, 0, 100);
    for (int w = 1; w <= 5; w++) send(1, 32'd2000, 10, w, 100);
    send(1, 32'd2000, DEPTH, 0, 100);
    send(1, 32'd2000, 65535, 0, 100);
    send(1, 32'd2000, DEPTH - 64 - MARGIN + 1, 0, 100);
    send(1, 32'd2000, DEPTH - 64 - MARGIN, 0, 100);
    send(31, 32'd2000, 10, 0, 100);
    send(4, 32'd1010, 10, 0, 100);
    send(5, 32'd1030, 10, 0, 100);
    send(6, 32'd9000, 10, 0, 100);
    send(6, 32'd9100, 10, 0, 100);
    send(7, 32'd1010, DEPTH - 64 - MARGIN + 1, 0, 100);
    send(2, 32'd3000, 100, 0, 100);
    send(3, 32'd1040, 0, 7, 100);
    wait_sent(400);

    // wrapped sequence numbers
    set_beam(10, 32'hFFFF_F000, 32'hFFFF_F000, 32'h0000_0800);
    send(10, 32'hFFFF_FF00, 50, 0, 100);
    send(10, 32'hFFFF_F010, 5, 0, 100);
    send(10, 32'h0000_1000, 3000, 0, 100);
    wait_sent(200);

    // a margin beyond the depth refuses every window
    cfg_margin = 16'(DEPTH + 100);
    send(2, 32'd3000, 1, 7, 100);
    wait_sent(200);
    cfg_margin = 16'(MARGIN);

    // the waiting ones become ready
    mark = jobs_out.size();
    beam_committed[1] = 32'd7000;
    announce(1);
    beam_committed[6] = 32'd9100;
    announce(6);
    wait_done(2000);
    check_admission(1'b1);
  endtask

  task automatic phase_rate();
    int first_take;
    longint hold_time;
    int takes;
    int accepted;
    // back to back at the full rate
    valid_percent = 100;
    takes = intakes;
    for (int i = 0; i < 40; i++) send(40, 32'd2000, 10, 0, 100);
    while (intakes == takes) @(posedge clk);
    first_take = cycle;
    wait_sent(1000);
    $display("FIGURE cand_intake_interval %0.2f", real'(cand_last_take - first_take) / 39.0);
    if (cand_last_take - first_take > 4 * 39)
      fail($sformatf("40 candidates took %0d cycles", cand_last_take - first_take));

    // tready follows the hold a cycle late: the hold rises as the gap after an intake ends, so
    // one candidate is taken in its first cycle, and it waits for the end of the hold before its
    // checks
    for (int i = 0; i < 5; i++) send(40, 32'd2000, 10, 0, 100);
    do @(posedge clk); while (!(s_axis_cand_tvalid && s_axis_cand_tready));
    repeat (3) @(posedge clk);
    cfg_intake_hold <= 1'b1;
    hold_time = $time;
    #1 takes = intakes;
    repeat (50) @(posedge clk);
    if (intakes - takes != 1)
      fail($sformatf("%0d candidates taken during the intake hold, not 1", intakes - takes));
    else if (cand_last_take_time != hold_time + CLOCK_PERIOD)
      fail($sformatf("candidate taken %0t after the hold began", cand_last_take_time - hold_time));
    else if (cands[cand_order[cand_order.size()-1]].done)
      fail("candidate checked during the intake hold");
    cfg_intake_hold <= 1'b0;
    wait_sent(200);

    // a full record buffer stops intake, and nothing is lost
    drop_ready_percent = 0;
    takes = intakes;
    for (int i = 0; i < 40; i++) send(40, 32'd2000, 10, 0, 100);
    repeat (300) @(posedge clk);
    accepted = intakes - takes;
    if (accepted > 17 || s_axis_cand_tready)
      fail($sformatf("%0d taken with the record buffer stalled", accepted));
    drop_ready_percent = 100;
    wait_done(1000);
    check_admission(1'b1);
  endtask

  task automatic phase_order();
    int mark;
    int order[$];
    int late[$];
    int gone;
    bit refused;
    job_ready_percent = 0;
    model_queue.delete();
    for (int i = 0; i < 24; i++) begin
      int snr;
      snr = 1000 + 10 * $urandom_range(0, 5);
      send($urandom_range(0, 9), 32'd2000 + 32'($urandom_range(0, 900)), $urandom_range(0, 200), 0,
           snr);
    end
    // higher S/N but not ready yet
    send(11, 32'd6000, 10, 0, 5000);
    send(11, 32'd6000, 10, 0, 5000);
    wait_sent(400);
    for (int i = phase_first; i < cand_order.size(); i++) begin
      if (cands[cand_order[i]].beam != 11)
        model_admit(cand_order[i], cands[cand_order[i]].snr, gone, refused);
      else late.push_back(cand_order[i]);
    end
    model_dispatch_order(order);
    mark = jobs_out.size();
    job_ready_percent = 100;
    repeat (600) @(posedge clk);
    expect_job_order(mark, order);
    model_queue.delete();
    mark = jobs_out.size();
    beam_committed[11] = 32'd7000;
    announce(11);
    wait_done(1000);
    expect_job_order(mark, late);
    check_admission(1'b1);
  endtask

  task automatic phase_full();
    int mark;
    int order[$];
    int gone;
    bit refused;
    job_ready_percent = 0;
    model_queue.delete();
    for (int i = 0; i < HVF_QUEUE + 40; i++) begin
      send(12, 32'd6000 + 32'($urandom_range(0, 100)), 10, 0, (i < HVF_QUEUE) ? $urandom_range(
           100, 120) : $urandom_range(95, 125));
    end
    wait_sent(2000);
    for (int i = phase_first; i < cand_order.size(); i++) begin
      int tag;
      tag = cand_order[i];
      model_admit(tag, cands[tag].snr, gone, refused);
      if (refused) expect_outcome(tag, 1'b0, HVF_DROP_QUEUE_FULL);
      if (gone >= 0) expect_outcome(gone, 1'b0, HVF_DROP_EVICTED);
    end
    model_dispatch_order(order);
    mark = jobs_out.size();
    beam_committed[12] = 32'd7000;
    announce(12);
    job_ready_percent = 100;
    wait_done(3000);
    expect_job_order(mark, order);
    check_admission(1'b1);
  endtask

  task automatic phase_aging();
    int mark;
    int tags [$];
    job_ready_percent = 0;
    cfg_age_tick = 32'd8;
    send(1, 32'd2000, 10, 0, 1000);
    wait_sent(100);
    repeat (400) @(posedge clk);
    send(1, 32'd2001, 10, 0, 1030);
    send(2, 32'd2002, 10, 0, 65530);
    send(3, 32'd2003, 10, 0, 65535);
    wait_sent(100);
    repeat (100) @(posedge clk);
    for (int i = phase_first; i < cand_order.size(); i++) tags.push_back(cand_order[i]);
    mark = jobs_out.size();
    job_ready_percent = 100;
    wait_done(500);
    // 65530 has saturated and is older than 65535; 1000 has aged past 1030
    expect_job_order(mark, '{tags[2], tags[3], tags[0], tags[1]});
    cfg_age_tick = '0;
    check_admission(1'b1);
  endtask

  task automatic phase_queue_drops();
    int tags[$];
    int event_cycle;
    job_ready_percent = 0;

    // timeout
    cfg_timeout = 32'd300;
    for (int i = 0; i < 10; i++) send(13, 32'd6000 + 32'(i), 10, 0, 200);
    wait_sent(200);
    repeat (500) @(posedge clk);
    for (int i = phase_first; i < cand_order.size(); i++) begin
      cand_t c;
      c = cands[cand_order[i]];
      expect_outcome(int'(c.tag), 1'b0, HVF_DROP_TIMEOUT);
      if (c.done && (c.out_cycle - c.intake < 300 || c.out_cycle - c.intake > 300 + DROP_LATENCY + 24))
        fail($sformatf("tag %0d timed out after %0d cycles", c.tag, c.out_cycle - c.intake));
    end
    cfg_timeout = '1;
    check_admission(1'b1);

    // restart of a beam, then oldest valid moving past some rows
    for (int i = 0; i < 8; i++) send(14, 32'd6000 + 32'(i), 10, 0, 200);
    for (int i = 0; i < 8; i++) send(15, 32'd1100 + 32'(100 * i), 4000, 7, 200);
    wait_sent(400);
    for (int i = phase_first; i < cand_order.size(); i++) tags.push_back(cand_order[i]);
    event_cycle = cycle;
    restart_beam(14, 32'd20000);
    repeat (DROP_LATENCY + 20) @(posedge clk);
    for (int i = 0; i < 8; i++) expect_drop_by(tags[i], HVF_DROP_GENERATION, event_cycle);
    event_cycle = cycle;
    beam_oldest[15] = 32'd1500;
    announce(15);
    repeat (DROP_LATENCY + 20) @(posedge clk);
    for (int i = 8; i < 16; i++) begin
      if (cands[tags[i]].first < 32'd1516) expect_drop_by(tags[i], HVF_DROP_EXPIRED, event_cycle);
      else if (cands[tags[i]].done) fail($sformatf("tag %0d left the queue early", tags[i]));
    end

    // generation bump: every beam moves to a new generation at its committed row
    for (int i = 0; i < 8; i++) send(16, 32'd6000 + 32'(i), 10, 0, 200);
    wait_sent(200);
    tags.delete();
    for (int i = phase_first; i < cand_order.size(); i++)
      if (cands[cand_order[i]].beam == 16 || cands[cand_order[i]].beam == 15)
        tags.push_back(cand_order[i]);
    cfg_intake_hold <= 1'b1;
    event_cycle = cycle;
    for (int b = 0; b < HVF_BEAMS; b++) begin
      beam_gen[b] = beam_gen[b] + 8'd1;
      beam_gen_start[b] = beam_committed[b];
      beam_oldest[b] = beam_committed[b];
      announce(b);
    end
    cfg_intake_hold <= 1'b0;
    repeat (DROP_LATENCY + 20) @(posedge clk);
    foreach (tags[i])
      if (!cands[tags[i]].done) fail($sformatf("tag %0d survived the bump", tags[i]));
    for (int i = phase_first; i < cand_order.size(); i++) begin
      cand_t c;
      c = cands[cand_order[i]];
      if (c.done && c.out_job)
        fail($sformatf("tag %0d dispatched while its rows were not committed", c.tag));
    end
    job_ready_percent = 100;
    wait_done(500);
    check_admission(1'b1);
    standard_beams();
  endtask

  // a larger MARGIN expires waiting entries without any ring event
  task automatic phase_margin();
    int tags[$];
    int change_cycle;
    job_ready_percent = 0;
    send(17, 32'd1124, 10, 0, 300);
    send(17, 32'd6000, 10, 0, 300);
    send(17, 32'd1174, 4000, 0, 300);
    wait_sent(200);
    for (int i = phase_first; i < cand_order.size(); i++) tags.push_back(cand_order[i]);
    change_cycle = cycle;
    cfg_margin = 16'd200;
    job_ready_percent = 100;
    repeat (DROP_LATENCY + 20) @(posedge clk);
    cfg_margin = 16'(MARGIN);
    expect_drop_by(tags[0], HVF_DROP_EXPIRED, change_cycle);
    expect_drop_by(tags[2], HVF_DROP_EXPIRED, change_cycle);
    if (cands[tags[1]].done) fail("an entry clear of the margin left the queue");
    beam_committed[17] = 32'd7000;
    announce(17);
    wait_done(500);
    expect_outcome(tags[1], 1'b1, HVF_DROP_NONE);
    phase_first = cand_order.size();
  endtask

  // random traffic with pointer changes racing the candidates
  task automatic phase_random(input int cycles);
    int stop;
    valid_percent = $urandom_range(40, 100);
    job_ready_percent = $urandom_range(5, 60);
    drop_ready_percent = $urandom_range(30, 100);
    cfg_age_tick = ($urandom % 2) ? 32'($urandom_range(1, 20)) : '0;
    cfg_timeout = ($urandom % 2) ? 32'($urandom_range(1500, 4000)) : '1;
    stop = cycle + cycles;
    while (cycle < stop) begin
      if (to_send.size() < 8) begin
        int beam;
        beam = ($urandom % 50 == 0) ? $urandom_range(32, 63) : $urandom_range(0, 7);
        send(beam, beam_committed[beam[4:0]] - 32'd1500 + 32'($urandom_range(0, 4000)),
             $urandom_range(0, 600), ($urandom % 10 == 0) ? $urandom_range(0, 15) : 0,
             $urandom_range(0, 300));
      end
      case ($urandom % 40)
        0: begin
          int b;
          b = $urandom_range(0, 7);
          beam_committed[b] = beam_committed[b] + 32'($urandom_range(1, 300));
          announce(b);
        end
        1: begin
          int b;
          b = $urandom_range(0, 7);
          if (older(beam_oldest[b] + 32'd400, beam_committed[b]))
            beam_oldest[b] = beam_oldest[b] + 32'd200;
          announce(b);
        end
        2: if ($urandom % 8 == 0) restart_beam($urandom_range(0, 7), 32'($urandom));
        default: @(posedge clk);
      endcase
    end
    // drain: commit far enough that every waiting entry is ready
    wait_sent(200);
    for (int b = 0; b < 8; b++) begin
      beam_committed[b] = beam_committed[b] + 32'd4000;
      announce(b);
    end
    job_ready_percent  = 100;
    drop_ready_percent = 100;
    wait_done(20000);
    check_admission(1'b0);
    cfg_age_tick  = '0;
    cfg_timeout   = '1;
    valid_percent = 100;
  endtask

  // a restart swept over the dispatch of one ready job, from its admission on: the job is dropped
  // in the queue or at dispatch, or leaves marked stale, or leaves clean when the change comes
  // after its offer
  task automatic phase_stale();
    int stale_before;
    int taken;
    job_ready_percent = 100;
    stale_before = stale_jobs;
    for (int k = 0; k < 30; k++) begin
      taken = evt_admit;
      send(20, 32'd3000, 10, 0, 200);
      while (evt_admit == taken) @(posedge clk);
      repeat (k) @(posedge clk);
      restart_beam(20, 32'd1000);
      set_beam(20, 32'd1000, 32'd1000, 32'd5000);
      wait_done(500);
    end
    check_admission(1'b0);
    $display("stale sweep: %0d jobs left marked stale", stale_jobs - stale_before);
    if (stale_jobs == stale_before) fail("no job left marked stale in the restart sweep");
  endtask

  // a bump as hvf_cfg makes it: the pulse and the hold rise together, every beam takes its next
  // generation at once, and the announcements follow with the given beam last
  task automatic bump_generation(input int last_beam);
    @(posedge clk);
    cfg_gen_bump <= 1'b1;
    cfg_intake_hold <= 1'b1;
    @(posedge clk);
    cfg_gen_bump <= 1'b0;
    for (int b = 0; b < HVF_BEAMS; b++) begin
      beam_gen[b] = beam_gen[b] + 8'd1;
      beam_gen_start[b] = beam_committed[b];
      beam_oldest[b] = beam_committed[b];
    end
    foreach (cands[tag]) begin
      if (!cands[tag].done) begin
        cands[tag].gen_seen = 1'b1;
        if (cands[tag].moved_time < 0) cands[tag].moved_time = $time;
      end
    end
    for (int b = 0; b < HVF_BEAMS; b++) if (b != last_beam) announce(b);
    announce(last_beam);
    repeat (2) @(posedge clk);
    cfg_intake_hold <= 1'b0;
    @(posedge clk);
  endtask

  // a bump swept over the dispatch of one ready job, with its beam announced last: the job is
  // dropped with GENERATION or leaves marked stale, unless it was offered before the bump
  task automatic phase_bump();
    int taken;
    int jobs_before;
    int stale_before;
    int drops_before;
    job_ready_percent = 100;
    jobs_before = jobs_out.size();
    stale_before = stale_jobs;
    drops_before = drops_out;
    for (int k = 0; k < 24; k++) begin
      taken = evt_admit;
      send(28, 32'd3000, 0, 7, 200);
      while (evt_admit == taken) @(posedge clk);
      repeat (k) @(posedge clk);
      bump_generation(28);
      wait_done(500);
      check_admission(1'b0);
      standard_beams();
    end

    // the job path frees during the hold, before the job's beam is announced
    for (int k = 0; k < 40; k += 3) begin
      job_ready_percent = 0;
      taken = evt_admit;
      send(28, 32'd3000, 0, 7, 200);
      while (evt_admit == taken) @(posedge clk);
      repeat (8) @(posedge clk);
      fork
        bump_generation(28);
        begin
          repeat (k) @(posedge clk);
          job_ready_percent = 100;
        end
      join
      wait_done(500);
      check_admission(1'b0);
      standard_beams();
    end
    $display("bump sweep: %0d jobs (%0d marked stale), %0d drops", jobs_out.size() - jobs_before,
             stale_jobs - stale_before, drops_out - drops_before);
    if (drops_out == drops_before) fail("no job dropped in the bump sweep");
  endtask

  // a candidate refused by a pointer check as the drop record buffer fills waits in admission,
  // and a restart, a bump or a move of oldest valid meanwhile must not change its reason
  task automatic phase_drop_wait();
    int tag;
    job_ready_percent = 100;
    for (int k = 0; k < 4; k++) begin
      drop_ready_percent = 0;

      // eight refusals fill the buffer while the last candidate is in the pipeline
      for (int i = 0; i < 8; i++) send(21, 32'd2000, 10, 1, 100);
      if (k < 2) send(21, 32'd1029, 10, 0, 100);
      else send(21, 32'd9100, 10, 0, 100);
      wait_sent(200);
      repeat (40) @(posedge clk);
      tag = cand_order[cand_order.size()-1];
      if (cands[tag].admit_reason != (k < 2 ? HVF_DROP_EXPIRED : HVF_DROP_FUTURE))
        fail($sformatf("tag %0d: drop wait case %0d set up with reason %0d", tag, k,
                       cands[tag].admit_reason));
      if (cands[tag].done || s_axis_cand_tready)
        fail($sformatf("drop wait case %0d: the drop record buffer did not fill", k));

      case (k)
        0: restart_beam(21, 32'd20000);
        1: bump_generation(21);
        2: restart_beam(21, 32'd20000);
        default: begin
          beam_committed[21] = 32'd9200;
          beam_issued[21] = 32'd9200;
          beam_oldest[21] = 32'd9100;
          announce(21);
        end
      endcase
      repeat (20) @(posedge clk);
      drop_ready_percent = 100;
      wait_done(500);
      check_admission(1'b1);
      standard_beams();
    end
  endtask

  // linear delay mode: the extra row at every check that uses last, and the finer rounding of D
  task automatic phase_linear();
    int tags[$];
    int late;
    bank_linear[0] = 1'b1;
    bank_linear[1] = 1'b1;
    job_ready_percent = 100;
    standard_beams();

    // C_MAX of one row per DM code: D = m as in nearest mode, the span one row longer
    send(1, 32'd2000, DEPTH - 64 - MARGIN, 0, 100);
    send(1, 32'd2000, DEPTH - 65 - MARGIN, 0, 100);
    send(1, 32'd2000, 65535, 0, 100);
    send(1, 32'd2000, DEPTH, 0, 100);
    send(2, 32'd3000, 0, 7, 100);
    send(2, 32'd4996, 0, 7, 100);
    send(2, 32'd9093, 0, 7, 100);
    send(2, 32'd9092, 0, 7, 100);
    wait_sent(400);

    // on = 1 at DM 0 ends at s + 3, so s = 4997 is not ready at committed 5000
    send(3, 32'd4997, 0, 7, 100);
    wait_sent(200);
    late = cand_order[cand_order.size()-1];
    repeat (200) @(posedge clk);
    if (cands[late].done) fail("job whose extra row is not committed left the queue");

    // C_MAX just below one row: the linear D rounds down where the nearest D rounds up
    bank_cmax[0] = (1 << 20) - 1;
    send(4, 32'd2000, DEPTH, 0, 100);
    send(4, 32'd2000, DEPTH - 64 - MARGIN, 0, 100);
    send(4, 32'd2000, DEPTH - 63 - MARGIN, 0, 100);
    send(4, 32'd2000, 2049, 0, 100);
    send(4, 32'd2000, 2048, 0, 100);
    send(4, 32'd2000, 65535, 0, 100);
    wait_sent(400);
    for (int b = 1; b <= 4; b++) begin
      beam_committed[b] = 32'd20000;
      announce(b);
    end
    wait_done(2000);
    check_admission(1'b1);

    bank_cmax[0] = 1 << 20;
    bank_linear[0] = 1'b0;
    bank_linear[1] = 1'b0;
    standard_beams();
  endtask

  // tails: the row range takes X_max from the bank's largest SCALE, at every check that uses last
  task automatic set_tail_entry(input int w, input int on, input int tail);
    for (int b = 0; b < 2; b++) begin
      win_on[b][w] = on;
      win_pre[b][w] = 16;
      win_post[b][w] = 16;
      win_guard[b][w] = 8;
      win_tail[b][w] = tail;
    end
  endtask

  task automatic set_smax(input int scale);
    bank_smax[0] = scale;
    bank_smax[1] = scale;
  endtask

  task automatic release_beams();
    for (int b = 1; b <= 6; b++) begin
      beam_committed[b] = 32'd20000;
      announce(b);
    end
  endtask

  // outcomes of the candidates from a mark on, a job where the reason is NONE
  task automatic expect_outcomes(input int mark, input logic [3:0] reasons[$]);
    foreach (reasons[i]) begin
      expect_outcome(cand_order[mark+i], reasons[i] == HVF_DROP_NONE, reasons[i]);
    end
  endtask

  task automatic phase_tail();
    int late;
    int mark;
    job_ready_percent = 100;
    drop_ready_percent = 100;
    standard_beams();

    // entries 8 to 13 are entry 0 with on and tail of: 16 and 8, 16 and 16, 4 and 3, 4 and 4, and
    // on + tail one above and at the largest window
    set_tail_entry(8, 16, 8);
    set_tail_entry(9, 16, 16);
    set_tail_entry(10, 4, 3);
    set_tail_entry(11, 4, 4);
    set_tail_entry(12, 16, HVF_WIN_MAX - 15);
    set_tail_entry(13, 16, HVF_WIN_MAX - 16);

    // SCALE_max 1.0: entry 8 adds 8 rows to the span (D + 72), so the first DM code is admitted
    // and the second is TOO_LONG; entry 8 puts last 4,097 and 4,096 rows ahead at s + D of 9,050
    // and 9,049 (FUTURE), and 4,095 at 9,048
    set_smax(32'h10000);
    mark = cand_order.size();
    for (int w = 8; w <= 13; w++) send(1, 32'd2000, 10, w, 100);
    send(2, 32'd2000, DEPTH - 72 - MARGIN, 8, 100);
    send(2, 32'd2000, DEPTH - 71 - MARGIN, 8, 100);
    send(6, 32'd9040, 10, 8, 100);
    send(6, 32'd9039, 10, 8, 100);
    send(6, 32'd9038, 10, 8, 100);
    wait_sent(400);

    // entry 8 at DM 0 ends at s + 47, so s = 4,953 waits for committed 5,001 where it would
    // be ready at 5,000 without its tail
    send(3, 32'd4953, 0, 8, 100);
    wait_sent(200);
    late = cand_order[cand_order.size()-1];
    repeat (200) @(posedge clk);
    if (cands[late].done) fail("job whose tail rows are not committed left the queue");
    beam_committed[3] = 32'd5000;
    announce(3);
    repeat (100) @(posedge clk);
    if (cands[late].done) fail("job left the queue with its last row still to be committed");
    beam_committed[3] = 32'd5001;
    announce(3);
    repeat (DROP_LATENCY) @(posedge clk);
    expect_outcome(late, 1'b1, HVF_DROP_NONE);
    release_beams();
    wait_done(2000);
    expect_outcomes(mark,
                    '{
                        HVF_DROP_NONE,
                        HVF_DROP_NONE,
                        HVF_DROP_NONE,
                        HVF_DROP_NONE,
                        HVF_DROP_BAD_PARAM,
                        HVF_DROP_NONE,
                        HVF_DROP_NONE,
                        HVF_DROP_TOO_LONG,
                        HVF_DROP_FUTURE,
                        HVF_DROP_FUTURE,
                        HVF_DROP_NONE,
                        HVF_DROP_NONE
                    });
    check_admission(1'b1);
    standard_beams();

    // SCALE_max 0.5: entry 9 (TAIL 16) adds 8 rows, not 16, so the row range follows X_max
    set_smax(32'h8000);
    mark = cand_order.size();
    send(2, 32'd2000, DEPTH - 72 - MARGIN, 9, 100);
    send(2, 32'd2000, DEPTH - 71 - MARGIN, 9, 100);
    send(6, 32'd9038, 10, 9, 100);
    send(6, 32'd9039, 10, 9, 100);
    for (int w = 8; w <= 13; w++) send(1, 32'd2000, 10, w, 100);
    wait_sent(400);
    release_beams();
    wait_done(2000);
    expect_outcomes(mark,
                    '{
                        HVF_DROP_NONE,
                        HVF_DROP_TOO_LONG,
                        HVF_DROP_NONE,
                        HVF_DROP_FUTURE,
                        HVF_DROP_NONE,
                        HVF_DROP_NONE,
                        HVF_DROP_NONE,
                        HVF_DROP_NONE,
                        HVF_DROP_BAD_PARAM,
                        HVF_DROP_NONE
                    });
    check_admission(1'b1);
    standard_beams();

    // rounding edges: 3 x 0xAAAB is 2 x 2^16 + 1 and rounds up to 3, 3 x 0xAAAA to 2, and
    // 4 x 0x8000 is exactly 2
    set_smax(32'hAAAB);
    for (int w = 8; w <= 13; w++) send(1, 32'd2000, 10, w, 100);
    wait_sent(400);
    set_smax(32'hAAAA);
    for (int w = 8; w <= 13; w++) send(1, 32'd2000, 10, w, 100);
    wait_sent(400);
    wait_done(2000);
    check_admission(1'b1);

    // SCALE_max 0: tails add nothing, entry 9 is admitted at D + 64 and TOO_LONG one row later
    set_smax(0);
    mark = cand_order.size();
    send(2, 32'd2000, DEPTH - 64 - MARGIN, 9, 100);
    send(2, 32'd2000, DEPTH - 63 - MARGIN, 9, 100);
    for (int w = 8; w <= 13; w++) send(1, 32'd2000, 10, w, 100);
    wait_sent(400);
    release_beams();
    wait_done(2000);
    expect_outcomes(mark, '{HVF_DROP_NONE, HVF_DROP_TOO_LONG});
    check_admission(1'b1);
    standard_beams();

    // linear mode adds its row after the tail
    bank_linear[0] = 1'b1;
    bank_linear[1] = 1'b1;
    set_smax(32'h10000);
    mark = cand_order.size();
    send(2, 32'd2000, DEPTH - 73 - MARGIN, 8, 100);
    send(2, 32'd2000, DEPTH - 72 - MARGIN, 8, 100);
    send(6, 32'd9037, 10, 8, 100);
    send(6, 32'd9038, 10, 8, 100);
    for (int w = 8; w <= 13; w++) send(1, 32'd2000, 10, w, 100);
    wait_sent(400);
    release_beams();
    wait_done(2000);
    expect_outcomes(mark, '{HVF_DROP_NONE, HVF_DROP_TOO_LONG, HVF_DROP_NONE, HVF_DROP_FUTURE});
    check_admission(1'b1);
    bank_linear[0] = 1'b0;
    bank_linear[1] = 1'b0;
    standard_beams();
  endtask

  // random traffic with tails on every entry and a random SCALE_max per bank
  task automatic phase_random_tail(input bit linear);
    for (int b = 0; b < 2; b++) begin
      for (int w = 0; w < HVF_WCODES; w++) begin
        int room;
        room = HVF_WIN_MAX - win_on[b][w];
        if (room < 0) room = 0;
        win_tail[b][w] = ($urandom % 8 == 0) ? room + 1 : $urandom_range(0, room);
      end
      case ($urandom % 4)
        0: bank_smax[b] = 32'h10000;
        1: bank_smax[b] = 0;
        default: bank_smax[b] = $urandom_range(1, 32'hFFFF);
      endcase
    end
    // entry 0 carries most of the traffic, so it stays valid
    for (int b = 0; b < 2; b++) win_tail[b][0] = $urandom_range(0, HVF_WIN_MAX - win_on[b][0]);
    bank_linear[0] = linear;
    bank_linear[1] = linear;
    phase_random(3000);
    bank_linear[0] = 1'b0;
    bank_linear[1] = 1'b0;
    for (int b = 0; b < 2; b++) begin
      bank_smax[b] = 0;
      for (int w = 0; w < HVF_WCODES; w++) win_tail[b][w] = 0;
    end
  endtask

  task automatic phase_reset();
    valid_percent = 100;
    job_ready_percent = 30;
    drop_ready_percent = 50;
    for (int i = 0; i < 30; i++)
      send($urandom_range(0, 40), 32'd2000 + 32'($urandom_range(0, 5000)), 10, 0, 50);
    repeat (60) @(posedge clk);
    reset_dut();
    set_windows();
    send(2, 32'd3000, 100, 0, 77);
    #1 rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (intakes != 0) fail("candidate taken in the first cycle after reset");
    @(posedge clk);
    #1;
    if (intakes != 1) fail("candidate not taken in the second cycle after reset");
    standard_beams();
    send(2, 32'd3000, 100, 0, 78);
    job_ready_percent  = 100;
    drop_ready_percent = 100;
    wait_done(500);
    check_admission(1'b1);
  endtask

  // last intake cycle, for the rate figure
  always @(posedge clk) begin
    if (rst_n && s_axis_cand_tvalid && s_axis_cand_tready) begin
      cand_last_take = cycle;
      cand_last_take_time = $time;
    end
    if (!rst_n && s_axis_cand_tready) fail("tready high during reset");
  end

  initial begin
    bank_cmax[0]  = 1 << 20;
    bank_cmax[1]  = 1 << 20;
    bank_epoch[0] = 5;
    bank_epoch[1] = 9;
    set_windows();
    clear_beams();
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    phase_intake_checks();
    cfg_active_bank = 1'b1;
    phase_rate();
    phase_order();
    cfg_active_bank = 1'b0;
    phase_full();
    phase_aging();
    phase_queue_drops();
    phase_margin();
    phase_stale();
    phase_bump();
    phase_drop_wait();
    phase_linear();
    for (int i = 0; i < 3; i++) phase_random(3000);
    bank_linear[0] = 1'b1;
    bank_linear[1] = 1'b1;
    phase_random(3000);
    bank_linear[0] = 1'b0;
    bank_linear[1] = 1'b0;
    phase_tail();
    phase_random_tail(1'b0);
    phase_random_tail(1'b1);
    repeat (4) @(posedge clk);
    check_events();
    $display("before the reset: candidates %0d jobs %0d drops %0d", intakes, jobs_out.size(),
             drops_out);
    phase_reset();

    if (jobs_out.size() == 0) fail("no job left the unit");
    $display("candidates %0d jobs %0d drops %0d", intakes, jobs_out.size(), drops_out);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
