module tb_hvf_fetch;

  `include "hvf_params.vh"
  `include "hvf_defs.vh"

`ifdef TB_RANDOM_JOBS
  localparam int RANDOM_JOBS = `TB_RANDOM_JOBS;
`else
  localparam int RANDOM_JOBS = 60;
`endif
  localparam int ACTIVE_BEAMS = 4;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int STALL_CYCLES = 20000;
  localparam int RACE_WINDOW = 8;
  localparam int ISSUE_WINDOW = 6;
  localparam int MAX_LATENCY = 200;
  localparam int B32_W = 6;
  localparam real RATE_TARGET = 0.85;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // dut ports
  logic                      clk = 1'b0;
  logic                      rst_n = 1'b1;
  logic                      dly_span_valid = 1'b0;
  logic                      dly_span_ready;
  logic                      dly_span_slot = 1'b0;
  logic [      HVF_SB_W-1:0] dly_span_sb = '0;
  logic [  HVF_ROWOFF_W-1:0] dly_span_first = '0;
  logic [  HVF_ROWOFF_W-1:0] dly_span_last = '0;
  logic [   HVF_FLAGS_W-1:0] dly_span_flags = '0;
  logic                      dly_span_sb_last = 1'b0;
  logic [     HVF_JOB_W-1:0] dly_span_job = '0;
  logic [     HVF_WIN_W-1:0] dly_span_tail = '0;
  logic [     HVF_SLOTS-1:0] dly_slot_stale = '0;
  logic                      ing_bc_valid = 1'b0;
  logic [    HVF_BEAM_W-1:0] ing_bc_beam = '0;
  logic                      ing_bc_started = 1'b0;
  logic [     HVF_SEQ_W-1:0] ing_bc_issued = '0;
  logic [     HVF_SEQ_W-1:0] ing_bc_committed = '0;
  logic [     HVF_SEQ_W-1:0] ing_bc_oldest = '0;
  logic [     HVF_SEQ_W-1:0] ing_bc_gen_start = '0;
  logic [   HVF_DEPTH_W-1:0] ing_bc_issued_slot = '0;
  logic [     HVF_GEN_W-1:0] ing_bc_gen = '0;
  logic [HVF_RANGE_OP_W-1:0] ing_bc_range_op = '0;
  logic [   HVF_RANGE_W-1:0] ing_bc_range_idx = '0;
  logic [     HVF_SEQ_W-1:0] ing_bc_range_first = '0;
  logic [     HVF_SEQ_W-1:0] ing_bc_range_last = '0;
  logic                      ing_bc_range_clear = 1'b0;
  logic                      ing_bump_busy = 1'b0;
  logic [    HVF_AXI_AW-1:0] cfg_ring_base = '0;
  logic [    HVF_AXI_AW-1:0] cfg_beam_stride = '0;
  logic [   HVF_DEPTH_W-1:0] cfg_ring_depth = '0;
  logic [    2*HVF_BP_W-1:0] cfg_bank_param = '0;
  logic [   HVF_AXI_IDW-1:0] m_axi_arid;
  logic [    HVF_AXI_AW-1:0] m_axi_araddr;
  logic [               7:0] m_axi_arlen;
  logic [               2:0] m_axi_arsize;
  logic [               1:0] m_axi_arburst;
  logic                      m_axi_arvalid;
  logic                      m_axi_arready = 1'b0;
  logic [   HVF_AXI_IDW-1:0] m_axi_rid = '0;
  logic [    HVF_AXI_DW-1:0] m_axi_rdata = '0;
  logic [               1:0] m_axi_rresp = '0;
  logic                      m_axi_rlast = 1'b0;
  logic                      m_axi_rvalid = 1'b0;
  logic                      m_axi_rready;
  logic                      msk_credit_valid = 1'b0;
  logic [ HVF_POOLCNT_W-1:0] msk_credit_words = '0;
  logic                      fch_bt_valid;
  logic                      fch_bt_slot;
  logic [      HVF_SB_W-1:0] fch_bt_sb;
  logic [  HVF_ROWOFF_W-1:0] fch_bt_row;
  logic [   HVF_SBGRP_W-1:0] fch_bt_group;
  logic [   HVF_GROUP_W-1:0] fch_bt_chgroup;
  logic                      fch_bt_first;
  logic                      fch_bt_last;
  logic                      fch_bt_sb_end;
  logic                      fch_bt_token;
  logic [   HVF_FLAGS_W-1:0] fch_bt_flags;
  logic [  HVF_REASON_W-1:0] fch_bt_drop;
  logic                      fch_bt_job_end;
  logic [    HVF_BEAT_W-1:0] fch_bt_data;
  logic [     HVF_WIN_W-1:0] fch_bt_tail;
  logic [     HVF_EVT_W-1:0] fch_evt;

  always #2 clk = ~clk;

  hvf_fetch dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .port_rdy          (rst_n),
      .dly_span_valid    (dly_span_valid),
      .dly_span_ready    (dly_span_ready),
      .dly_span_slot     (dly_span_slot),
      .dly_span_sb       (dly_span_sb),
      .dly_span_first    (dly_span_first),
      .dly_span_last     (dly_span_last),
      .dly_span_flags    (dly_span_flags),
      .dly_span_sb_last  (dly_span_sb_last),
      .dly_span_job      (dly_span_job),
      .dly_span_tail     (dly_span_tail),
      .dly_slot_stale    (dly_slot_stale),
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
      .ing_bump_busy     (ing_bump_busy),
      .cfg_ring_base     (cfg_ring_base),
      .cfg_beam_stride   (cfg_beam_stride),
      .cfg_ring_depth    (cfg_ring_depth),
      .cfg_bank_param    (cfg_bank_param),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .msk_credit_valid  (msk_credit_valid),
      .msk_credit_words  (msk_credit_words),
      .fch_bt_valid      (fch_bt_valid),
      .fch_bt_slot       (fch_bt_slot),
      .fch_bt_sb         (fch_bt_sb),
      .fch_bt_row        (fch_bt_row),
      .fch_bt_group      (fch_bt_group),
      .fch_bt_chgroup    (fch_bt_chgroup),
      .fch_bt_first      (fch_bt_first),
      .fch_bt_last       (fch_bt_last),
      .fch_bt_sb_end     (fch_bt_sb_end),
      .fch_bt_token      (fch_bt_token),
      .fch_bt_flags      (fch_bt_flags),
      .fch_bt_drop       (fch_bt_drop),
      .fch_bt_job_end    (fch_bt_job_end),
      .fch_bt_data       (fch_bt_data),
      .fch_bt_tail       (fch_bt_tail),
      .fch_evt           (fch_evt)
  );

  // ------------------------------------------------------------------
  // model types

  typedef struct {
    longint unsigned base;
    longint unsigned stride;
    int depth;
    int b32;
    int subbands;
  } layout_t;

  typedef struct {
    longint t;
    bit started;
    int gen;
    int unsigned gen_start;
    int unsigned issued;
    int unsigned committed;
    int unsigned oldest;
  } ring_t;

  typedef struct {
    int beam;
    int unsigned first;
    int unsigned last;
    longint t_add;
    longint t_retire;
  } range_t;

  typedef struct {
    int beam;
    int unsigned seq;
    int gen;
    int unsigned gen_start;
    int slot;
    int layout;
    int spans_sent;
    int spans_done;
    bit drop_seen;
    bit ended;
    longint t_acc_last;
    longint t_last_beat;
    longint t_stale;
  } job_t;

  typedef struct {
    int job;
    int sb;
    int first_off;
    int last_off;
    int unsigned first_abs;
    int unsigned last_abs;
    int rows;
    int flags;
    bit sb_last;
    longint t_acc;
    int burst_first;
    int burst_count;
    int tail;
  } span_t;

  typedef struct {
    longint unsigned addr;
    int len;
    int span;
    int beat0;
    int unsigned row_abs;
    int status;
    int ar;
    bit wrap;
    bit in_tail;
  } burst_t;

  typedef struct {
    longint unsigned addr;
    int len;
    int id;
    int burst;
    int beats;
    bit err;
    longint t_last;
    longint t_ar;
    bit strict;
    bit done;
  } ar_t;

  typedef struct {
    int ar;
    longint due;
    int err_beat;
  } mem_burst_t;

  typedef struct {
    bit valid;
    int beam;
    bit started;
    int gen;
    int unsigned gen_start;
    int unsigned issued;
    int unsigned committed;
    int unsigned oldest;
    int op;
    int idx;
    int unsigned rfirst;
    int unsigned rlast;
    int rindex;
    int unsigned write_from;
    int unsigned write_to;
  } event_t;

  typedef struct {
    int unsigned row;
    int gen;
    longint t;
  } slot_t;

  // ------------------------------------------------------------------
  // state

  longint cyc = 0;
  longint epoch_start = 0;
  int errors = 0;
  int checks = 0;

  layout_t layouts[$];
  int cur_layout = 0;

  // ring as written, the last state broadcast, and history
  bit tb_started[HVF_BEAMS];
  int tb_gen[HVF_BEAMS];
  int unsigned tb_gen_start[HVF_BEAMS];
  int unsigned tb_issued[HVF_BEAMS];
  int unsigned tb_committed[HVF_BEAMS];
  int unsigned tb_oldest[HVF_BEAMS];
  ring_t history[HVF_BEAMS][$];
  range_t ranges[$];
  int range_slot[HVF_INVALID_RANGES];
  int range_order[$];
  event_t events[$];

  slot_t mem_slots[longint];
  int unsigned pend_row[$];
  int pend_beam[$];
  int pend_slot[$];
  int pend_gen[$];
  int pend_layout[$];
  longint pend_t[$];

  job_t jobs[$];
  span_t spans[$];
  burst_t bursts[$];
  ar_t ars[$];
  logic [HVF_AXI_DW-1:0] ar_data[int];
  int ar_wait[$];
  int ar_count = 0;
  int outstanding = 0;
  mem_burst_t mem_q[HVF_RD_IDS][$];
  int mem_beat[HVF_RD_IDS];

  // scoreboard cursor
  int sb_span = 0;
  int sb_beat = 0;
  int sb_zero_gap = 0;
  int sb_race_req = 0;
  int sb_race_ok = 0;
  int sb_err = 0;
  bit sb_true_data = 1'b1;

  // credits
  int tb_credits = HVF_POOL_WORDS;
  int credit_words[$];
  longint credit_due[$];
  int credit_delay_min = 1;
  int credit_delay_max = 20;
  int min_credits = HVF_POOL_WORDS;

  // span driver
  int send_queue[$];
  bit send_busy = 1'b0;
  int slot_job[2] = '{-1, -1};
  int next_slot = 0;

  // stale marks of the delay unit
  bit [HVF_SLOTS-1:0] stale_drive = '0;

  // knobs
  int ar_ready_pct = 100;
  int ar_ready_run = 0;
  int err_pct = 0;
  int lat_min = MAX_LATENCY;
  int lat_max = MAX_LATENCY;
  int writer_pct = 0;
  int invalid_pct = 0;
  int span_gap_pct = 0;

  // counts
  int n_beats = 0;
  int n_token = 0;
  int n_token_last_credit = 0;
  int n_gap_sb = 0;
  int n_race_sb = 0;
  int n_rderr_sb = 0;
  int n_drop_jobs = 0;
  int n_jobs_done = 0;
  int n_err_bursts = 0;
  int rderr_slack = 0;
  int n_evt_rderr = 0;
  int n_evt_race = 0;
  int n_evt_gap = 0;
  int n_zero_bursts = 0;
  int n_wrap = 0;
  int n_tail_checks = 0;
  int n_tail_tokens = 0;
  int n_tail_wrap = 0;
  int n_tail_gap = 0;
  int n_tail_gap_token = 0;
  int n_tail_race = 0;
  int n_tail_rderr = 0;
  int max_outstanding = 0;
  longint rate_first = -1;
  longint rate_last = -1;
  int rate_beats = 0;
  bit rate_on = 1'b0;
  int rate_job = -1;

  // ------------------------------------------------------------------
  // helpers

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  function automatic bit older(input int unsigned a, input int unsigned b);
    return signed'(a - b) < 0;
  endfunction

  function automatic logic [31:0] mix(input logic [31:0] x);
    logic [31:0] y;
    y = x ^ (x >> 16);
    y = y * 32'h7feb352d;
    y = y ^ (y >> 15);
    y = y * 32'h846ca68b;
    return y ^ (y >> 16);
  endfunction

  function automatic logic [HVF_AXI_DW-1:0] truth(
      input int beam, input int gen, input int unsigned row, input int sb, input int group);
    logic [HVF_AXI_DW-1:0] d;
    for (int k = 0; k < HVF_AXI_DW / 32; k++) begin
      d[k*32+:32] =
          mix(row * 32'h9e3779b1 ^ (beam << 26) ^ (gen << 18) ^ (sb << 10) ^ (group << 3) ^ k);
    end
    return d;
  endfunction

  function automatic logic [HVF_AXI_DW-1:0] garbage(input longint unsigned addr);
    logic [HVF_AXI_DW-1:0] d;
    for (int k = 0; k < HVF_AXI_DW / 32; k++) begin
      d[k*32+:32] = mix(addr[31:0] ^ (addr[47:32] << 7) ^ (k << 28) ^ 32'h5a5a1234);
    end
    return d;
  endfunction

  // tail of a span: its last rows, there only because of the tail; taken from the span's
  // index, so the random draws stay those of the test without tails
  function automatic int tail_for(input int index, input int rows);
    int limit;
    limit = (rows < HVF_WIN_MAX) ? rows : HVF_WIN_MAX;
    return int'(mix(32'(index) ^ 32'h7a11) % 32'(limit));
  endfunction

  // memory contents, decoded with the layout in force
  // memory contents: the last row written at this address under any layout
  function automatic logic [HVF_AXI_DW-1:0] mem_read(input longint unsigned addr);
    layout_t l;
    longint unsigned off;
    longint unsigned rem;
    longint unsigned region;
    int beam;
    int sb;
    int slot;
    int group;
    longint key;
    longint newest;
    logic [HVF_AXI_DW-1:0] data;
    newest = -1;
    data   = garbage(addr);
    foreach (layouts[n]) begin
      l = layouts[n];
      if (addr >= l.base) begin
        off = addr - l.base;
        beam = int'(off / l.stride);
        rem = off % l.stride;
        region = longint'(l.depth) * l.b32 * 32;
        sb = int'(rem / region);
        rem = rem % region;
        slot = int'(rem / (l.b32 * 32));
        group = int'((rem % (l.b32 * 32)) / 32);
        key = (longint'(n) << 24) + beam * 65536 + slot;
        if (beam < HVF_BEAMS && sb < l.subbands && mem_slots.exists(
                key
            ) && mem_slots[key].t > newest) begin
          newest = mem_slots[key].t;
          data   = truth(beam, mem_slots[key].gen, mem_slots[key].row, sb, group);
        end
      end
    end
    return data;
  endfunction

  function automatic int ring_at(input int beam, input longint t);
    for (int i = history[beam].size() - 1; i >= 0; i--) begin
      if (history[beam][i].t <= t) return i;
    end
    return -1;
  endfunction

  function automatic bit gen_bad_at(input int job, input longint t);
    int i;
    i = ring_at(jobs[job].beam, t);
    if (i < 0) return 1'b1;
    return !history[jobs[job].beam][i].started || history[jobs[job].beam][i].gen != jobs[job].gen;
  endfunction

  // the delay unit's stale mark, as driven by this testbench
  function automatic bit stale_by(input int job, input longint t);
    return jobs[job].t_stale >= 0 && jobs[job].t_stale <= t;
  endfunction

  function automatic bit range_hit_at(input int beam, input int unsigned f, input int unsigned l,
                                      input longint t);
    foreach (ranges[i]) begin
      if (ranges[i].beam == beam && ranges[i].t_add <= t && t < ranges[i].t_retire && !older(
              l, ranges[i].first
          ) && !older(
              ranges[i].last, f
          ))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // rows that cannot be read: older than oldest valid or in a range
  function automatic bit stale_at(input int job, input int unsigned f, input int unsigned l,
                                  input longint t);
    int i;
    i = ring_at(jobs[job].beam, t);
    if (i < 0) return 1'b1;
    return older(f, history[jobs[job].beam][i].oldest) || range_hit_at(jobs[job].beam, f, l, t);
  endfunction

  function automatic bit gone_at(input int job, input int unsigned r, input longint t);
    int i;
    i = ring_at(jobs[job].beam, t);
    if (i < 0) return 1'b0;
    return older(r, history[jobs[job].beam][i].oldest);
  endfunction

  function automatic bit future_at(input int job, input int unsigned l, input longint t);
    int i;
    i = ring_at(jobs[job].beam, t);
    if (i < 0) return 1'b1;
    return !older(l, history[jobs[job].beam][i].committed);
  endfunction

  function automatic bit race_at(input int job, input int unsigned r, input longint t);
    int i;
    int unsigned behind;
    i = ring_at(jobs[job].beam, t);
    if (i < 0) return 1'b1;
    behind = history[jobs[job].beam][i].issued - r;
    return signed'(behind) < 0 || behind > layouts[jobs[job].layout].depth || older(
        r, history[jobs[job].beam][i].oldest
    );
  endfunction

  function automatic logic [2*HVF_BP_W-1:0] bank_params();
    logic [2*HVF_BP_W-1:0] p;
    p = '0;
    for (int b = 0; b < 2; b++) begin
      for (int l = layouts.size() - 1; l >= 0; l--) begin
        if (l % 2 == b) begin
          p[b*HVF_BP_W+HVF_BP_SBCH_LSB+:HVF_SBCH_W] = HVF_SBCH_W'(layouts[l].b32 * 32);
          p[b*HVF_BP_W+HVF_BP_SUBBANDS_LSB+:HVF_SBCNT_W] = HVF_SBCNT_W'(layouts[l].subbands);
          break;
        end
      end
    end
    return p;
  endfunction

  // ------------------------------------------------------------------
  // ring driver

  task automatic push_state(input int beam, input int op, input int idx, input int unsigned rf,
                            input int unsigned rl, input int rindex, input int unsigned wf,
                            input int unsigned wt);
    event_t e;
    e.valid = 1'b1;
    e.beam = beam;
    e.started = tb_started[beam];
    e.gen = tb_gen[beam];
    e.gen_start = tb_gen_start[beam];
    e.issued = tb_issued[beam];
    e.committed = tb_committed[beam];
    e.oldest = tb_oldest[beam];
    e.op = op;
    e.idx = idx;
    e.rfirst = rf;
    e.rlast = rl;
    e.rindex = rindex;
    e.write_from = wf;
    e.write_to = wt;
    events.push_back(e);
  endtask

  function automatic int free_range();
    for (int i = 0; i < HVF_INVALID_RANGES; i++) begin
      if (range_slot[i] < 0) return i;
    end
    return -1;
  endfunction

  // the retirement and the move of oldest valid are one event
  task automatic retire_oldest_range();
    int idx;
    int r;
    int beam;
    idx = range_order.pop_front();
    r = range_slot[idx];
    beam = ranges[r].beam;
    if (older(tb_oldest[beam], ranges[r].last + 1)) tb_oldest[beam] = ranges[r].last + 1;
    push_state(beam, HVF_RANGE_RETIRE, idx, 0, 0, r, 0, 0);
    range_slot[idx] = -1;
  endtask

  task automatic retire_beam_ranges(input int beam);
    int keep[$];
    while (range_order.size() > 0) begin
      int idx;
      idx = range_order.pop_front();
      if (ranges[range_slot[idx]].beam == beam) begin
        push_state(beam, HVF_RANGE_RETIRE, idx, 0, 0, range_slot[idx], 0, 0);
        range_slot[idx] = -1;
      end else begin
        keep.push_back(idx);
      end
    end
    range_order = keep;
  endtask

  // write n rows of a beam, some of them recorded invalid
  task automatic advance(input int beam, input int n, input bit invalid);
    int unsigned from;
    int depth;
    from = tb_issued[beam];
    depth = layouts[cur_layout].depth;
    tb_issued[beam] = from + n;
    if (older(tb_oldest[beam], tb_issued[beam] - depth)) tb_oldest[beam] = tb_issued[beam] - depth;
    if (invalid) begin
      int idx;
      if (free_range() < 0) retire_oldest_range();
      idx = free_range();
      if (idx < 0) begin
        fail("no free range entry");
        return;
      end
      ranges.push_back('{beam, from, from + n - 1, 64'h7fffffffffffffff, 64'h7fffffffffffffff});
      range_slot[idx] = ranges.size() - 1;
      range_order.push_back(idx);
      push_state(beam, HVF_RANGE_ADD, idx, from, from + n - 1, range_slot[idx], from, from);
    end else begin
      push_state(beam, HVF_RANGE_NONE, 0, 0, 0, 0, from, from + n);
    end
  endtask

  task automatic commit(input int beam);
    tb_committed[beam] = tb_issued[beam];
    push_state(beam, HVF_RANGE_NONE, 0, 0, 0, 0, 0, 0);
  endtask

  task automatic restart(input int beam, input int unsigned seq);
    tb_gen[beam] = (tb_gen[beam] + 1) % 256;
    tb_started[beam] = 1'b1;
    tb_gen_start[beam] = seq;
    tb_issued[beam] = seq;
    tb_committed[beam] = seq;
    tb_oldest[beam] = seq;
    push_state(beam, HVF_RANGE_NONE, 0, 0, 0, 0, 0, 0);
    retire_beam_ranges(beam);
  endtask

  // generation bump of every beam, with the new layout taken while it is announced
  task automatic bump();
    for (int b = 0; b < HVF_BEAMS; b++) begin
      tb_gen[b] = (tb_gen[b] + 1) % 256;
      tb_gen_start[b] = tb_issued[b];
      tb_committed[b] = tb_issued[b];
      tb_oldest[b] = tb_issued[b];
      push_state(b, HVF_RANGE_NONE, 0, 0, 0, 0, 0, 0);
    end
    while (range_order.size() > 0) begin
      int idx;
      idx = range_order.pop_front();
      push_state(ranges[range_slot[idx]].beam, HVF_RANGE_RETIRE, idx, 0, 0, range_slot[idx], 0, 0);
      range_slot[idx] = -1;
    end
  endtask

  task automatic new_layout(input int b32, input int subbands, input int depth);
    layout_t l;
    l.base = 64'h1_0000_0000 + longint'($urandom_range(0, 255)) * 256 * 4096;
    l.depth = depth;
    l.b32 = b32;
    l.subbands = subbands;
    l.stride = longint'(depth) * b32 * 32 * subbands + longint'($urandom_range(0, 3)) * 256;
    layouts.push_back(l);
  endtask

  // drive one event per cycle and record what was broadcast
  task automatic drive_ring();
    event_t e;
    ring_t  h;
    if (events.size() == 0) begin
      ing_bc_valid <= 1'b0;
      return;
    end
    e = events.pop_front();
    ing_bc_valid       <= 1'b1;
    ing_bc_beam        <= HVF_BEAM_W'(e.beam);
    ing_bc_started     <= e.started;
    ing_bc_gen         <= HVF_GEN_W'(e.gen);
    ing_bc_gen_start   <= e.gen_start;
    ing_bc_issued      <= e.issued;
    ing_bc_committed   <= e.committed;
    ing_bc_oldest      <= e.oldest;
    ing_bc_issued_slot <= HVF_DEPTH_W'((e.issued - e.gen_start) % layouts[cur_layout].depth);
    ing_bc_range_op    <= HVF_RANGE_OP_W'(e.op);
    ing_bc_range_idx   <= HVF_RANGE_W'(e.idx);
    ing_bc_range_first <= e.rfirst;
    ing_bc_range_last  <= e.rlast;
    // the delay unit marks the job of a slot at any broadcast of another generation of its beam
    for (int k = 0; k < 2; k++) begin
      int j;
      j = slot_job[k];
      if (j >= 0 && !jobs[j].ended && jobs[j].beam == e.beam && jobs[j].gen != e.gen)
        stale_drive[k] = 1'b1;
    end
    h.t = cyc + 1;
    h.started = e.started;
    h.gen = e.gen;
    h.gen_start = e.gen_start;
    h.issued = e.issued;
    h.committed = e.committed;
    h.oldest = e.oldest;
    history[e.beam].push_back(h);
    if (e.op == HVF_RANGE_ADD) ranges[e.rindex].t_add = cyc + 1;
    if (e.op == HVF_RANGE_RETIRE) ranges[e.rindex].t_retire = cyc + 1;
    for (int unsigned r = e.write_from; r != e.write_to; r++) begin
      pend_beam.push_back(e.beam);
      pend_row.push_back(r);
      pend_slot.push_back(int'((r - e.gen_start) % layouts[cur_layout].depth));
      pend_gen.push_back(e.gen);
      pend_layout.push_back(cur_layout);
      pend_t.push_back(cyc + 2);
    end
  endtask

  task automatic apply_writes();
    while (pend_t.size() > 0 && pend_t[0] <= cyc) begin
      int beam;
      int unsigned row;
      int slot;
      int gen;
      int layout;
      beam = pend_beam.pop_front();
      row = pend_row.pop_front();
      slot = pend_slot.pop_front();
      gen = pend_gen.pop_front();
      layout = pend_layout.pop_front();
      void'(pend_t.pop_front());
      mem_slots[(longint'(layout)<<24)+beam*65536+slot] = '{row, gen, cyc};
    end
  endtask

  // ------------------------------------------------------------------
  // jobs and spans

  function automatic void make_bursts(input int s);
    job_t j;
    layout_t l;
    longint unsigned region;
    int slot0;
    int total;
    int q;
    int regbeats;
    j = jobs[spans[s].job];
    l = layouts[j.layout];
    region = l.base + longint'(j.beam) * l.stride + longint'(spans[s].sb) * l.depth * l.b32 * 32;
    slot0 = int'((spans[s].first_abs - j.gen_start) % l.depth);
    regbeats = l.depth * l.b32;
    total = spans[s].rows * l.b32;
    spans[s].burst_first = bursts.size();
    spans[s].burst_count = 0;
    for (int k = 0; k < total; k++) begin
      q = (slot0 * l.b32 + k) % regbeats;
      if (k == 0 || q % HVF_BURST_BEATS == 0) begin
        burst_t b;
        b.addr = region + longint'(q) * 32;
        b.len = 0;
        b.span = s;
        b.beat0 = k;
        b.row_abs = spans[s].first_abs + k / l.b32;
        b.status = 0;
        b.ar = -1;
        b.wrap = (k != 0 && q == 0);
        b.in_tail = (k / l.b32 >= spans[s].rows - spans[s].tail);
        if (k != 0 && q == 0) n_wrap++;
        bursts.push_back(b);
        spans[s].burst_count++;
      end
      bursts[bursts.size()-1].len++;
    end
  endfunction

  // a job over readable rows of a beam, sometimes reaching past committed
  function automatic int plan_job(input int beam, input int max_rows, input int slot,
                                  input bit future);
    job_t j;
    int unsigned lo;
    int unsigned hi;
    int avail;
    int len;
    int unsigned jf;
    int unsigned seq;
    int jid;
    layout_t l;
    int i;
    i = history[beam].size() - 1;
    if (i < 0 || !history[beam][i].started) return -1;
    lo = history[beam][i].oldest;
    hi = history[beam][i].committed;
    avail = int'(hi - lo);
    if (avail < 1) return -1;
    l   = layouts[cur_layout];
    len = $urandom_range(1, (avail < max_rows) ? avail : max_rows);
    jf  = lo + ((avail - len > 0) ? $urandom_range(0, avail - len) : 0);
    if ($urandom_range(0, 1) == 0) jf = lo + $urandom_range(0, (avail - len < 3) ? avail - len : 3);
    seq = jf + $urandom_range(0, 12);
    j.beam = beam;
    j.seq = seq;
    j.gen = history[beam][i].gen;
    j.gen_start = history[beam][i].gen_start;
    j.slot = slot;
    j.layout = cur_layout;
    j.spans_sent = 0;
    j.spans_done = 0;
    j.drop_seen = 1'b0;
    j.ended = 1'b0;
    j.t_acc_last = 0;
    j.t_last_beat = 0;
    j.t_stale = -1;
    jobs.push_back(j);
    jid = jobs.size() - 1;
    for (int sb = 0; sb < l.subbands; sb++) begin
      span_t s;
      int slen;
      int unsigned sf;
      slen = $urandom_range(1, len);
      sf   = jf + $urandom_range(0, len - slen);
      if (future && sb == l.subbands - 1) slen = slen + $urandom_range(1, 4);
      s.job = jid;
      s.sb = sb;
      s.first_abs = sf;
      s.last_abs = sf + slen - 1;
      s.first_off = int'(sf - seq);
      s.last_off = int'(s.last_abs - seq);
      s.rows = slen;
      s.flags = ($urandom_range(0, 9) == 0) ? (1 << HVF_FLAG_TABLE) : 0;
      s.sb_last = (sb == l.subbands - 1);
      s.t_acc = -1;
      s.tail = tail_for(spans.size(), slen);
      spans.push_back(s);
      make_bursts(spans.size() - 1);
      send_queue.push_back(spans.size() - 1);
    end
    return jid;
  endfunction

  // a job whose every subband reads base rows from first_abs and then the rows of its tail
  function automatic int plan_fixed_job(input int beam, input int slot,
                                        input int unsigned first_abs, input int base_rows,
                                        input int tail);
    job_t j;
    int   jid;
    int   i;
    i = history[beam].size() - 1;
    j.beam = beam;
    j.seq = first_abs + 2;
    j.gen = history[beam][i].gen;
    j.gen_start = history[beam][i].gen_start;
    j.slot = slot;
    j.layout = cur_layout;
    j.spans_sent = 0;
    j.spans_done = 0;
    j.drop_seen = 1'b0;
    j.ended = 1'b0;
    j.t_acc_last = 0;
    j.t_last_beat = 0;
    j.t_stale = -1;
    jobs.push_back(j);
    jid = jobs.size() - 1;
    for (int sb = 0; sb < layouts[cur_layout].subbands; sb++) begin
      span_t s;
      s.job = jid;
      s.sb = sb;
      s.first_abs = first_abs;
      s.last_abs = first_abs + base_rows + tail - 1;
      s.first_off = int'(s.first_abs - j.seq);
      s.last_off = int'(s.last_abs - j.seq);
      s.rows = base_rows + tail;
      s.flags = 0;
      s.sb_last = (sb == layouts[cur_layout].subbands - 1);
      s.t_acc = -1;
      s.tail = tail;
      spans.push_back(s);
      make_bursts(spans.size() - 1);
      send_queue.push_back(spans.size() - 1);
    end
    return jid;
  endfunction

  task automatic drive_span();
    int s;
    if (dly_span_valid && dly_span_ready) begin
      s = send_queue.pop_front();
      spans[s].t_acc = cyc;
      jobs[spans[s].job].spans_sent++;
      jobs[spans[s].job].t_acc_last = cyc;
      dly_span_valid <= 1'b0;
      send_busy = 1'b0;
    end
    if (send_busy || send_queue.size() == 0) return;
    s = send_queue[0];
    if (slot_job[jobs[spans[s].job].slot] != spans[s].job) return;
    if ($urandom_range(0, 99) < span_gap_pct) return;
    dly_span_valid <= 1'b1;
    dly_span_slot <= jobs[spans[s].job].slot[0];
    dly_span_sb <= HVF_SB_W'(spans[s].sb);
    dly_span_first <= HVF_ROWOFF_W'(spans[s].first_off);
    dly_span_last <= HVF_ROWOFF_W'(spans[s].last_off);
    dly_span_flags <= HVF_FLAGS_W'(spans[s].flags);
    dly_span_sb_last <= spans[s].sb_last;
    dly_span_job <= '0;
    dly_span_job[HVF_JOB_BEAM_LSB+:HVF_JOB_BEAM_W] <= HVF_JOB_BEAM_W'(jobs[spans[s].job].beam);
    dly_span_job[HVF_JOB_SEQ_LSB+:HVF_SEQ_W] <= jobs[spans[s].job].seq;
    dly_span_job[HVF_JOB_GEN_LSB+:HVF_GEN_W] <= HVF_GEN_W'(jobs[spans[s].job].gen);
    dly_span_job[HVF_JOB_BANK_LSB] <= jobs[spans[s].job].layout[0];
    dly_span_tail <= HVF_WIN_W'(spans[s].tail);
    send_busy = 1'b1;
  endtask

  // ------------------------------------------------------------------
  // memory

  task automatic mem_ar();
    if (m_axi_arvalid && m_axi_arready) begin
      ar_t a;
      mem_burst_t m;
      int found;
      a.addr = m_axi_araddr;
      a.len = int'(m_axi_arlen) + 1;
      a.id = int'(m_axi_arid);
      a.beats = 0;
      a.err = 1'b0;
      a.t_last = 0;
      a.t_ar = cyc;
      a.strict = (ar_ready_run >= 8);
      a.done = 1'b0;
      a.burst = -1;
      if (m_axi_arsize != 3'd5 || m_axi_arburst != 2'b01) fail("AR size or burst type");
      if (a.id != ar_count % HVF_RD_IDS) fail($sformatf("ARID %0d out of turn", a.id));
      if (a.addr[7:0] + a.len * 32 > 256 || a.addr[4:0] != 0)
        fail($sformatf("AR %h len %0d leaves its 256-byte block", a.addr, a.len));
      ar_count++;
      outstanding++;
      if (outstanding > max_outstanding) max_outstanding = outstanding;
      if (outstanding > HVF_RD_OUTSTANDING) fail($sformatf("%0d bursts outstanding", outstanding));
      // bursts are tied to their reads at release, in order; here the address must only be one
      // that a span still to be released needs
      found = -1;
      if (sb_span < spans.size()) begin
        for (int i = spans[sb_span].burst_first; i < bursts.size(); i++) begin
          if (bursts[i].addr == a.addr && bursts[i].len == a.len) begin
            found = i;
            break;
          end
        end
      end
      if (found < 0) fail($sformatf("AR %h len %0d matches no expected burst", a.addr, a.len));
      ars.push_back(a);
      ar_wait.push_back(ars.size() - 1);
      m.ar = ars.size() - 1;
      m.due = cyc + $urandom_range(lat_min, lat_max);
      m.err_beat = ($urandom_range(0, 99) < err_pct) ? $urandom_range(0, a.len - 1) : -1;
      mem_q[a.id].push_back(m);
    end
    ar_ready_run = m_axi_arready ? ar_ready_run + 1 : 0;
    m_axi_arready <= ($urandom_range(0, 99) < ar_ready_pct);
  endtask

  task automatic mem_r();
    int ids[$];
    int id;
    mem_burst_t m;
    if (m_axi_rvalid && m_axi_rready) begin
      id = int'(m_axi_rid);
      m = mem_q[id][0];
      ar_data[m.ar*8+mem_beat[id]] = m_axi_rdata;
      if (m_axi_rresp != RESP_OKAY) ars[m.ar].err = 1'b1;
      ars[m.ar].beats++;
      if (rate_on) begin
        if (rate_first < 0) rate_first = cyc;
        rate_last = cyc;
        rate_beats++;
      end
      mem_beat[id]++;
      if (m_axi_rlast) begin
        ars[m.ar].t_last = cyc;
        ars[m.ar].done   = 1'b1;
        if (ars[m.ar].err) n_err_bursts++;
        void'(mem_q[id].pop_front());
        mem_beat[id] = 0;
        outstanding--;
      end
      m_axi_rvalid <= 1'b0;
    end else if (m_axi_rvalid) begin
      return;
    end
    for (int i = 0; i < HVF_RD_IDS; i++) begin
      if (mem_q[i].size() > 0 && mem_q[i][0].due <= cyc) ids.push_back(i);
    end
    if (ids.size() == 0) return;
    id = ids[$urandom_range(0, ids.size()-1)];
    m  = mem_q[id][0];
    m_axi_rvalid <= 1'b1;
    m_axi_rid <= HVF_AXI_IDW'(id);
    m_axi_rdata <= mem_read(ars[m.ar].addr + longint'(mem_beat[id]) * 32);
    m_axi_rresp <= (m.err_beat == mem_beat[id]) ? RESP_SLVERR : RESP_OKAY;
    m_axi_rlast <= (mem_beat[id] == ars[m.ar].len - 1);
  endtask

  // ------------------------------------------------------------------
  // credits returned by the mask some cycles after a subband ends

  task automatic drive_credit();
    msk_credit_valid <= 1'b0;
    if (credit_due.size() > 0 && credit_due[0] <= cyc) begin
      void'(credit_due.pop_front());
      msk_credit_valid <= 1'b1;
      msk_credit_words <= HVF_POOLCNT_W'(credit_words[0]);
      tb_credits += credit_words.pop_front();
    end
  endtask

  // ------------------------------------------------------------------
  // scoreboard: every beat predicted in order

  task automatic finish_subband(input span_t s, input bit token);
    int jid;
    bit dropped;
    jid = s.job;
    dropped = (fch_bt_drop == HVF_DROP_GENERATION);
    if (fch_bt_flags[HVF_FLAG_TABLE] != s.flags[HVF_FLAG_TABLE])
      fail($sformatf("span %0d TABLE flag %b", sb_span, fch_bt_flags[HVF_FLAG_TABLE]));
    if (fch_bt_flags[HVF_FLAG_GAP]) n_gap_sb++;
    if (fch_bt_flags[HVF_FLAG_RACE]) n_race_sb++;
    if (fch_bt_flags[HVF_FLAG_RDERR]) n_rderr_sb++;
    if (!token && !dropped) begin
      if (fch_bt_flags[HVF_FLAG_GAP] != (sb_zero_gap > 0))
        fail($sformatf(
             "span %0d GAP %b with %0d bursts not issued",
             sb_span,
             fch_bt_flags[HVF_FLAG_GAP],
             sb_zero_gap
             ));
      if (fch_bt_flags[HVF_FLAG_RDERR] != (sb_err > 0))
        fail(
            $sformatf(
            "span %0d RDERR %b with %0d error bursts", sb_span, fch_bt_flags[HVF_FLAG_RDERR], sb_err
            ));
      if (sb_race_req > 0 && !fch_bt_flags[HVF_FLAG_RACE])
        fail($sformatf("span %0d RACE missing", sb_span));
      if (sb_race_ok == 0 && fch_bt_flags[HVF_FLAG_RACE])
        fail($sformatf("span %0d RACE without cause", sb_span));
      if (!sb_true_data && (fch_bt_flags & ((1 << HVF_FLAG_GAP) | (1 << HVF_FLAG_RACE) |
                                            (1 << HVF_FLAG_RDERR))) == 0)
        fail($sformatf("span %0d passed overwritten or missing rows unflagged", sb_span));
    end
    if (fch_bt_job_end != s.sb_last)
      fail($sformatf("span %0d job_end %b", sb_span, fch_bt_job_end));
    if (s.sb_last) begin
      bit req;
      longint t;
      t = jobs[jid].t_acc_last;
      if (jobs[jid].t_last_beat - 1 > t) t = jobs[jid].t_last_beat - 1;
      req = gen_bad_at(jid, t) || stale_by(jid, t);
      if (dropped && !gen_bad_at(jid, cyc) && !stale_by(jid, cyc))
        fail($sformatf("job %0d dropped without cause", jid));
      if (!dropped && req) fail($sformatf("job %0d not dropped", jid));
      if (dropped) n_drop_jobs++;
      jobs[jid].ended = 1'b1;
      n_jobs_done++;
      if (slot_job[jobs[jid].slot] == jid) slot_job[jobs[jid].slot] = -1;
      if (jid == rate_job) rate_on = 1'b0;
    end
    // the mask returns b32 credits for a data subband, one for a token
    credit_words.push_back(token ? 1 : layouts[jobs[jid].layout].b32);
    credit_due.push_back(cyc + $urandom_range(credit_delay_min, credit_delay_max));
    sb_span++;
    sb_beat = 0;
    sb_zero_gap = 0;
    sb_race_req = 0;
    sb_race_ok = 0;
    sb_err = 0;
    sb_true_data = 1'b1;
  endtask

  task automatic check_beat();
    span_t s;
    job_t j;
    layout_t l;
    int b32;
    int row;
    int group;
    bit dropped;
    if (!fch_bt_valid) return;
    n_beats++;
    if (sb_span >= spans.size()) begin
      fail("beat with no span outstanding");
      return;
    end
    s = spans[sb_span];
    j = jobs[s.job];
    l = layouts[j.layout];
    b32 = l.b32;
    dropped = (fch_bt_drop == HVF_DROP_GENERATION);
    if (fch_bt_drop != HVF_DROP_NONE && !dropped) fail($sformatf("drop reason %0d", fch_bt_drop));
    if (j.drop_seen && !dropped) fail($sformatf("job %0d lost its drop mark", s.job));
    if (dropped) jobs[s.job].drop_seen = 1'b1;
    if (fch_bt_slot != j.slot[0] || int'(fch_bt_sb) != s.sb)
      fail($sformatf("beat slot %0d sb %0d, expected %0d %0d", fch_bt_slot, fch_bt_sb, j.slot, s.sb
           ));
    if (int'(fch_bt_tail) != s.tail)
      fail($sformatf(
           "span %0d beat %0d tail %0d, expected %0d", sb_span, sb_beat, fch_bt_tail, s.tail));
    n_tail_checks++;

    // a token stands for the whole subband
    if (sb_beat == 0 && fch_bt_token) begin
      bit allowed;
      n_token++;
      if (!(fch_bt_first && fch_bt_last && fch_bt_sb_end))
        fail($sformatf("span %0d token without first, last and sb_end", sb_span));
      allowed = stale_at(s.job, s.first_abs, s.last_abs, cyc) ||
          future_at(s.job, s.last_abs, s.t_acc) || gen_bad_at(s.job, cyc) || j.drop_seen ||
          dropped || stale_by(s.job, cyc);
      if (!allowed) fail($sformatf("span %0d passed as a token without cause", sb_span));
      if (!dropped && !fch_bt_flags[HVF_FLAG_GAP])
        fail($sformatf("span %0d token without GAP", sb_span));
      if (s.tail > 0) n_tail_tokens++;
      // a subband whose rows without the tail could be read
      if (!dropped && s.tail > 0 && !stale_at(
              s.job, s.first_abs, s.last_abs - s.tail, s.t_acc
          ) && !future_at(
              s.job, s.last_abs - s.tail, s.t_acc
          ) && !gen_bad_at(
              s.job, cyc
          ) && !stale_by(
              s.job, cyc
          ))
        n_tail_gap_token++;
      for (int i = s.burst_first; i < s.burst_first + s.burst_count; i++) begin
        if (bursts[i].status == 1)
          fail($sformatf("span %0d token after a read was issued", sb_span));
        bursts[i].status = 2;
      end
      // one credit before the token
      tb_credits -= 1;
      if (tb_credits == 0) n_token_last_credit++;
      if (tb_credits < min_credits) min_credits = tb_credits;
      if (tb_credits < 0) fail($sformatf("token released with %0d credits", tb_credits + 1));
      finish_subband(s, 1'b1);
      return;
    end
    if (sb_beat == 0 && !allowed_rows(s))
      fail($sformatf("span %0d read although unreadable", sb_span));

    // rows of the span in order
    row   = s.first_off + sb_beat / b32;
    group = sb_beat % b32;
    if (fch_bt_token) fail($sformatf("span %0d token in the middle of its rows", sb_span));
    if (int'(signed'(fch_bt_row)) != row || int'(fch_bt_group) != group)
      fail($sformatf(
           "span %0d beat %0d row %0d group %0d, expected %0d %0d",
           sb_span,
           sb_beat,
           signed'(fch_bt_row),
           fch_bt_group,
           row,
           group
           ));
    if (int'(fch_bt_chgroup) != (s.sb * b32 + group) % (1 << HVF_GROUP_W))
      fail($sformatf("span %0d chgroup %0d", sb_span, fch_bt_chgroup));
    if (fch_bt_first != (row == s.first_off) || fch_bt_last != (row == s.last_off))
      fail($sformatf(
           "span %0d beat %0d first %b last %b", sb_span, sb_beat, fch_bt_first, fch_bt_last));
    if (fch_bt_sb_end != (sb_beat == s.rows * b32 - 1))
      fail($sformatf("span %0d beat %0d sb_end %b", sb_span, sb_beat, fch_bt_sb_end));
    if (!fch_bt_sb_end && fch_bt_job_end) fail("job_end before the subband ends");

    // credit of the subband's words before its last row
    if (fch_bt_last && group == 0) begin
      tb_credits -= b32;
      if (tb_credits < min_credits) min_credits = tb_credits;
      if (tb_credits < 0) fail($sformatf("last row released with %0d credits", tb_credits + b32));
    end

    // data from the burst that holds this beat
    begin
      int bi;
      int k;
      bi = s.burst_first;
      while (bi + 1 < s.burst_first + s.burst_count && bursts[bi+1].beat0 <= sb_beat) bi++;
      k = sb_beat - bursts[bi].beat0;
      if (k == 0) begin
        // the oldest read not yet released belongs to this burst, or the burst was not read
        if (ar_wait.size() > 0 && ars[ar_wait[0]].addr == bursts[bi].addr &&
            ars[ar_wait[0]].len == bursts[bi].len) begin
          bursts[bi].status = 1;
          bursts[bi].ar = ar_wait.pop_front();
          ars[bursts[bi].ar].burst = bi;
          if (jobs[s.job].t_last_beat < ars[bursts[bi].ar].t_last)
            jobs[s.job].t_last_beat = ars[bursts[bi].ar].t_last;
        end else begin
          bursts[bi].status = 2;
        end
        if (bursts[bi].status == 2) begin
          n_zero_bursts++;
          if (!dropped && bursts[bi].in_tail) n_tail_gap++;
          if (!dropped) begin
            sb_zero_gap++;
            if (!(stale_at(
                    s.job, bursts[bi].row_abs, bursts[bi].row_abs, cyc
                ) || future_at(
                    s.job, s.last_abs, s.t_acc
                ) || gen_bad_at(
                    s.job, cyc
                )))
              fail($sformatf(
                   "span %0d burst at %h not issued without cause", sb_span, bursts[bi].addr));
          end
        end else begin
          ar_t a;
          a = ars[bursts[bi].ar];
          if (!a.done) fail($sformatf("span %0d burst released before its last beat", sb_span));
          if (a.err) sb_err++;
          if (race_at(s.job, bursts[bi].row_abs, a.t_last - 1)) sb_race_req++;
          if (bursts[bi].in_tail) begin
            if (race_at(s.job, bursts[bi].row_abs, a.t_last - 1)) n_tail_race++;
            if (a.err) n_tail_rderr++;
            if (bursts[bi].wrap) n_tail_wrap++;
          end
          // with the read address channel free, the issue check is at most a few cycles old
          if (a.strict && (gone_at(
                  s.job, bursts[bi].row_abs, a.t_ar - ISSUE_WINDOW
              ) || gen_bad_at(
                  s.job, a.t_ar - ISSUE_WINDOW
              )))
            fail($sformatf(
                 "span %0d burst at %h issued after its row or generation was gone", sb_span, a.addr
                 ));
          if (race_at(s.job, bursts[bi].row_abs, a.t_last + RACE_WINDOW)) sb_race_ok++;
        end
      end
      if (bursts[bi].status == 2) begin
        if (fch_bt_data !== '0)
          fail($sformatf("span %0d beat %0d of a burst not read is not zero", sb_span, sb_beat));
        sb_true_data = 1'b0;
      end else begin
        if (fch_bt_data !== ar_data[bursts[bi].ar*8+k])
          fail($sformatf("span %0d beat %0d data differs from the memory's", sb_span, sb_beat));
        if (fch_bt_data !== truth(j.beam, j.gen, s.first_abs + sb_beat / b32, s.sb, group))
          sb_true_data = 1'b0;
      end
    end
    checks++;
    if (fch_bt_sb_end) begin
      finish_subband(s, 1'b0);
    end else begin
      sb_beat++;
    end
  endtask

  // the mark as the fetch samples it at this edge, owned by the slot's job from its first
  // accepted span
  task automatic observe_stale();
    for (int k = 0; k < 2; k++) begin
      int j;
      j = slot_job[k];
      if (j >= 0 && !jobs[j].ended && jobs[j].spans_sent > 0) begin
        if (dly_slot_stale[k] !== stale_drive[k])
          fail($sformatf("slot %0d stale mark %b, the delay unit's is %b", k, dly_slot_stale[k],
                         stale_drive[k]));
        if (dly_slot_stale[k] === 1'b1 && jobs[j].t_stale < 0) jobs[j].t_stale = cyc;
      end
    end
  endtask

  function automatic bit allowed_rows(input span_t s);
    return !stale_at(s.job, s.first_abs, s.last_abs, s.t_acc) &&
        !future_at(s.job, s.last_abs, cyc) && !gen_bad_at(s.job, s.t_acc);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (fch_evt[HVF_EVT_RD_ERROR]) n_evt_rderr++;
      if (fch_evt[HVF_EVT_RACE]) n_evt_race++;
      if (fch_evt[HVF_EVT_GAP]) n_evt_gap++;
      if ((fch_evt & ~((32'd1 << HVF_EVT_RD_ERROR) | (32'd1 << HVF_EVT_RACE) | (32'd1 << HVF_EVT_GAP))) != 0)
        fail("event on a line the fetch does not own");
    end
  end

  // ------------------------------------------------------------------
  // main loop, one pass per clock edge

  longint last_progress = 0;
  int seen_beats = 0;

  always @(posedge clk) begin
    cyc++;
    if (cyc > WATCHDOG_CYCLES) begin
      fail("watchdog: cycle limit reached");
      $finish;
    end
    if (rst_n) begin
      if (!m_axi_rready) fail("rready low outside reset");
      observe_stale();
      check_beat();
      if (n_beats != seen_beats) begin
        seen_beats = n_beats;
        last_progress = cyc;
      end
      if (send_queue.size() == 0 && sb_span >= spans.size()) last_progress = cyc;
      if (cyc - last_progress > STALL_CYCLES) begin
        fail($sformatf(
             "watchdog: no beat for %0d cycles (span %0d of %0d)",
             STALL_CYCLES,
             sb_span,
             spans.size()
             ));
        $finish;
      end
      apply_writes();
      mem_ar();
      mem_r();
      drive_ring();
      drive_span();
      drive_credit();
      // the whole vector in one assignment, because Verilator can keep only the last of two
      // runs of one bit-select nonblocking assignment in a time step
      dly_slot_stale <= stale_drive;
    end else begin
      if (m_axi_rready || m_axi_arvalid || fch_bt_valid) fail("port active in reset");
    end
  end

  // ------------------------------------------------------------------
  // stimulus

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_idle();
    while (send_queue.size() > 0 || sb_span < spans.size() || events.size() > 0) @(posedge clk);
  endtask

  function automatic int take_slot();
    for (int k = 0; k < 2; k++) begin
      int s;
      s = (next_slot + k) % 2;
      if (slot_job[s] < 0) begin
        next_slot = (s + 1) % 2;
        return s;
      end
    end
    return -1;
  endfunction

  task automatic start_job(input int beam, input int max_rows, input bit future);
    int s;
    int jid;
    s = take_slot();
    while (s < 0) begin
      @(posedge clk);
      s = take_slot();
    end
    jid = plan_job(beam, max_rows, s, future);
    if (jid >= 0) begin
      slot_job[s] = jid;
      stale_drive[s] = 1'b0;
    end
  endtask

  task automatic start_fixed_job(input int beam, input int unsigned first_abs, input int base_rows,
                                 input int tail);
    int s;
    s = take_slot();
    while (s < 0) begin
      @(posedge clk);
      s = take_slot();
    end
    slot_job[s] = plan_fixed_job(beam, s, first_abs, base_rows, tail);
    stale_drive[s] = 1'b0;
  endtask

  // the newest layout goes to the bank the layout before the current one used, once its
  // jobs are done; jobs of the current layout run on under the old geometry until the bump
  task automatic announce_layout();
    layout_t l;
    int next;
    bit busy;
    next = layouts.size() - 1;
    l = layouts[next];
    do begin
      busy = 1'b0;
      foreach (jobs[i]) if (!jobs[i].ended && jobs[i].layout <= next - 2) busy = 1'b1;
      if (busy) @(posedge clk);
    end while (busy);
    cfg_ring_base   <= HVF_AXI_AW'(l.base);
    cfg_beam_stride <= HVF_AXI_AW'(l.stride);
    cfg_ring_depth  <= HVF_DEPTH_W'(l.depth);
    cfg_bank_param  <= bank_params();
    wait_cycles(50);
    ing_bump_busy <= 1'b1;
    cur_layout = next;
    bump();
    while (events.size() > 0) @(posedge clk);
    @(posedge clk);
    ing_bump_busy <= 1'b0;
  endtask

  task automatic fill_beam(input int beam, input int rows);
    int unsigned seq;
    seq = $urandom;
    if (!tb_started[beam]) restart(beam, seq);
    while (rows > 0) begin
      int n;
      n = (rows < 16) ? rows : 16;
      advance(beam, n, 1'b0);
      rows -= n;
    end
    commit(beam);
    while (events.size() > 0) @(posedge clk);
  endtask

  // writer activity during reads
  task automatic writer_step();
    int beam;
    beam = $urandom_range(0, ACTIVE_BEAMS - 1);
    if (!tb_started[beam] || events.size() > 2) return;
    if ($urandom_range(0, 99) < writer_pct) begin
      advance(beam, $urandom_range(1, 6), ($urandom_range(0, 99) < invalid_pct));
      if ($urandom_range(0, 3) != 0) commit(beam);
    end
  endtask

  task automatic pick_layout();
    int b32;
    int subbands;
    int depth;
    int tries;
    tries = 0;
    do begin
      case ($urandom_range(
          0, 5
      ))
        0: b32 = 1;
        1: b32 = 3;
        2: b32 = 8;
        3: b32 = 32;
        4: b32 = 2;
        default: b32 = $urandom_range(1, 32);
      endcase
      subbands = $urandom_range(4, HVF_SB_MAX < 6 ? HVF_SB_MAX : 6);
      tries++;
    end while (b32 * 32 * subbands > HVF_CH_MAX && tries < 100);
    if (b32 * 32 * subbands > HVF_CH_MAX) begin
      b32 = HVF_CH_MAX / 32 / 4;
      if (b32 > 32) b32 = 32;
      subbands = 4;
    end
    depth = 8 * $urandom_range(4, 24);
    new_layout(b32, subbands, depth);
  endtask

  task automatic do_reset(input int hold);
    @(negedge clk);
    rst_n = 1'b0;
    dly_span_valid <= 1'b0;
    m_axi_rvalid <= 1'b0;
    m_axi_arready <= 1'b0;
    ing_bc_valid <= 1'b0;
    msk_credit_valid <= 1'b0;
    ing_bump_busy <= 1'b0;
    dly_slot_stale <= '0;
    stale_drive = '0;
    send_busy = 1'b0;
    send_queue.delete();
    events.delete();
    pend_t.delete();
    pend_row.delete();
    pend_beam.delete();
    pend_slot.delete();
    pend_gen.delete();
    pend_layout.delete();
    credit_due.delete();
    credit_words.delete();
    tb_credits = HVF_POOL_WORDS;
    for (int i = 0; i < HVF_RD_IDS; i++) begin
      mem_q[i].delete();
      mem_beat[i] = 0;
    end
    outstanding = 0;
    ar_count = 0;
    // an error burst that ended just before the reset may lose its event in the pipeline
    foreach (ars[i]) if (ars[i].err && ars[i].done && ars[i].t_last > cyc - 8) rderr_slack++;
    for (int b = 0; b < HVF_BEAMS; b++) begin
      tb_started[b] = 1'b0;
      tb_gen[b] = 0;
      history[b].delete();
    end
    foreach (range_slot[i]) range_slot[i] = -1;
    range_order.delete();
    foreach (ranges[i]) if (ranges[i].t_retire > cyc) ranges[i].t_retire = cyc;
    foreach (jobs[i]) jobs[i].ended = 1'b1;
    slot_job[0] = -1;
    slot_job[1] = -1;
    sb_span = spans.size();
    sb_beat = 0;
    sb_zero_gap = 0;
    sb_race_req = 0;
    sb_race_ok = 0;
    sb_err = 0;
    sb_true_data = 1'b1;
    ar_wait.delete();
    epoch_start = cyc + hold + 2;
    repeat (hold) @(negedge clk);
    // a span and a broadcast are waiting in the first cycle after reset
    for (int b = 0; b < HVF_BEAMS; b++) history[b].push_back('{0, 1'b0, 0, 0, 0, 0, 0});
    jobs.push_back('{0, 32'd100, 0, 0, 0, cur_layout, 0, 0, 0, 0, 0, 0, -1});
    begin
      span_t s;
      for (int sb = 0; sb < layouts[cur_layout].subbands; sb++) begin
        s.job = jobs.size() - 1;
        s.sb = sb;
        s.first_abs = 100;
        s.last_abs = 101;
        s.first_off = 0;
        s.last_off = 1;
        s.rows = 2;
        s.flags = 0;
        s.sb_last = (sb == layouts[cur_layout].subbands - 1);
        s.t_acc = -1;
        s.tail = tail_for(spans.size(), s.rows);
        spans.push_back(s);
        make_bursts(spans.size() - 1);
        send_queue.push_back(spans.size() - 1);
      end
      slot_job[0] = jobs.size() - 1;
      jobs[jobs.size()-1].slot = 0;
      stale_drive = '0;
    end
    restart(1, 32'd5000);
    rst_n = 1'b1;
    drive_span();
    drive_ring();
    dly_slot_stale <= stale_drive;
  endtask

  initial begin
    int b32;
    int subbands;
    int rows;
    foreach (range_slot[i]) range_slot[i] = -1;
    for (int i = 0; i < HVF_RD_IDS; i++) mem_beat[i] = 0;
    for (int b = 0; b < HVF_BEAMS; b++) history[b].push_back('{0, 1'b0, 0, 0, 0, 0, 0});
    #1 rst_n = 1'b0;

    // full-rate read on one long job, fixed 200-cycle memory
    subbands = HVF_CH_MAX / 256;
    b32 = 8;
    if (subbands > HVF_SB_MAX) begin
      subbands = HVF_SB_MAX;
      b32 = HVF_CH_MAX / 32 / subbands;
    end
    new_layout(b32, subbands, 2048);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    announce_layout();
    fill_beam(0, 1024);
    rows = 8192 / (subbands * b32);
    if (rows < 16) rows = 16;
    credit_delay_max = 24;
    begin
      int jid;
      int s;
      s = take_slot();
      slot_job[s] = -2;
      jobs.push_back('{0, tb_issued[0] - 1000, tb_gen[0], tb_gen_start[0], s, cur_layout, 0, 0, 0,
                     0, 0, 0, -1});
      jid = jobs.size() - 1;
      for (int sb = 0; sb < subbands; sb++) begin
        span_t sp;
        sp.job = jid;
        sp.sb = sb;
        sp.first_abs = jobs[jid].seq;
        sp.last_abs = jobs[jid].seq + rows - 1;
        sp.first_off = 0;
        sp.last_off = rows - 1;
        sp.rows = rows;
        sp.flags = 0;
        sp.sb_last = (sb == subbands - 1);
        sp.t_acc = -1;
        sp.tail = tail_for(spans.size(), sp.rows);
        spans.push_back(sp);
        make_bursts(spans.size() - 1);
        send_queue.push_back(spans.size() - 1);
      end
      slot_job[s] = jid;
      stale_drive[s] = 1'b0;
      rate_job = jid;
      rate_on  = 1'b1;
    end
    wait_idle();
    begin
      real data_use;
      data_use = (rate_last > rate_first) ? real'(rate_beats) / real'(rate_last - rate_first + 1) : 0.0;
      $display("FIGURE fetch_read_data_use %0.3f", data_use);
      if (data_use < RATE_TARGET)
        fail($sformatf("read data use %0.3f below %0.2f", data_use, RATE_TARGET));
    end

    // a slow mask keeps the word pool empty, so releases wait for credits
    begin
      int wide;
      wide = HVF_CH_MAX / 32 / 4;
      if (wide > 32) wide = 32;
      new_layout(wide, 4, 64);
      announce_layout();
      fill_beam(0, 40);
      credit_delay_min = 300;
      credit_delay_max = 400;
      lat_min = 20;
      lat_max = 60;
      min_credits = HVF_POOL_WORDS;
      for (int n = 0; n < 6; n++) start_job(0, 2, 1'b0);
      wait_idle();
      if (min_credits >= wide)
        fail($sformatf("the word pool never ran short (%0d credits at least)", min_credits));
      credit_delay_min = 1;
    end

    // jobs dropped by a restart pass as tokens, and with a slow mask the tokens wait for credits;
    // one-credit subbands empty the pool exactly
    begin
      int tokens_before;
      new_layout(1, HVF_SB_MAX, 64);
      announce_layout();
      fill_beam(0, 40);
      tokens_before = n_token_last_credit;
      credit_delay_min = 2000;
      credit_delay_max = 2400;
      for (int n = 0; n < 12; n++) begin
        start_job(0, 2, 1'b0);
        restart(0, tb_issued[0] + 100000);
        fill_beam(0, 8);
      end
      wait_idle();
      if (n_token_last_credit == tokens_before) fail("no token waited for a credit");
      credit_delay_min = 1;
    end

    // 256 restarts bring a beam back to the generation of its job and refill the job's rows,
    // once while the job's bursts are in flight and once before its spans reach the fetch;
    // only the stale mark can drop these jobs
    begin
      int unsigned start;
      int unsigned top;
      new_layout(1, 4, 64);
      announce_layout();
      fill_beam(0, 40);
      credit_delay_min = 1;
      credit_delay_max = 20;
      for (int round = 0; round < 2; round++) begin
        int jid;
        start = tb_gen_start[0];
        top = tb_issued[0];
        lat_min = (round == 0) ? 3000 : 1;
        lat_max = lat_min;
        if (round == 1) span_gap_pct = 100;
        start_job(0, 4, 1'b0);
        jid = jobs.size() - 1;
        if (round == 0) begin
          while (jobs[jid].spans_sent < layouts[jobs[jid].layout].subbands) @(posedge clk);
          wait_cycles(40);
          if (outstanding == 0) fail("no read in flight before the restarts");
        end
        for (int n = 1; n < 256; n++) restart(0, top + 32'd100000 * n);
        restart(0, start);
        fill_beam(0, int'(top - start));
        if (tb_gen[0] != jobs[jid].gen) fail("restarts did not bring the job's generation back");
        span_gap_pct = 0;
        wait_idle();
        if (!jobs[jid].drop_seen)
          fail($sformatf("job %0d read after 256 generation changes of its beam", jid));
      end
      lat_min = 1;
      lat_max = MAX_LATENCY;
    end

    // random traffic with a writer racing the reads
    ar_ready_pct = 70;
    err_pct = 4;
    lat_min = 1;
    lat_max = MAX_LATENCY;
    writer_pct = 30;
    invalid_pct = 15;
    span_gap_pct = 30;
    credit_delay_max = 60;
    for (int phase = 0; phase < 3; phase++) begin
      // a new layout takes a bump; jobs of the old one still in flight are dropped
      // spans of the old layout are still arriving while the geometry registers change
      while (send_queue.size() > 0) @(posedge clk);
      pick_layout();
      start_job($urandom_range(0, ACTIVE_BEAMS - 1), 6, 1'b0);
      announce_layout();
      for (int b = 0; b < ACTIVE_BEAMS; b++) fill_beam(b, layouts[cur_layout].depth / 2 + 8);
      // short subbands with a slow mask run the fetch out of credits
      credit_delay_max = (phase == 1) ? 300 : 60;
      for (int n = 0; n < RANDOM_JOBS; n++) begin
        int beam;
        beam = $urandom_range(0, ACTIVE_BEAMS - 1);
        begin
          int max_rows;
          max_rows = 1200 / (layouts[cur_layout].subbands * layouts[cur_layout].b32);
          if (max_rows > layouts[cur_layout].depth - 4) max_rows = layouts[cur_layout].depth - 4;
          if (phase == 1 || max_rows < 1 || (phase == 2 && n % 8 == 4))
            max_rows = (max_rows < 1 || max_rows > 6) ? 6 : max_rows;
          start_job(beam, max_rows, ($urandom_range(0, 19) == 0));
        end
        for (int k = $urandom_range(0, 40); k > 0; k--) begin
          writer_step();
          @(posedge clk);
        end
        // restart a beam once its job's reads are issued, so the reads return stale
        if (phase == 2 && n % 8 == 4) begin
          int jid;
          jid = jobs.size() - 1;
          if (jobs[jid].beam == beam && !jobs[jid].ended) begin
            while (jobs[jid].spans_sent < layouts[jobs[jid].layout].subbands) @(posedge clk);
            wait_cycles(12);
            restart(beam, tb_issued[beam] + 100000);
          end
        end
        if (phase == 1 && n == RANDOM_JOBS / 2) begin
          wait_cycles($urandom_range(20, 300));
          do_reset($urandom_range(1, 4));
          announce_layout();
          for (int b = 0; b < ACTIVE_BEAMS; b++) fill_beam(b, layouts[cur_layout].depth / 2 + 8);
        end
      end
      while (send_queue.size() > 0 || (phase == 2 && sb_span < spans.size())) begin
        writer_step();
        @(posedge clk);
      end
    end
    wait_idle();
    wait_cycles(MAX_LATENCY + 100);

    // rows added by a tail across the ring wrap, in an invalid range, past committed, hit by a
    // race, a gap at issue and an error response; one row a beat and 64 rows a region
    begin
      int unsigned wrap_row;
      int unsigned first;
      int jid;
      ar_ready_pct = 100;
      err_pct = 0;
      lat_min = 1;
      lat_max = 40;
      writer_pct = 0;
      invalid_pct = 0;
      span_gap_pct = 0;
      credit_delay_min = 1;
      credit_delay_max = 20;
      new_layout(1, 4, 64);
      announce_layout();
      fill_beam(0, 100);

      // the region's first slot is the third row of the tail
      wrap_row = tb_committed[0] - 4;
      while ((wrap_row - tb_gen_start[0]) % 64 != 0) wrap_row--;
      first = wrap_row - 7;
      if (older(first, tb_oldest[0])) fail("no readable rows for the tail across the wrap");
      start_fixed_job(0, first, 5, 6);
      wait_idle();

      // an invalid range, then rows not yet committed, each met only by the tail
      first = tb_issued[0];
      advance(0, 12, 1'b0);
      advance(0, 3, 1'b1);
      advance(0, 4, 1'b0);
      commit(0);
      while (events.size() > 0) @(posedge clk);
      start_fixed_job(0, first, 12, 3);
      wait_idle();
      first = tb_issued[0];
      advance(0, 10, 1'b0);
      commit(0);
      advance(0, 4, 1'b0);
      while (events.size() > 0) @(posedge clk);
      start_fixed_job(0, first, 10, 3);
      wait_idle();
      commit(0);

      // three base rows end a block and a tail of 16 rows fills the next two; with the address
      // channel held, two bursts wait in its register slice and the third at the issue check,
      // then the writer overtakes every row, so the two return RACE and the third is a GAP
      fill_beam(0, 40);
      first = tb_committed[0] - 19;
      while ((first - tb_gen_start[0]) % 8 != 5) first--;
      ar_ready_pct = 0;
      lat_min = 30;
      lat_max = 30;
      start_fixed_job(0, first, 3, 16);
      jid = jobs.size() - 1;
      while (jobs[jid].spans_sent < layouts[cur_layout].subbands) @(posedge clk);
      wait_cycles(30);
      advance(0, 64 + 24, 1'b0);
      commit(0);
      while (events.size() > 0) @(posedge clk);
      wait_cycles(4);
      ar_ready_pct = 100;
      wait_idle();

      // an error response on every burst, the tail's own included
      fill_beam(0, 40);
      first = tb_committed[0] - 12;
      while ((first - tb_gen_start[0]) % 8 != 5) first--;
      err_pct = 100;
      lat_min = 1;
      lat_max = 40;
      start_fixed_job(0, first, 3, 8);
      wait_idle();
      err_pct = 0;
      wait_cycles(MAX_LATENCY);
    end

    // totals
    if (n_evt_rderr > n_err_bursts || n_evt_rderr < n_err_bursts - rderr_slack)
      fail($sformatf("%0d RD_ERROR events for %0d error bursts", n_evt_rderr, n_err_bursts));
    if (n_evt_race != n_race_sb)
      fail($sformatf("%0d RACE events for %0d subbands", n_evt_race, n_race_sb));
    if (n_evt_gap != n_gap_sb)
      fail($sformatf("%0d GAP events for %0d subbands", n_evt_gap, n_gap_sb));
    if (outstanding != 0) fail($sformatf("%0d bursts still outstanding", outstanding));
    if (ar_wait.size() != 0) fail($sformatf("%0d reads never released", ar_wait.size()));
    $display("fetch: %0d jobs, %0d beats, %0d tokens, %0d GAP, %0d RACE, %0d RDERR, %0d dropped",
             n_jobs_done, n_beats, n_token, n_gap_sb, n_race_sb, n_rderr_sb, n_drop_jobs);
    $display("fetch: %0d tokens took the last credit", n_token_last_credit);
    $display("fetch: %0d bursts read, %0d not read, %0d region wraps, %0d outstanding at most",
             ar_count, n_zero_bursts, n_wrap, max_outstanding);
    $display("fetch: tails checked on %0d beats and %0d tokens; tail bursts: %0d across the wrap,",
             n_tail_checks, n_tail_tokens, n_tail_wrap);
    $display("fetch: %0d not read, %0d RACE, %0d RDERR; %0d tokens from the tail's rows alone",
             n_tail_gap, n_tail_race, n_tail_rderr, n_tail_gap_token);
    if (n_race_sb == 0 || n_gap_sb == 0 || n_rderr_sb == 0 || n_drop_jobs == 0 || n_wrap == 0)
      fail("a case was not reached: RACE, GAP, RDERR, GENERATION and ring wrap are all needed");
    if (n_tail_tokens == 0 || n_tail_wrap == 0 || n_tail_gap == 0 || n_tail_gap_token == 0 ||
        n_tail_race == 0 || n_tail_rderr == 0)
      fail(
          "a tail case was not reached: tokens, wrap, GAP, RACE and RDERR in tail rows are needed");
    if (errors == 0 && checks > 1000) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
