module tb_hvf_ingest;

  `include "hvf_params.vh"
  `include "hvf_defs.vh"

  // layouts of the two banks
  localparam int C0 = HVF_CH_MAX;
  localparam int S0 = HVF_SB_MAX;
  localparam int B0 = C0 / S0;
  localparam int C1 = (2 * B0 <= 1024) ? C0 : C0 / 2;
  localparam int S1 = S0 / 2;
  localparam int B1 = C1 / S1;

  localparam int AW = HVF_AXI_AW;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int QUIET_CYCLES = 300;
  localparam int ERROR_LIMIT = 40;
  localparam logic [AW-1:0] BASE0 = AW'(64'h10_0000_0000);
  localparam logic [AW-1:0] BASE1 = AW'(64'h20_0000_0000);
  localparam int DEPTH0 = 16;
  localparam int DEPTH1 = 24;
  localparam int BUMP_BUSY_LIMIT = 80;

  localparam byte ST_PENDING = 1;
  localparam byte ST_OK = 2;
  localparam byte ST_INVALID = 3;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // dut ports
  logic s_axis_spec_tvalid = 1'b0;
  logic s_axis_spec_tready;
  logic [31:0] s_axis_spec_tdata = '0;
  logic s_axis_spec_tlast = 1'b0;
  logic cfg_ingest_en = 1'b0;
  logic [AW-1:0] cfg_ring_base = '0;
  logic [AW-1:0] cfg_beam_stride = '0;
  logic [HVF_DEPTH_W-1:0] cfg_ring_depth = '0;
  logic cfg_active_bank = 1'b0;
  logic [2*HVF_BP_W-1:0] cfg_bank_param = '0;
  logic cfg_gen_bump = 1'b0;
  logic [1:0] m_axi_awid;
  logic [AW-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awvalid;
  logic m_axi_awready = 1'b0;
  logic [255:0] m_axi_wdata;
  logic [31:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready = 1'b0;
  logic [1:0] m_axi_bid = '0;
  logic [1:0] m_axi_bresp = '0;
  logic m_axi_bvalid = 1'b0;
  logic m_axi_bready;
  logic ing_bc_valid;
  logic [HVF_BEAM_W-1:0] ing_bc_beam;
  logic ing_bc_started;
  logic [31:0] ing_bc_issued;
  logic [31:0] ing_bc_committed;
  logic [31:0] ing_bc_oldest;
  logic [31:0] ing_bc_gen_start;
  logic [HVF_DEPTH_W-1:0] ing_bc_issued_slot;
  logic [HVF_GEN_W-1:0] ing_bc_gen;
  logic [HVF_RANGE_OP_W-1:0] ing_bc_range_op;
  logic [HVF_RANGE_W-1:0] ing_bc_range_idx;
  logic [31:0] ing_bc_range_first;
  logic [31:0] ing_bc_range_last;
  logic ing_bc_range_clear;
  logic ing_bump_busy;
  logic [HVF_EVT_W-1:0] ing_evt;

  hvf_ingest dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .port_rdy          (rst_n),
      .s_axis_spec_tvalid(s_axis_spec_tvalid),
      .s_axis_spec_tready(s_axis_spec_tready),
      .s_axis_spec_tdata (s_axis_spec_tdata),
      .s_axis_spec_tlast (s_axis_spec_tlast),
      .cfg_ingest_en     (cfg_ingest_en),
      .cfg_ring_base     (cfg_ring_base),
      .cfg_beam_stride   (cfg_beam_stride),
      .cfg_ring_depth    (cfg_ring_depth),
      .cfg_active_bank   (cfg_active_bank),
      .cfg_bank_param    (cfg_bank_param),
      .cfg_gen_bump      (cfg_gen_bump),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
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
      .ing_evt           (ing_evt)
  );

  int errors = 0;
  longint cycle = 0;

  task automatic fail(input string what);
    errors++;
    $error("[%0d] %s", cycle, what);
    if (errors >= ERROR_LIMIT) begin
      $display("TEST FAILED after %0d errors", errors);
      $finish;
    end
  endtask

  function automatic int sdiff(input int unsigned a, input int unsigned b);
    return int'(a - b);
  endfunction

  function automatic bit newer_or_same(input int unsigned a, input int unsigned b);
    return sdiff(a, b) >= 0;
  endfunction

  function automatic int unsigned seq_max(input int unsigned a, input int unsigned b);
    return newer_or_same(a, b) ? a : b;
  endfunction

  function automatic logic [31:0] hash32(input int serial, input int i);
    logic [31:0] x;
    x = 32'(serial) * 32'h9E37_79B1 ^ 32'(i) * 32'h85EB_CA77;
    x = x ^ (x >> 15);
    x = x * 32'hC2B2_AE3D;
    x = x ^ (x >> 13);
    return x;
  endfunction

  // ------------------------------------------------------------------
  // layout and configuration
  int lay_c = 0;
  int lay_s = 0;
  int lay_b = 0;
  int lay_depth = 0;
  logic [AW-1:0] lay_base = '0;
  logic [AW-1:0] lay_stride = '0;
  bit lay_valid = 1'b0;

  function automatic logic [HVF_BP_W-1:0] bank_bundle(input int c, input int s, input int b);
    logic [HVF_BP_W-1:0] bp;
    bp = '0;
    bp[HVF_BP_VALID_LSB] = 1'b1;
    bp[HVF_BP_CHANNELS_LSB+:HVF_CHCNT_W] = HVF_CHCNT_W'(c);
    bp[HVF_BP_SUBBANDS_LSB+:HVF_SBCNT_W] = HVF_SBCNT_W'(s);
    bp[HVF_BP_SBCH_LSB+:HVF_SBCH_W] = HVF_SBCH_W'(b);
    return bp;
  endfunction

  function automatic logic [AW-1:0] row_addr(input int beam, input int sb, input int slot,
                                             input logic [AW-1:0] base, input logic [AW-1:0] stride,
                                             input int depth, input int b);
    return base + AW'(beam) * stride + AW'(sb) * AW'(depth) * AW'(b) + AW'(slot) * AW'(b);
  endfunction

  // ------------------------------------------------------------------
  // reference model of the ring, per beam
  bit m_started[HVF_BEAMS];
  int unsigned m_exp[HVF_BEAMS];
  bit m_rpt_valid[HVF_BEAMS];
  int unsigned m_rpt[HVF_BEAMS];
  int m_gen[HVF_BEAMS];
  int unsigned m_gs[HVF_BEAMS];
  bit m_move_valid[HVF_BEAMS];
  int unsigned m_move[HVF_BEAMS];

  // row state by beam, generation and sequence
  byte m_status[longint];
  int m_serial[longint];
  int unsigned m_gs_hist[longint];
  int m_depth_hist[longint];

  function automatic longint row_key(input int beam, input int gen, input int unsigned seq);
    return (longint'(beam) << 48) | (longint'(gen & 255) << 32) | longint'(seq);
  endfunction

  function automatic longint gen_key(input int beam, input int gen);
    return (longint'(beam) << 8) | longint'(gen & 255);
  endfunction

  // rows written and bursts expected on the bus
  typedef struct {
    int beam;
    int unsigned seq;
    int gen;
    int serial;
    int bursts_left;
    bit err;
    bit done;
    bit first_aw_seen;
    int phase;
  } row_t;

  typedef struct {
    logic [AW-1:0] addr;
    int len;
    int row;
    int word0;
    bit first_of_row;
    bit aw_done;
    bit w_done;
    bit err;
    longint ready_at;
  } burst_t;

  row_t rows[$];
  burst_t bursts[$];
  int aw_ptr = 0;
  int w_ptr = 0;
  int w_beat = 0;
  int c_ptr = 0;
  int b_ptr = 0;
  longint last_ready = 0;

  // expected event counts
  int exp_evt[HVF_EVT_W];
  int dut_evt[HVF_EVT_W];

  // an invalid row counted just before a bump may reach the range table after it, under the old
  // generation, and then it is not recorded: the count may fall short by that many
  localparam int BUMP_RECORD_WINDOW = 16;
  int exp_short[HVF_EVT_W];
  longint inv_counted[$];

  // invalid rows of the current generation, each due in the broadcast from a given edge after its
  // event and at most RANGE_WAIT cycles later
  localparam int RANGE_WAIT = 64;

  typedef struct {
    int beam;
    int gen;
    int unsigned first;
    int unsigned last;
    longint at;
    int seen_from;
  } due_t;

  due_t range_due[$];
  int range_delay_max = 0;
  int ranges_timed = 0;

  // one burst whose data and response the memory holds back
  bit hold_next_row = 1'b0;
  int hold_burst = -1;
  int hold_cycles = 0;
  int hold_aw = 0;
  logic [255:0] held_mem[longint];

  // stall model of the row buffer: rows held while the data channel is stopped
  bit stall_w = 1'b0;
  int stall_held = 0;

  int phase = 0;
  int phase_nobuf[16];

  task automatic model_reset();
    for (int b = 0; b < HVF_BEAMS; b++) begin
      m_started[b] = 1'b0;
      m_exp[b] = 0;
      m_rpt_valid[b] = 1'b0;
      m_rpt[b] = 0;
      m_gen[b] = 0;
      m_gs[b] = 0;
      m_move_valid[b] = 1'b0;
      m_move[b] = 0;
    end
    m_status.delete();
    m_serial.delete();
    m_gs_hist.delete();
    m_depth_hist.delete();
    rows.delete();
    bursts.delete();
    hold_burst = -1;
    held_mem.delete();
    aw_ptr = 0;
    w_ptr = 0;
    w_beat = 0;
    c_ptr = 0;
    b_ptr = 0;
    last_ready = 0;
    for (int i = 0; i < HVF_EVT_W; i++) begin
      exp_evt[i] = 0;
      dut_evt[i] = 0;
      exp_short[i] = 0;
    end
    inv_counted.delete();
    range_due.delete();
    lay_valid  = 1'b0;
    stall_held = 0;
  endtask

  // generation bump: every beam takes a new generation starting at its expected row
  int bank_c[2] = '{C0, C1};
  int bank_s[2] = '{S0, S1};
  int bank_b[2] = '{B0, B1};

  task automatic model_bump();
    lay_valid = 1'b1;
    lay_c = bank_c[cfg_active_bank];
    lay_s = bank_s[cfg_active_bank];
    lay_b = bank_b[cfg_active_bank];
    lay_depth = int'(cfg_ring_depth);
    lay_base = cfg_ring_base;
    lay_stride = cfg_beam_stride;
    foreach (inv_counted[i]) begin
      if (cycle - inv_counted[i] <= BUMP_RECORD_WINDOW) exp_short[HVF_EVT_ROW_INVALID]++;
    end
    inv_counted.delete();
    for (int b = 0; b < HVF_BEAMS; b++) begin
      m_gen[b] = (m_gen[b] + 1) & 255;
      m_gs[b] = m_exp[b];
      m_move_valid[b] = 1'b0;
      m_gs_hist[gen_key(b, m_gen[b])] = m_gs[b];
      m_depth_hist[gen_key(b, m_gen[b])] = lay_depth;
    end
  endtask

  typedef struct {
    int beam_field;
    int ptype;
    int unsigned seq;
    int nsamp;
    int hdr_last;
    int idle;
    int serial;
  } pkt_t;

  // outcome of the packet being received, settled at its last beat
  typedef struct {
    bit valid;
    int beam;
    int gen;
    bit range_add;
    int unsigned range_first;
    int unsigned range_last;
    int event_beat;
    bit is_short;
    bit is_long;
  } pend_t;

  pend_t pend;
  int serial_next = 1;

  // sequence rules of one packet, applied at its sequence beat
  task automatic model_packet(input pkt_t p);
    int b;
    int unsigned s;
    int d;
    bit take;
    bit gap;
    bit buffered;
    int kind;
    int slot;
    int word;
    int row_idx;
    int unsigned first;
    pend.valid = 1'b0;
    if (p.hdr_last != 0 || !cfg_ingest_en || !lay_valid || p.ptype != 4'hA || p.beam_field >= 32)
    begin
      exp_evt[HVF_EVT_PKT_DISCARD]++;
      return;
    end
    b = p.beam_field;
    s = p.seq;
    take = 1'b0;
    gap = 1'b0;
    if (!m_started[b]) begin
      m_started[b] = 1'b1;
      m_exp[b] = s;
      m_gs[b] = s;
      m_move_valid[b] = 1'b0;
      m_gs_hist[gen_key(b, m_gen[b])] = s;
      m_depth_hist[gen_key(b, m_gen[b])] = lay_depth;
    end
    d = sdiff(s, m_exp[b]);
    first = s;
    if (d >= 0 && d < lay_depth) begin
      take  = 1'b1;
      gap   = d > 0;
      first = m_exp[b];
      for (int unsigned r = m_exp[b]; r != s; r++) begin
        m_status[row_key(b, m_gen[b], r)] = ST_INVALID;
      end
    end else if (m_rpt_valid[b] && s == m_rpt[b]) begin
      take = 1'b1;
      exp_evt[HVF_EVT_RESTART]++;
      m_gen[b] = (m_gen[b] + 1) & 255;
      m_gs[b] = s;
      m_move_valid[b] = 1'b0;
      m_gs_hist[gen_key(b, m_gen[b])] = s;
      m_depth_hist[gen_key(b, m_gen[b])] = lay_depth;
    end else begin
      exp_evt[HVF_EVT_PKT_BACKWARD]++;
      m_rpt[b] = s + 1;
      m_rpt_valid[b] = 1'b1;
      return;
    end
    m_rpt_valid[b] = 1'b0;
    m_exp[b] = s + 1;

    if (p.nsamp == lay_c / 4) kind = 0;
    else if (p.nsamp < lay_c / 4) kind = 1;
    else kind = 2;

    buffered = 1'b1;
    if (stall_w) begin
      buffered = stall_held < 4;
    end
    if (!buffered) begin
      exp_evt[HVF_EVT_PKT_NOBUF]++;
      phase_nobuf[phase]++;
      m_status[row_key(b, m_gen[b], s)] = ST_INVALID;
      exp_evt[HVF_EVT_ROW_INVALID]++;
      range_due.push_back('{beam: b, gen: m_gen[b], first: first, last: s, at: cycle,
                          seen_from: 7});
      return;
    end
    pend.valid = 1'b1;
    pend.beam = b;
    pend.gen = m_gen[b];
    pend.range_add = gap || kind != 0;
    pend.range_first = first;
    pend.range_last = kind != 0 ? s : s - 1;
    pend.event_beat = kind == 2 ? 1 + lay_c / 4 : 1 + p.nsamp;
    pend.is_short = kind == 1;
    pend.is_long = kind == 2;
    if (kind != 0) begin
      m_status[row_key(b, m_gen[b], s)] = ST_INVALID;
      return;
    end
    if (stall_w) stall_held++;

    // a good row: its bursts in subband order, split at 256-byte blocks
    m_status[row_key(b, m_gen[b], s)] = ST_PENDING;
    m_serial[row_key(b, m_gen[b], s)] = p.serial;
    slot = int'((s - m_gs[b]) % lay_depth);
    row_idx = rows.size();
    rows.push_back('{beam: b, seq: s, gen: m_gen[b], serial: p.serial, bursts_left: 0, err: 0,
                   done: 0, first_aw_seen: 0, phase: phase});
    word = 0;
    if (hold_next_row) begin
      hold_next_row = 1'b0;
      hold_burst = bursts.size();
      hold_aw = 0;
    end
    for (int j = 0; j < lay_s; j++) begin
      logic [AW-1:0] a;
      int left;
      a = row_addr(b, j, slot, lay_base, lay_stride, lay_depth, lay_b);
      left = lay_b / 32;
      while (left > 0) begin
        int n;
        n = 8 - int'(a[7:5]);
        if (n > left) n = left;
        bursts.push_back('{addr: a, len: n - 1, row: row_idx, word0: word,
                         first_of_row: rows[row_idx].bursts_left == 0, aw_done: 0, w_done: 0,
                         err: 0, ready_at: 0});
        rows[row_idx].bursts_left++;
        a = a + AW'(n * 32);
        word += n;
        left -= n;
      end
    end
  endtask

  task automatic model_packet_end();
    if (!pend.valid) return;
    pend.valid = 1'b0;
    if (pend.is_short) exp_evt[HVF_EVT_PKT_SHORT]++;
    if (pend.is_long) exp_evt[HVF_EVT_PKT_LONG]++;
    // a packet that ends after a bump of its beam belongs to an old generation
    if (pend.range_add && pend.gen == m_gen[pend.beam]) begin
      exp_evt[HVF_EVT_ROW_INVALID]++;
      inv_counted.push_back(cycle);
    end
  endtask

  // the event of a taken row: its tlast, or its C/4-th sample beat when it is long
  task automatic model_packet_event();
    if (pend.range_add && pend.gen == m_gen[pend.beam])
      range_due.push_back('{beam: pend.beam, gen: pend.gen, first: pend.range_first,
                          last: pend.range_last, at: cycle, seen_from: 6});
  endtask

  function automatic logic [255:0] row_word(input int serial, input int w);
    logic [255:0] x;
    for (int k = 0; k < 8; k++) x[k*32+:32] = hash32(serial, w * 8 + k);
    return x;
  endfunction

  // ------------------------------------------------------------------
  // packet driver
  pkt_t pkt_q[$];
  bit drv_busy = 1'b0;
  pkt_t drv_pkt;
  int drv_beat = 0;
  int drv_idle = 0;
  int drv_last = 0;

  function automatic int pkt_last_beat(input pkt_t p);
    if (p.hdr_last == 1) return 0;
    if (p.hdr_last == 2) return 1;
    return 1 + p.nsamp;
  endfunction

  function automatic logic [31:0] pkt_beat(input pkt_t p, input int i);
    logic [31:0] x;
    if (i == 0) begin
      x = hash32(p.serial, 100000);
      x[31:28] = 4'(p.ptype);
      x[5:0] = 6'(p.beam_field);
      return x;
    end
    if (i == 1) return p.seq;
    return hash32(p.serial, i - 2);
  endfunction

  // ------------------------------------------------------------------
  // axi slave
  int aw_pct = 100;
  int w_pct = 100;
  int lat_min = 1;
  int lat_max = 1;
  int err_pct = 0;
  logic [255:0] mem[longint];

  // ------------------------------------------------------------------
  // mirror of the broadcast
  bit v_started[HVF_BEAMS];
  int unsigned v_issued[HVF_BEAMS];
  int unsigned v_committed[HVF_BEAMS];
  int unsigned v_oldest[HVF_BEAMS];
  int unsigned v_gs[HVF_BEAMS];
  int v_islot[HVF_BEAMS];
  int v_gen[HVF_BEAMS];
  bit r_valid[HVF_INVALID_RANGES];
  int r_beam[HVF_INVALID_RANGES];
  int unsigned r_first[HVF_INVALID_RANGES];
  int unsigned r_last[HVF_INVALID_RANGES];
  int r_gen[HVF_INVALID_RANGES];
  longint r_stamp[HVF_INVALID_RANGES];
  longint last_act = 0;
  int bc_count = 0;
  int retire_moves = 0;

  task automatic mirror_reset();
    for (int b = 0; b < HVF_BEAMS; b++) begin
      v_started[b] = 1'b0;
      v_issued[b] = 0;
      v_committed[b] = 0;
      v_oldest[b] = 0;
      v_gs[b] = 0;
      v_islot[b] = 0;
      v_gen[b] = 0;
    end
    for (int e = 0; e < HVF_INVALID_RANGES; e++) r_valid[e] = 1'b0;
  endtask

  function automatic bit covered(input int b, input int gen, input int unsigned r);
    for (int e = 0; e < HVF_INVALID_RANGES; e++) begin
      if (r_valid[e] && r_beam[e] == b && r_gen[e] == gen && newer_or_same(
              r, r_first[e]
          ) && newer_or_same(
              r_last[e], r
          )) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // a row that committed passes must be written or recorded invalid
  task automatic check_passed(input int b, input int gen, input int unsigned r,
                              input int unsigned oldest);
    longint k;
    k = row_key(b, gen, r);
    if (!m_status.exists(k) || m_status[k] == ST_PENDING) begin
      fail($sformatf("beam %0d gen %0d: committed passes row %0d, which is not done", b, gen, r));
    end else if (m_status[k] == ST_INVALID && !covered(b, gen, r) && newer_or_same(r, oldest)) begin
      fail($sformatf("beam %0d gen %0d: invalid row %0d committed without a range", b, gen, r));
    end
  endtask

  function automatic bit live_entry(input int e);
    int b;
    b = r_beam[e];
    return r_valid[e] && r_gen[e] == v_gen[b] && newer_or_same(r_last[e], v_oldest[b]);
  endfunction

  task automatic mirror_event();
    int b;
    int gen;
    int depth;
    bit same;
    int unsigned lap;
    int op;
    int e;
    int used;
    b   = int'(ing_bc_beam);
    gen = int'(ing_bc_gen);
    op  = int'(ing_bc_range_op);
    e   = int'(ing_bc_range_idx);
    bc_count++;
    last_act = cycle;
    depth = m_depth_hist.exists(gen_key(b, gen)) ? m_depth_hist[gen_key(b, gen)] : lay_depth;
    same = v_started[b] && v_gen[b] == gen;

    if (!ing_bc_started) begin
      if (op != HVF_RANGE_NONE) fail($sformatf("range operation on beam %0d not started", b));
      v_started[b] = 1'b0;
      v_gen[b] = gen;
      return;
    end

    // shape of the state
    if (!newer_or_same(ing_bc_issued, ing_bc_committed))
      fail($sformatf("beam %0d committed %0d past issued %0d", b, ing_bc_committed, ing_bc_issued));
    if (!newer_or_same(
            ing_bc_committed, ing_bc_gen_start
        ) || !newer_or_same(
            ing_bc_oldest, ing_bc_gen_start
        ))
      fail($sformatf("beam %0d pointer before gen_start %0d", b, ing_bc_gen_start));
    lap = ing_bc_issued - depth;
    if (!newer_or_same(ing_bc_oldest, lap))
      fail($sformatf("beam %0d oldest %0d older than issued - depth", b, ing_bc_oldest));
    if (int'(ing_bc_issued_slot) != int'((ing_bc_issued - ing_bc_gen_start) % depth))
      fail($sformatf(
           "beam %0d issued slot %0d for issued %0d gen_start %0d depth %0d",
           b,
           ing_bc_issued_slot,
           ing_bc_issued,
           ing_bc_gen_start,
           depth
           ));
    if (m_gs_hist.exists(gen_key(b, gen)) && m_gs_hist[gen_key(b, gen)] != ing_bc_gen_start)
      fail($sformatf(
           "beam %0d gen %0d gen_start %0d, model %0d",
           b,
           gen,
           ing_bc_gen_start,
           m_gs_hist[gen_key(
               b, gen
           )]
           ));

    // range operation
    if (op == HVF_RANGE_ADD) begin
      if (r_valid[e]) fail($sformatf("range add to busy entry %0d", e));
      for (int unsigned r = ing_bc_range_first; r != ing_bc_range_last + 1; r++) begin
        longint k;
        k = row_key(b, gen, r);
        if (!m_status.exists(k) || m_status[k] != ST_INVALID)
          fail($sformatf(
               "beam %0d gen %0d: range %0d..%0d holds row %0d that is not invalid",
               b,
               gen,
               ing_bc_range_first,
               ing_bc_range_last,
               r
               ));
        if (sdiff(r, ing_bc_range_first) > 70000) break;
      end
      r_valid[e] = 1'b1;
      r_beam[e]  = b;
      r_first[e] = ing_bc_range_first;
      r_last[e]  = ing_bc_range_last;
      r_gen[e]   = gen;
      r_stamp[e] = cycle;
    end else if (op == HVF_RANGE_RETIRE) begin
      if (!r_valid[e]) begin
        fail($sformatf("retire of free entry %0d", e));
      end else if (same && ing_bc_oldest != v_oldest[b]) begin
        // a retirement that moves oldest valid: the table was full and this was its oldest live entry
        used = 0;
        for (int i = 0; i < HVF_INVALID_RANGES; i++) used += r_valid[i];
        if (used != HVF_INVALID_RANGES)
          fail($sformatf("oldest moved by a retire with %0d entries", used));
        if (r_beam[e] != b || r_gen[e] != gen || ing_bc_oldest != r_last[e] + 1)
          fail($sformatf("retire of entry %0d moved beam %0d oldest to %0d", e, b, ing_bc_oldest));
        for (int i = 0; i < HVF_INVALID_RANGES; i++) begin
          if (i != e && live_entry(i) && r_stamp[i] < r_stamp[e])
            fail($sformatf("retired entry %0d while older live entry %0d remains", e, i));
        end
        retire_moves++;
        m_move_valid[b] = 1'b1;
        m_move[b] = ing_bc_oldest;
      end
      r_valid[e] = 1'b0;
    end

    // movement of the pointers
    if (same) begin
      if (!newer_or_same(
              ing_bc_issued, v_issued[b]
          ) || !newer_or_same(
              ing_bc_committed, v_committed[b]
          ) || !newer_or_same(
              ing_bc_oldest, v_oldest[b]
          ))
        fail($sformatf("beam %0d pointer went back", b));
      if (op != HVF_RANGE_RETIRE && ing_bc_oldest != v_oldest[b] && ing_bc_oldest != lap)
        fail($sformatf("beam %0d oldest moved to %0d without cause", b, ing_bc_oldest));
      for (int unsigned r = v_committed[b]; r != ing_bc_committed; r++) begin
        check_passed(b, gen, r, ing_bc_oldest);
        if (sdiff(r, v_committed[b]) > 70000) break;
      end
    end else begin
      if (ing_bc_oldest != ing_bc_gen_start)
        fail($sformatf(
             "beam %0d new generation with oldest %0d gen_start %0d",
             b,
             ing_bc_oldest,
             ing_bc_gen_start
             ));
      for (int unsigned r = ing_bc_gen_start; r != ing_bc_committed; r++) begin
        check_passed(b, gen, r, ing_bc_oldest);
        if (sdiff(r, ing_bc_gen_start) > 70000) break;
      end
    end

    v_started[b] = 1'b1;
    v_issued[b] = ing_bc_issued;
    v_committed[b] = ing_bc_committed;
    v_oldest[b] = ing_bc_oldest;
    v_gs[b] = ing_bc_gen_start;
    v_islot[b] = int'(ing_bc_issued_slot);
    v_gen[b] = gen;
  endtask

  // every entry goes at once, and none may belong to its beam's current generation
  task automatic mirror_clear();
    if (ing_bc_range_op != HVF_RANGE_NONE) fail("range clear with a range operation");
    for (int e = 0; e < HVF_INVALID_RANGES; e++) begin
      if (r_valid[e] && v_started[r_beam[e]] && r_gen[e] == v_gen[r_beam[e]])
        fail($sformatf("range clear drops entry %0d of beam %0d, current generation", e, r_beam[e]));
      r_valid[e] = 1'b0;
    end
  endtask

  // a range in the broadcast is seen by the rest of the block from this edge on
  task automatic range_seen();
    for (int i = range_due.size() - 1; i >= 0; i--) begin
      if (range_due[i].beam == int'(ing_bc_beam) && range_due[i].gen == int'(ing_bc_gen) &&
          newer_or_same(
              range_due[i].first, ing_bc_range_first
          ) && newer_or_same(
              ing_bc_range_last, range_due[i].last
          )) begin
        int delay;
        delay = int'(cycle - range_due[i].at);
        if (delay < range_due[i].seen_from || delay > range_due[i].seen_from + RANGE_WAIT)
          fail($sformatf(
               "beam %0d range %0d..%0d seen %0d edges after its event, expected %0d to %0d",
               range_due[i].beam,
               range_due[i].first,
               range_due[i].last,
               delay,
               range_due[i].seen_from,
               range_due[i].seen_from + RANGE_WAIT
               ));
        if (delay > range_delay_max) range_delay_max = delay;
        ranges_timed++;
        range_due.delete(i);
      end
    end
  endtask

  // a row whose beam has left its generation needs no range
  task automatic range_deadlines();
    for (int i = range_due.size() - 1; i >= 0; i--) begin
      if (range_due[i].gen != m_gen[range_due[i].beam]) begin
        range_due.delete(i);
      end else if (cycle - range_due[i].at > range_due[i].seen_from + RANGE_WAIT) begin
        fail($sformatf(
             "beam %0d range %0d..%0d not seen %0d edges after its event",
             range_due[i].beam,
             range_due[i].first,
             range_due[i].last,
             range_due[i].seen_from + RANGE_WAIT
             ));
        range_due.delete(i);
      end
    end
  endtask

  // ------------------------------------------------------------------
  // one clock of the testbench: monitor, then drive
  bit in_reset = 1'b1;
  longint bump_at = -1;

  task automatic row_response(input int bi, input bit err);
    int ri;
    longint k;
    ri = bursts[bi].row;
    if (err) exp_evt[HVF_EVT_WR_ERROR]++;
    rows[ri].err |= err;
    rows[ri].bursts_left--;
    if (rows[ri].bursts_left == 0) begin
      rows[ri].done = 1'b1;
      k = row_key(rows[ri].beam, rows[ri].gen, rows[ri].seq);
      m_status[k] = rows[ri].err ? ST_INVALID : ST_OK;
      if (!rows[ri].err) begin
        exp_evt[HVF_EVT_ROW_OK]++;
      end else if (rows[ri].gen == m_gen[rows[ri].beam]) begin
        exp_evt[HVF_EVT_ROW_INVALID]++;
        range_due.push_back('{beam: rows[ri].beam, gen: rows[ri].gen, first: rows[ri].seq,
                            last: rows[ri].seq, at: cycle, seen_from: 4});
      end
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    if (!in_reset) begin
      // events
      for (int i = 0; i < HVF_EVT_W; i++) dut_evt[i] += ing_evt[i];

      // write address
      if (m_axi_awvalid && m_axi_awready) begin
        if (aw_ptr >= bursts.size()) begin
          fail($sformatf("unexpected burst at %h", m_axi_awaddr));
        end else begin
          if (m_axi_awaddr !== bursts[aw_ptr].addr || int'(m_axi_awlen) != bursts[aw_ptr].len)
            fail($sformatf(
                 "burst %0d at %h length %0d, expected %h length %0d",
                 aw_ptr,
                 m_axi_awaddr,
                 m_axi_awlen,
                 bursts[aw_ptr].addr,
                 bursts[aw_ptr].len
                 ));
          if (bursts[aw_ptr].first_of_row) begin
            int ri;
            ri = bursts[aw_ptr].row;
            if (rows[ri].gen == v_gen[rows[ri].beam] && !(v_started[rows[ri].beam] && sdiff(
                    v_issued[rows[ri].beam], rows[ri].seq
                ) > 0))
              fail(
                  $sformatf(
                  "row %0d of beam %0d written before issued passed it", rows[ri].seq, rows[ri].beam
                  ));
            // a row of the current generation waits until committed passes row - depth
            if (rows[ri].gen == v_gen[rows[ri].beam] && v_started[rows[ri].beam] && !ing_bump_busy)
            begin
              int depth;
              depth = m_depth_hist.exists(gen_key(rows[ri].beam, rows[ri].gen)) ?
                  m_depth_hist[gen_key(rows[ri].beam, rows[ri].gen)] : lay_depth;
              if (sdiff(rows[ri].seq, v_committed[rows[ri].beam]) >= depth)
                fail($sformatf(
                     "row %0d of beam %0d written with committed %0d and depth %0d",
                     rows[ri].seq,
                     rows[ri].beam,
                     v_committed[rows[ri].beam],
                     depth
                     ));
            end
          end
          // two writes to one place are never outstanding together
          for (int i = b_ptr; i < aw_ptr; i++) begin
            if (m_axi_awaddr < bursts[i].addr + AW'(32 * (bursts[i].len + 1)) &&
                bursts[i].addr < m_axi_awaddr + AW'(32 * (int'(m_axi_awlen) + 1)))
              fail($sformatf(
                   "burst %0d at %h while burst %0d there has no response", aw_ptr, m_axi_awaddr, i
                   ));
          end
          if (hold_burst >= 0 && b_ptr <= hold_burst && aw_ptr > hold_burst) hold_aw++;
          bursts[aw_ptr].aw_done = 1'b1;
          aw_ptr++;
        end
      end

      // write data
      if (m_axi_wvalid && m_axi_wready) begin
        if (w_ptr >= bursts.size()) begin
          fail("unexpected write beat");
        end else begin
          logic [255:0] want;
          want = row_word(rows[bursts[w_ptr].row].serial, bursts[w_ptr].word0 + w_beat);
          if (m_axi_wdata !== want)
            fail($sformatf("burst %0d beat %0d data mismatch", w_ptr, w_beat));
          if (m_axi_wlast !== (w_beat == bursts[w_ptr].len))
            fail($sformatf("burst %0d beat %0d wlast %b", w_ptr, w_beat, m_axi_wlast));
          if (w_ptr == hold_burst) held_mem[longint'(bursts[w_ptr].addr)+32*w_beat] = m_axi_wdata;
          else mem[longint'(bursts[w_ptr].addr)+32*w_beat] = m_axi_wdata;
          if (w_beat == bursts[w_ptr].len) begin
            bursts[w_ptr].w_done = 1'b1;
            w_ptr++;
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end

      // responses, in order, after the memory latency
      if (m_axi_bvalid && m_axi_bready) begin
        last_act = cycle;
        // the held burst lands with its response
        if (b_ptr == hold_burst) begin
          foreach (held_mem[a]) mem[a] = held_mem[a];
          held_mem.delete();
        end
        row_response(b_ptr, m_axi_bresp != 2'b00);
        b_ptr++;
      end
      while (c_ptr < bursts.size() && bursts[c_ptr].aw_done && bursts[c_ptr].w_done) begin
        longint t;
        t = cycle + longint'($urandom_range(lat_max, lat_min));
        if (c_ptr == hold_burst) t += longint'(hold_cycles);
        if (t <= last_ready) t = last_ready + 1;
        bursts[c_ptr].ready_at = t;
        bursts[c_ptr].err = $urandom_range(99, 0) < err_pct;
        last_ready = t;
        c_ptr++;
      end

      // broadcast
      if (ing_bc_valid) begin
        if (ing_bc_range_op == HVF_RANGE_ADD) range_seen();
        mirror_event();
        if (ing_bc_range_clear) mirror_clear();
      end
      range_deadlines();

      // stream
      if (!s_axis_spec_tready) fail("s_axis_spec_tready low outside reset");
      if (s_axis_spec_tvalid) begin
        last_act = cycle;
        if (drv_beat == 1 || (drv_beat == 0 && drv_pkt.hdr_last == 1)) model_packet(drv_pkt);
        if (pend.valid && drv_beat == pend.event_beat) model_packet_event();
        if (drv_beat == drv_last) begin
          model_packet_end();
          drv_busy = 1'b0;
        end
        drv_beat++;
      end
    end

    // drive
    if (!in_reset) begin
      if (!drv_busy && pkt_q.size() > 0) begin
        drv_pkt  = pkt_q.pop_front();
        drv_busy = 1'b1;
        drv_beat = 0;
        drv_idle = drv_pkt.idle;
        drv_last = pkt_last_beat(drv_pkt);
      end
      if (drv_busy && drv_idle > 0) begin
        drv_idle--;
        s_axis_spec_tvalid <= 1'b0;
      end else if (drv_busy) begin
        s_axis_spec_tvalid <= 1'b1;
        s_axis_spec_tdata  <= pkt_beat(drv_pkt, drv_beat);
        s_axis_spec_tlast  <= drv_beat == drv_last;
      end else begin
        s_axis_spec_tvalid <= 1'b0;
      end
      m_axi_awready <= $urandom_range(99, 0) < aw_pct;
      m_axi_wready  <= !stall_w && $urandom_range(99, 0) < w_pct;
      if (!(m_axi_bvalid && !m_axi_bready)) begin
        if (b_ptr < c_ptr && bursts[b_ptr].ready_at <= cycle) begin
          m_axi_bvalid <= 1'b1;
          m_axi_bresp  <= bursts[b_ptr].err ? 2'b10 : 2'b00;
        end else begin
          m_axi_bvalid <= 1'b0;
        end
      end
    end
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog: test did not finish");
      $finish;
    end
  end

  // ------------------------------------------------------------------
  // stimulus helpers
  int unsigned next_seq[HVF_BEAMS];

  task automatic clocks(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic configure(input int bank, input int depth, input logic [AW-1:0] base);
    int c;
    c = bank == 0 ? C0 : C1;
    cfg_bank_param[0+:HVF_BP_W] <= bank_bundle(bank_c[0], bank_s[0], bank_b[0]);
    cfg_bank_param[HVF_BP_W+:HVF_BP_W] <= bank_bundle(bank_c[1], bank_s[1], bank_b[1]);
    cfg_active_bank <= bank[0];
    cfg_ring_depth <= HVF_DEPTH_W'(depth);
    cfg_ring_base <= base;
    cfg_beam_stride <= AW'(depth * C0 + 512);
    @(posedge clk);
  endtask

  task automatic bump();
    int n;
    cfg_gen_bump <= 1'b1;
    model_bump();
    bump_at = cycle;
    @(posedge clk);
    cfg_gen_bump <= 1'b0;
    n = 0;
    while (!ing_bump_busy && n < 8) begin
      @(posedge clk);
      n++;
    end
    if (!ing_bump_busy) fail("ing_bump_busy did not rise after a bump");
    n = 0;
    while (ing_bump_busy && n < 200) begin
      @(posedge clk);
      n++;
    end
    if (ing_bump_busy) fail("ing_bump_busy held for 200 cycles");
  endtask

  // bump as a sequence beat is taken, so the packet before it is decided in the bump cycle
  task automatic bump_at_sequence();
    do @(negedge clk); while (!(drv_busy && drv_beat == 1));
    bump();
  endtask

  task automatic next_phase();
    phase++;
    phase_nobuf[phase] = 0;
  endtask

  task automatic set_memory(input int aw_ready, input int w_ready, input int latency_min,
                            input int latency_max);
    aw_pct  = aw_ready;
    w_pct   = w_ready;
    lat_min = latency_min;
    lat_max = latency_max;
  endtask

  // bank 1 with one beat per subband
  task automatic small_bank();
    bank_c[1] = 128;
    bank_s[1] = 4;
    bank_b[1] = 32;
  endtask

  // new ring geometry, taken up when ingest is enabled again
  task automatic new_ring(input int bank, input int depth, input logic [AW-1:0] base);
    cfg_ingest_en <= 1'b0;
    configure(bank, depth, base);
    cfg_ingest_en <= 1'b1;
    bump();
  endtask

  function automatic pkt_t make_pkt(input int beam, input int unsigned seq, input int nsamp);
    pkt_t p;
    p.beam_field = beam;
    p.ptype = 4'hA;
    p.seq = seq;
    p.nsamp = nsamp;
    p.hdr_last = 0;
    p.idle = 0;
    p.serial = serial_next++;
    return p;
  endfunction

  task automatic send(input pkt_t p);
    pkt_q.push_back(p);
  endtask

  task automatic send_next(input int beam, input int nsamp);
    send(make_pkt(beam, next_seq[beam], nsamp));
    next_seq[beam]++;
  endtask

  task automatic wait_drained();
    int n;
    n = 0;
    while ((pkt_q.size() > 0 || drv_busy) && n < WATCHDOG_CYCLES) begin
      @(posedge clk);
      n++;
    end
  endtask

  // quiet: stream idle, every burst answered, no broadcast for a while
  task automatic wait_quiet();
    wait_drained();
    while (b_ptr < bursts.size() || m_axi_bvalid || ing_bump_busy || cycle - last_act < QUIET_CYCLES)
      @(posedge clk);
  endtask

  task automatic check_quiet(input string tag);
    int lost;
    for (int i = 0; i < HVF_EVT_W; i++) begin
      if (dut_evt[i] > exp_evt[i] || dut_evt[i] < exp_evt[i] - exp_short[i])
        fail($sformatf("%s: event %0d counted %0d times, model %0d", tag, i, dut_evt[i], exp_evt[i]
             ));
    end
    for (int b = 0; b < HVF_BEAMS; b++) begin
      int unsigned want_oldest;
      if (!m_started[b]) begin
        if (v_started[b]) fail($sformatf("%s: beam %0d started in the broadcast only", tag, b));
        continue;
      end
      if (!v_started[b] || v_gen[b] != m_gen[b] || v_gs[b] != m_gs[b] || v_issued[b] != m_exp[b] ||
          v_committed[b] != m_exp[b]) begin
        fail($sformatf(
             "%s: beam %0d broadcast gen %0d start %0d issued %0d committed %0d, model gen %0d start %0d expected %0d",
             tag,
             b,
             v_gen[b],
             v_gs[b],
             v_issued[b],
             v_committed[b],
             m_gen[b],
             m_gs[b],
             m_exp[b]
             ));
        continue;
      end
      want_oldest = seq_max(m_gs[b], m_exp[b] - lay_depth);
      if (m_move_valid[b]) want_oldest = seq_max(want_oldest, m_move[b]);
      if (v_oldest[b] != want_oldest)
        fail($sformatf("%s: beam %0d oldest %0d, model %0d", tag, b, v_oldest[b], want_oldest));
      // ranges and ring contents of every readable row
      for (int unsigned r = v_oldest[b]; r != v_committed[b]; r++) begin
        longint k;
        bit inv;
        k   = row_key(b, m_gen[b], r);
        inv = !m_status.exists(k) || m_status[k] != ST_OK;
        if (inv != covered(b, m_gen[b], r))
          fail($sformatf(
               "%s: beam %0d row %0d invalid %b but range cover %b",
               tag,
               b,
               r,
               inv,
               covered(
                   b, m_gen[b], r
               )
               ));
        if (!inv) begin
          int slot;
          int w;
          slot = int'((r - m_gs[b]) % lay_depth);
          w = 0;
          for (int j = 0; j < lay_s; j++) begin
            for (int g = 0; g < lay_b / 32; g++) begin
              longint a;
              a = longint'(row_addr(b, j, slot, lay_base, lay_stride, lay_depth, lay_b)) + 32 * g;
              if (!mem.exists(a) || mem[a] !== row_word(m_serial[k], w))
                fail($sformatf(
                     "%s: beam %0d row %0d subband %0d word %0d wrong in memory", tag, b, r, j, g));
              w++;
            end
          end
        end
      end
    end
    for (int e = 0; e < HVF_INVALID_RANGES; e++) begin
      if (r_valid[e] && !live_entry(e))
        fail($sformatf("%s: entry %0d of beam %0d is dead but still held", tag, e, r_beam[e]));
    end
    lost = phase_nobuf[phase];
    foreach (rows[i]) if (rows[i].phase == phase && (!rows[i].done || rows[i].err)) lost++;
    $display("%s: %0d broadcast events, %0d retirements moved oldest, %0d rows lost, %0d errors",
             tag, bc_count, retire_moves, lost, errors);
  endtask

  // rows lost at full rate on random beams
  task automatic full_rate(input int packets, input string tag);
    int lost;
    int b;
    next_phase();
    set_memory(100, 100, 200, 200);
    err_pct = 0;
    for (int i = 0; i < packets; i++) begin
      b = $urandom_range(HVF_BEAMS - 1, 0);
      send_next(b, lay_c / 4);
    end
    wait_quiet();
    check_quiet(tag);
    lost = phase_nobuf[phase];
    foreach (rows[i]) if (rows[i].phase == phase && (!rows[i].done || rows[i].err)) lost++;
    $display("FIGURE ingest_lost_rows %0d", lost);
    if (lost != 0) fail($sformatf("%s: %0d rows lost at full rate", tag, lost));
  endtask

  // sequence rules on a few beams with short, long, gapped and out-of-window packets
  task automatic sequence_mix(input int packets, input int beams, input string tag);
    int b;
    int kind;
    int unsigned s;
    pkt_t p;
    next_phase();
    set_memory(60, 70, 1, 200);
    err_pct = 0;
    for (int i = 0; i < packets; i++) begin
      b = $urandom_range(beams - 1, 0);
      kind = $urandom_range(99, 0);
      s = next_seq[b];
      if (kind < 25) begin
        p = make_pkt(b, s, lay_c / 4);
        next_seq[b]++;
      end else if (kind < 50) begin
        p = make_pkt(b, s, $urandom_range(lay_c / 4 - 1, 1));
        next_seq[b]++;
      end else if (kind < 58) begin
        p = make_pkt(b, s, lay_c / 4 + $urandom_range(12, 1));
        next_seq[b]++;
      end else if (kind < 72) begin
        // gap inside the window
        s = s + $urandom_range(lay_depth - 1, 1);
        p = make_pkt(b, s, $urandom_range(1, 0) ? lay_c / 4 : 3);
        next_seq[b] = s + 1;
      end else if (kind < 78) begin
        // one corrupt sequence number
        p = make_pkt(b, s + 32'h4000_0000 + $urandom_range(1000, 0), 2);
      end else if (kind < 84) begin
        // a counter restart, confirmed by the next packet of the beam
        s = $urandom_range(1, 0) ? s - $urandom_range(200, 1) : s + 5000 + $urandom_range(1000, 0);
        p = make_pkt(b, s, 4);
        next_seq[b] = s + 1;
      end else if (kind < 88) begin
        // a backward step that is not confirmed
        p = make_pkt(b, s - $urandom_range(lay_depth, 1), 4);
      end else if (kind < 92) begin
        // jump of exactly the depth
        s = s + lay_depth;
        p = make_pkt(b, s, 5);
      end else begin
        p = make_pkt(b, s, $urandom_range(6, 1));
        next_seq[b]++;
      end
      p.idle = ($urandom_range(9, 0) == 0) ? $urandom_range(20, 1) : 0;
      send(p);
    end
    wait_quiet();
    check_quiet(tag);
  endtask

  task automatic write_errors(input int packets, input int beams, input string tag);
    int b;
    next_phase();
    set_memory(80, 80, 1, 60);
    err_pct = 8;
    for (int i = 0; i < packets; i++) begin
      b = $urandom_range(beams - 1, 0);
      send_next(b, lay_c / 4);
    end
    wait_quiet();
    err_pct = 0;
    check_quiet(tag);
  endtask

  // the data channel stops: four rows fill the buffer, later packets find no room
  task automatic buffer_full(input string tag);
    int b;
    next_phase();
    wait_quiet();
    set_memory(100, 100, 5, 5);
    stall_w = 1'b1;
    stall_held = 0;
    for (int i = 0; i < 9; i++) begin
      b = i % 3;
      send_next(b, (i == 5) ? 7 : lay_c / 4);
    end
    wait_drained();
    clocks(50);
    stall_w = 1'b0;
    wait_quiet();
    check_quiet(tag);
    if (phase_nobuf[phase] == 0) fail($sformatf("%s: no packet was refused", tag));
  endtask

  // the place of a row whose last W beat has gone is taken while the other three stay held
  task automatic buffer_reuse(input string tag);
    int b;
    int first_row;
    int last_burst;
    pkt_t p;
    next_phase();
    wait_quiet();
    set_memory(100, 100, 5, 5);
    stall_w = 1'b1;
    stall_held = 0;
    first_row = rows.size();
    for (int i = 0; i < 4; i++) begin
      b = 8 + i;
      send_next(b, lay_c / 4);
    end
    wait_drained();
    clocks(50);

    // let the first row out, and stop the data channel again behind it
    last_burst = -1;
    foreach (bursts[i]) if (bursts[i].row == first_row) last_burst = i;
    if (last_burst < 0) fail($sformatf("%s: first row has no bursts", tag));
    stall_w = 1'b0;
    while (last_burst >= 0 && !bursts[last_burst].w_done) @(posedge clk);
    stall_w = 1'b1;
    stall_held--;
    clocks(8);

    // one packet takes the freed place, the next finds none
    for (int i = 0; i < 2; i++) begin
      b = 12 + i;
      send_next(b, lay_c / 4);
    end
    wait_drained();
    clocks(50);
    stall_w = 1'b0;
    wait_quiet();
    check_quiet(tag);
    if (phase_nobuf[phase] != 1)
      fail($sformatf("%s: %0d packets refused, expected 1", tag, phase_nobuf[phase]));
  endtask

  task automatic discards(input string tag);
    pkt_t p;
    next_phase();
    p = make_pkt(3, next_seq[3], 8);
    p.ptype = 4'h5;
    send(p);
    p = make_pkt(40, 7, lay_c / 4);
    send(p);
    p = make_pkt(3, next_seq[3], 8);
    p.hdr_last = 1;
    send(p);
    p = make_pkt(3, next_seq[3], 8);
    p.hdr_last = 2;
    send(p);
    send_next(3, lay_c / 4);
    wait_drained();
    clocks(20);
    cfg_ingest_en <= 1'b0;
    clocks(2);
    send(make_pkt(3, next_seq[3], lay_c / 4));
    wait_drained();
    clocks(2);
    cfg_ingest_en <= 1'b1;
    clocks(2);
    send_next(3, lay_c / 4);
    wait_quiet();
    check_quiet(tag);
  endtask

  // bumps: one in the middle of a packet with a new subband layout, one for new geometry
  task automatic bumps(input string tag);
    int b;
    next_phase();
    set_memory(100, 100, 20, 80);
    for (int i = 0; i < 6; i++) begin
      b = i % 4;
      send_next(b, lay_c / 4);
    end
    wait_drained();
    send_next(1, lay_c / 4);
    while (!(drv_busy && drv_beat > 24)) @(posedge clk);
    cfg_active_bank <= 1'b1;
    @(posedge clk);
    bump();
    wait_drained();
    for (int i = 0; i < 12; i++) begin
      b = i % 5;
      send_next(b, lay_c / 4 + ((i == 7) ? 1 : 0));
    end
    wait_quiet();
    check_quiet({tag, " layout"});
    new_ring(1, DEPTH1, BASE1);
    for (int i = 0; i < 30; i++) begin
      b = i % 3;
      send_next(b, ((i % 4) == 1) ? 9 : lay_c / 4);
    end
    wait_quiet();
    check_quiet({tag, " geometry"});
  endtask

  // a small layout whose subband pieces cross 256-byte blocks
  task automatic odd_layout(input string tag);
    int b;
    next_phase();
    set_memory(70, 70, 1, 100);
    wait_quiet();
    bank_c[1] = 576;
    bank_s[1] = 6;
    bank_b[1] = 96;
    cfg_bank_param[HVF_BP_W+:HVF_BP_W] <= bank_bundle(bank_c[1], bank_s[1], bank_b[1]);
    cfg_active_bank <= 1'b1;
    @(posedge clk);
    bump();
    for (int i = 0; i < 60; i++) begin
      b = $urandom_range(3, 0);
      send_next(b, ($urandom_range(4, 0) == 0) ? 20 : lay_c / 4);
    end
    wait_quiet();
    check_quiet(tag);
  endtask

  // reset in the middle of traffic, with a beat offered in the first cycle after it
  task automatic mid_reset(input string tag);
    int b;
    next_phase();
    lat_min = 200;
    lat_max = 200;
    for (int i = 0; i < 8; i++) begin
      b = $urandom_range(HVF_BEAMS - 1, 0);
      send_next(b, lay_c / 4);
    end
    while (!(rows.size() >= 3 && drv_busy && drv_beat > 40)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    in_reset = 1'b1;
    s_axis_spec_tvalid <= 1'b0;
    m_axi_bvalid <= 1'b0;
    m_axi_awready <= 1'b0;
    m_axi_wready <= 1'b0;
    pkt_q.delete();
    drv_busy = 1'b0;
    model_reset();
    mirror_reset();
    mem.delete();
    cfg_ingest_en <= 1'b0;
    clocks(3);
    if (s_axis_spec_tready !== 1'b0 || m_axi_bready !== 1'b0) fail("ports not idle in reset");
    // release and offer a packet header in the first cycle out of reset
    @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    drv_pkt = make_pkt(2, 77, 4);
    drv_busy = 1'b1;
    drv_beat = 0;
    drv_idle = 0;
    drv_last = pkt_last_beat(drv_pkt);
    s_axis_spec_tvalid = 1'b1;
    s_axis_spec_tdata = pkt_beat(drv_pkt, 0);
    s_axis_spec_tlast = 1'b0;
    wait_drained();
    clocks(10);
    if (dut_evt[HVF_EVT_PKT_DISCARD] != 1) fail("packet after reset not seen");
    cfg_ingest_en <= 1'b1;
    configure(0, DEPTH0, BASE0);
    bump();
    for (int k = 0; k < HVF_BEAMS; k++) next_seq[k] = 32'hFFFF_FFF0 + k;
    for (int i = 0; i < 10; i++) begin
      b = i % 4;
      send_next(b, lay_c / 4);
    end
    wait_quiet();
    check_quiet(tag);
  endtask

  // minimum depth and one-beat subbands: one held response keeps the row a depth later waiting
  task automatic held_response(input string tag);
    int b;
    int first;
    int want;
    next_phase();
    wait_quiet();
    set_memory(100, 100, 20, 40);
    small_bank();
    new_ring(1, 8, BASE1);
    b = 5;
    first = next_seq[b];
    hold_cycles = 1500;
    hold_next_row = 1'b1;
    // the buffer holds the rows from a depth later on while they wait
    for (int i = 0; i < lay_depth + 3; i++) begin
      send_next(b, lay_c / 4);
    end
    wait_quiet();
    hold_cycles = 0;
    check_quiet(tag);
    // the rest of the held row and the rows up to a depth later are written meanwhile
    if (hold_burst < 0) fail($sformatf("%s: no burst was held", tag));
    want = 0;
    for (int i = hold_burst + 1; i < bursts.size(); i++) begin
      if (sdiff(rows[bursts[i].row].seq, first) < lay_depth) want++;
    end
    if (hold_aw != want)
      fail($sformatf(
           "%s: %0d bursts written while the held one was open, expected %0d", tag, hold_aw, want));
    hold_burst = -1;
  endtask

  // longest run of ing_bump_busy since the count was cleared
  int busy_run = 0;
  int busy_max = 0;

  always @(posedge clk) begin
    if (in_reset || !ing_bump_busy) begin
      busy_run = 0;
    end else begin
      busy_run++;
      if (busy_run > busy_max) busy_max = busy_run;
    end
  end

  // layout bumps back to back while 3-beat packets arrive on every beat
  task automatic short_flood(input string tag);
    int b;
    int bank;
    next_phase();
    wait_quiet();
    set_memory(100, 100, 20, 40);
    new_ring(0, DEPTH0, BASE0);
    for (int i = 0; i < 480; i++) begin
      b = i % HVF_BEAMS;
      send_next(b, 1);
    end
    // fill the range table before the first bump
    clocks(160);
    busy_max = 0;
    bank = 0;
    for (int i = 0; i < 8; i++) begin
      bank = 1 - bank;
      cfg_active_bank <= bank[0];
      bump_at_sequence();
    end
    if (pkt_q.size() == 0) fail($sformatf("%s: the flood ended before the last bump", tag));
    wait_quiet();
    check_quiet(tag);
    $display("FIGURE ingest_flood_bump_busy %0d", busy_max);
    if (busy_max > BUMP_BUSY_LIMIT)
      fail($sformatf("%s: bump busy for %0d cycles, limit %0d", tag, busy_max, BUMP_BUSY_LIMIT));
  endtask

  // deepest row queue in the ring pointer unit since the count was cleared
  int row_queue_max = 0;

  always @(posedge clk) begin
    if (!in_reset && int'(dut.u_ring.u_tk_fifo.count) > row_queue_max)
      row_queue_max = int'(dut.u_ring.u_tk_fifo.count);
  end

  // error responses released after a long hold while 3-beat packets arrive on every beat, and a
  // bump soon after, so that completions and the bump hold the row queue as long as they can
  task automatic row_queue(input string tag);
    int b;
    next_phase();
    wait_quiet();
    set_memory(100, 100, 1, 1);
    small_bank();
    new_ring(1, 64, BASE1);

    // start every beam and write a row on eight of them
    for (int i = 0; i < 40; i++) begin
      b = i % HVF_BEAMS;
      send_next(b, 1);
    end
    for (int i = 0; i < 8; i++) begin
      send_next(i, lay_c / 4);
    end
    wait_quiet();

    // twenty good rows fill the outstanding bursts and the buffer behind a held error response
    err_pct = 100;
    hold_cycles = 700;
    hold_next_row = 1'b1;
    row_queue_max = 0;
    for (int i = 0; i < 20; i++) begin
      b = i % 8;
      send_next(b, lay_c / 4);
    end
    while (hold_burst < 0 || b_ptr <= hold_burst) @(posedge clk);

    // the flood waits until the buffered rows have a burst out, so that no packet is refused
    clocks(6);
    for (int i = 0; i < 400; i++) begin
      b = 8 + i % 24;
      send_next(b, 1);
    end
    clocks(64);
    bump();
    wait_quiet();
    err_pct = 0;
    hold_cycles = 0;
    hold_burst = -1;
    check_quiet(tag);
    $display("FIGURE ingest_row_queue_max %0d", row_queue_max);
  endtask

  // longest wait of a write completion in the ring pointer unit since the count was cleared
  longint completion_clock = 0;
  longint completion_pushed[$];
  int completion_wait_max = 0;

  // bumps back to back, each as soon as the hold before it ends, under a flood of 3-beat packets,
  // with a window of writes held behind an error response that is released in the middle of the
  // bumps: the completions of these rows, now of an older generation, wait through several holds
  task automatic bump_chain(input string tag);
    int rows_held;
    longint release_at;
    next_phase();
    wait_quiet();
    set_memory(100, 100, 1, 1);
    small_bank();
    new_ring(1, 64, BASE1);

    // with one burst per subband these rows fill the outstanding bursts and leave the buffer free
    rows_held = HVF_WR_OUTSTANDING / lay_s;
    err_pct = 100;
    hold_cycles = 900;
    hold_next_row = 1'b1;
    for (int i = 0; i < rows_held; i++) send_next(i % 8, lay_c / 4);
    for (int i = 0; i < 600; i++) send_next(8 + i % 24, 1);
    while (hold_burst < 0 || c_ptr <= hold_burst) @(posedge clk);
    release_at = bursts[hold_burst].ready_at;

    // the bumps start about three holds ahead of the release
    while (cycle < release_at - 150 || drv_pkt.nsamp != 1) @(posedge clk);
    busy_max = 0;
    completion_wait_max = 0;
    range_delay_max = 0;
    ranges_timed = 0;
    for (int i = 0; i < 14; i++) bump_at_sequence();
    if (pkt_q.size() == 0) fail($sformatf("%s: the flood ended before the last bump", tag));
    if (b_ptr <= hold_burst) fail($sformatf("%s: the held response came after the last bump", tag));

    // rows of the current generation, failed as well, behind the flood
    for (int i = 0; i < 16; i++) send_next(i, lay_c / 4);
    wait_quiet();
    err_pct = 0;
    hold_cycles = 0;
    hold_burst = -1;
    check_quiet(tag);
    $display("FIGURE ingest_chain_completion_wait_max %0d", completion_wait_max);
    $display("FIGURE ingest_chain_ranges_timed %0d", ranges_timed);
    $display("FIGURE ingest_chain_range_delay_max %0d", range_delay_max);
    $display("FIGURE ingest_chain_bump_busy %0d", busy_max);
    if (completion_wait_max <= 3 + RANGE_WAIT)
      fail($sformatf("%s: no completion waited more than %0d cycles", tag, 3 + RANGE_WAIT));
    if (busy_max > BUMP_BUSY_LIMIT)
      fail($sformatf("%s: bump busy for %0d cycles, limit %0d", tag, busy_max, BUMP_BUSY_LIMIT));
    if (phase_nobuf[phase] != 0)
      fail($sformatf("%s: %0d packets found no buffer place", tag, phase_nobuf[phase]));
  endtask

  initial begin
    int full_packets;
    int mix_packets;
    model_reset();
    mirror_reset();
    for (int b = 0; b < HVF_BEAMS; b++) next_seq[b] = 1000 * b + 5;
    pend.valid = 1'b0;
    full_packets = (C0 >= 8192) ? 40 : (C0 >= 4096) ? 90 : 160;
    mix_packets = (C0 >= 8192) ? 160 : 400;

    // a falling edge before the first clock edge starts every asynchronous reset
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    clocks(3);
    @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    configure(0, DEPTH0, BASE0);
    cfg_ingest_en <= 1'b1;
    bump();

    full_rate(full_packets, "full rate");
    sequence_mix(mix_packets, 3, "sequence rules");
    write_errors(30, 4, "write errors");
    buffer_full("buffer full");
    buffer_reuse("buffer reuse");
    discards("discards");
    bumps("bumps");
    odd_layout("odd layout");
    mid_reset("reset");
    held_response("held response");
    short_flood("short flood");
    row_queue("row queue");
    bump_chain("bump chain");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // after the stimulus, so that the random streams of the processes above stay as they were
  always @(posedge clk) begin
    completion_clock++;
    if (in_reset) begin
      completion_pushed.delete();
    end else begin
      if (dut.u_ring.u_cp_fifo.pop && completion_pushed.size() > 0) begin
        if (completion_clock - completion_pushed[0] > completion_wait_max)
          completion_wait_max = int'(completion_clock - completion_pushed[0]);
        void'(completion_pushed.pop_front());
      end
      if (dut.u_ring.u_cp_fifo.push) completion_pushed.push_back(completion_clock);
    end
  end

endmodule
