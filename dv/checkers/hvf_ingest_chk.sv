module hvf_ingest_chk #(
    parameter int AXI_AW     = 40,
    parameter int SEQ_W      = 32,
    parameter int BEAM_W     = 5,
    parameter int GEN_W      = 8,
    parameter int DEPTH_W    = 16,
    parameter int ID_W       = 5,
    parameter int BEAMS      = 32,
    parameter int RANGE_OP_W = 2,
    parameter int BEAT_W     = 12,
    parameter int BUSY_LIMIT = 80,
    parameter int ROW_WAIT   = 64,
    parameter int TK_MAX     = 21,
    parameter int CP_MAX     = 28,
    parameter int QUEUE_W    = 6,
    parameter int OPEN_MAX   = 128,
    parameter int ROW_W      = BEAM_W + GEN_W + SEQ_W + ID_W
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_axis_spec_tvalid,
    input logic                  s_axis_spec_tready,
    input logic                  s_axis_spec_tlast,
    input logic                  cfg_gen_bump,
    input logic [           1:0] m_axi_awid,
    input logic [    AXI_AW-1:0] m_axi_awaddr,
    input logic [           7:0] m_axi_awlen,
    input logic [           2:0] m_axi_awsize,
    input logic [           1:0] m_axi_awburst,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [         255:0] m_axi_wdata,
    input logic [          31:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic                  ing_bc_valid,
    input logic [    BEAM_W-1:0] ing_bc_beam,
    input logic                  ing_bc_started,
    input logic [     SEQ_W-1:0] ing_bc_issued,
    input logic [     SEQ_W-1:0] ing_bc_committed,
    input logic [     SEQ_W-1:0] ing_bc_oldest,
    input logic [     SEQ_W-1:0] ing_bc_gen_start,
    input logic [     GEN_W-1:0] ing_bc_gen,
    input logic [RANGE_OP_W-1:0] ing_bc_range_op,
    input logic [     SEQ_W-1:0] ing_bc_range_first,
    input logic [     SEQ_W-1:0] ing_bc_range_last,
    input logic                  ing_bump_busy,
    input logic [   DEPTH_W-1:0] lay_depth,
    input logic                  wr_row_start,
    input logic [     ROW_W-1:0] wr_row,
    input logic                  rx_accept,
    input logic [    BEAT_W-1:0] rx_beats_m1,
    input logic                  rx_dec_valid,
    input logic                  rx_dec_drop,
    input logic                  rx_dec_nobuf,
    input logic                  rx_dec_start,
    input logic [    BEAM_W-1:0] rx_dec_beam,
    input logic                  rx_dec_restart,
    input logic                  tk_push,
    input logic                  tk_gap,
    input logic                  tk_ok,
    input logic                  cp_push,
    input logic [    BEAM_W-1:0] cp_beam,
    input logic                  cp_err,
    input logic                  rg_is_tk,
    input logic                  rg_is_cp,
    input logic                  rg_rt_add,
    input logic [   QUEUE_W-1:0] tk_queue,
    input logic [   QUEUE_W-1:0] cp_queue
);

  localparam logic [RANGE_OP_W-1:0] OP_ADD = 1;
  localparam logic [RANGE_OP_W-1:0] OP_RETIRE = 2;

  function automatic logic newer_or_same(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = a - b;
    return !diff[SEQ_W-1];
  endfunction

  // the stream and the response channel never stall
  a_tready_high :
  assert property (@(posedge clk) rst_n |-> s_axis_spec_tready)
  else $error("%m: s_axis_spec_tready low outside reset");

  a_bready_high :
  assert property (@(posedge clk) rst_n |-> m_axi_bready)
  else $error("%m: m_axi_bready low outside reset");

  // write bursts
  hvf_hs_chk #(
      .WIDTH(2 + AXI_AW + 8 + 3 + 2)
  ) u_aw_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_awvalid),
      .ready(m_axi_awready),
      .data ({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst})
  );

  hvf_hs_chk #(
      .WIDTH(256 + 32 + 1)
  ) u_w_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_wvalid),
      .ready(m_axi_wready),
      .data ({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  );

  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      m_axi_awid == 2'd0 && m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01)
  else
    $error(
        "%m: write burst with id %0d size %0d burst %0d", m_axi_awid, m_axi_awsize, m_axi_awburst
    );

  a_aw_in_block :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      m_axi_awaddr[4:0] == 5'd0 && m_axi_awlen < 8 && int'(m_axi_awaddr[7:5]) + int'(m_axi_awlen) < 8)
  else $error("%m: burst at %h length %0d leaves its 256-byte block", m_axi_awaddr, m_axi_awlen);

  a_wstrb_full :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> &m_axi_wstrb)
  else $error("%m: partial write strobe %h", m_axi_wstrb);

  // broadcast
  a_bc_committed :
  assert property (@(posedge clk) disable iff (!rst_n) ing_bc_valid && ing_bc_started |->
      newer_or_same(
      ing_bc_issued, ing_bc_committed
  ))
  else
    $error(
        "%m: beam %0d committed %0d past issued %0d", ing_bc_beam, ing_bc_committed, ing_bc_issued
    );

  a_bc_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) ing_bc_valid && ing_bc_started |->
      newer_or_same(
      ing_bc_oldest, ing_bc_gen_start
  ) && newer_or_same(
      ing_bc_committed, ing_bc_gen_start
  ))
  else $error("%m: beam %0d pointers older than gen_start %0d", ing_bc_beam, ing_bc_gen_start);

  a_bc_range :
  assert property (@(posedge clk) disable iff (!rst_n) ing_bc_valid && ing_bc_range_op == OP_ADD
      |-> newer_or_same(
      ing_bc_range_last, ing_bc_range_first
  ))
  else $error("%m: range %0d to %0d reversed", ing_bc_range_first, ing_bc_range_last);

  a_bc_op :
  assert property (@(posedge clk) disable iff (!rst_n) ing_bc_valid |-> ing_bc_range_op <= OP_RETIRE)
  else $error("%m: undefined range operation %0d", ing_bc_range_op);

  // a bump is taken up at once and announced within a bounded time
  a_bump_taken :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_gen_bump |-> ##[1:2] ing_bump_busy)
  else $error("%m: bump not taken up");

  int busy_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_cycles <= 0;
    end else begin
      busy_cycles <= ing_bump_busy ? busy_cycles + 1 : 0;
    end
  end

  a_bump_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) busy_cycles <= BUSY_LIMIT)
  else $error("%m: bump busy for more than %0d cycles", BUSY_LIMIT);

  // two writes to one ring slot are never outstanding together
  logic [AXI_AW-1:0] open_first[OPEN_MAX];
  logic [AXI_AW-1:0] open_last[OPEN_MAX];
  int open_head;
  int open_count;
  logic [AXI_AW-1:0] aw_last;
  logic aw_overlap;

  assign aw_last = m_axi_awaddr + AXI_AW'(32 * int'(m_axi_awlen) + 31);

  always_comb begin
    aw_overlap = 1'b0;
    for (int i = 0; i < open_count; i++) begin
      if (m_axi_awaddr <= open_last[(open_head+i)%OPEN_MAX] &&
          open_first[(open_head+i)%OPEN_MAX] <= aw_last) begin
        aw_overlap = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_head  <= 0;
      open_count <= 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        open_first[(open_head+open_count)%OPEN_MAX] <= m_axi_awaddr;
        open_last[(open_head+open_count)%OPEN_MAX]  <= aw_last;
      end
      if (m_axi_bvalid && m_axi_bready && open_count > 0) begin
        open_head <= (open_head + 1) % OPEN_MAX;
      end
      open_count <= open_count + int'(m_axi_awvalid && m_axi_awready) -
          int'(m_axi_bvalid && m_axi_bready && open_count > 0);
    end
  end

  a_open_room :
  assert property (@(posedge clk) disable iff (!rst_n) open_count < OPEN_MAX)
  else $error("%m: %0d write bursts open", open_count);

  a_aw_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && m_axi_awready |-> !aw_overlap)
  else $error("%m: burst at %h while an earlier write there has no response", m_axi_awaddr);

  // a row of the current generation starts once committed > row - depth
  logic mir_started[BEAMS];
  logic [GEN_W-1:0] mir_gen[BEAMS];
  logic [SEQ_W-1:0] mir_committed[BEAMS];
  logic [DEPTH_W-1:0] mir_depth[BEAMS];
  logic [BEAM_W-1:0] row_beam;
  logic [GEN_W-1:0] row_gen;
  logic [SEQ_W-1:0] row_seq;
  logic row_current;
  logic [SEQ_W-1:0] row_ahead;

  assign row_beam = wr_row[ROW_W-1-:BEAM_W];
  assign row_gen = wr_row[SEQ_W+ID_W+:GEN_W];
  assign row_seq = wr_row[ID_W+:SEQ_W];
  assign row_current = mir_started[row_beam] && mir_gen[row_beam] == row_gen && !ing_bump_busy;
  assign row_ahead = row_seq - mir_committed[row_beam];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < BEAMS; b++) begin
        mir_started[b]   <= 1'b0;
        mir_gen[b]       <= '0;
        mir_committed[b] <= '0;
        mir_depth[b]     <= '0;
      end
    end else if (ing_bc_valid) begin
      mir_started[ing_bc_beam]   <= ing_bc_started;
      mir_gen[ing_bc_beam]       <= ing_bc_gen;
      mir_committed[ing_bc_beam] <= ing_bc_committed;
      if (!mir_started[ing_bc_beam] || mir_gen[ing_bc_beam] != ing_bc_gen) begin
        mir_depth[ing_bc_beam] <= lay_depth;
      end
    end
  end

  a_row_lap :
  assert property (@(posedge clk) disable iff (!rst_n) wr_row_start && row_current |->
      !newer_or_same(
      row_seq, mir_committed[row_beam] + SEQ_W'(mir_depth[row_beam])
  ))
  else
    $error(
        "%m: beam %0d row %0d started with committed %0d and depth %0d",
        row_beam,
        row_seq,
        mir_committed[row_beam],
        mir_depth[row_beam]
    );

  c_row_lap_edge :
  cover property (@(posedge clk) disable iff (!rst_n) wr_row_start && row_current &&
      row_ahead == SEQ_W'(mir_depth[row_beam]) - 1);

  // row events to the ring views
  localparam int PK_SLOTS = 8;
  localparam int TK_SLOTS = 32;
  localparam int CP_SLOTS = 64;
  localparam int WQ_SLOTS = 64;

  longint now;
  int spec_beat;
  bit spec_ended;
  longint spec_seq_at;

  longint pk_seq_at[PK_SLOTS];
  longint pk_end_at[PK_SLOTS];
  bit pk_decided[PK_SLOTS];
  bit pk_nobuf[PK_SLOTS];
  bit pk_start[PK_SLOTS];
  logic [BEAM_W-1:0] pk_beam[PK_SLOTS];
  int unsigned pk_gen[PK_SLOTS];
  int pk_head;
  int pk_count;

  longint tk_at[TK_SLOTS];
  logic [BEAM_W-1:0] tk_beam[TK_SLOTS];
  int unsigned tk_gen[TK_SLOTS];
  bit tk_range[TK_SLOTS];
  int tk_head;
  int tk_count;
  longint cp_at[CP_SLOTS];
  logic [BEAM_W-1:0] cp_row_beam[CP_SLOTS];
  int unsigned cp_gen[CP_SLOTS];
  bit cp_range[CP_SLOTS];
  int cp_head;
  int cp_count;

  // rows handed to the write engine, in the order their completions return
  logic [BEAM_W-1:0] wq_beam[WQ_SLOTS];
  int unsigned wq_gen[WQ_SLOTS];
  int wq_head;
  int wq_count;

  // generation changes of each beam, bumps and restarts, counted without wrap
  int unsigned beam_gen[BEAMS];

  bit b_seen;
  bit first_known[BEAMS];
  longint first_seq_at[BEAMS];
  longint first_row_at[BEAMS];
  bit view_started[BEAMS];

  // a row's event: a refused packet is taken at the edge after its sequence beat
  function automatic longint row_event(input int slot);
    return pk_nobuf[slot] ? pk_seq_at[slot] + 1 : pk_end_at[slot];
  endfunction

  bit row_late;
  bit row_early;
  bit cp_late;
  bit cp_early;
  bit tk_stale;
  bit cp_stale;
  bit start_early;
  bit start_late;
  bit start_stale;
  bit push_off;
  bit cp_off;
  bit cp_row_off;
  bit old_stale;
  logic [BEAM_W-1:0] start_beam;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= 0;
      spec_beat <= 0;
      spec_ended <= 1'b0;
      spec_seq_at <= -1;
      pk_head <= 0;
      pk_count <= 0;
      tk_head <= 0;
      tk_count <= 0;
      cp_head <= 0;
      cp_count <= 0;
      wq_head <= 0;
      wq_count <= 0;
      b_seen <= 1'b0;
      for (int b = 0; b < BEAMS; b++) begin
        first_known[b]  <= 1'b0;
        view_started[b] <= 1'b0;
        beam_gen[b] = 0;
      end
      row_late <= 1'b0;
      row_early <= 1'b0;
      cp_late <= 1'b0;
      cp_early <= 1'b0;
      tk_stale <= 1'b0;
      cp_stale <= 1'b0;
      start_early <= 1'b0;
      start_late <= 1'b0;
      start_stale <= 1'b0;
      push_off <= 1'b0;
      cp_off <= 1'b0;
      cp_row_off <= 1'b0;
      old_stale <= 1'b0;
    end else begin
      automatic int pk_h = pk_head;
      automatic int pk_n = pk_count;
      automatic int tk_h = tk_head;
      automatic int tk_n = tk_count;
      automatic int cp_h = cp_head;
      automatic int cp_n = cp_count;
      automatic int wq_h = wq_head;
      automatic int wq_n = wq_count;
      automatic bit late = 1'b0;
      automatic bit early = 1'b0;
      automatic bit c_late = 1'b0;
      automatic bit c_early = 1'b0;
      automatic bit s_early = 1'b0;
      automatic bit s_late = 1'b0;
      automatic bit off = 1'b0;
      automatic bit c_off = 1'b0;
      automatic bit c_row_off = 1'b0;
      automatic bit found = 1'b0;
      automatic int ok_slot = -1;
      automatic bit t_stale = 1'b0;
      automatic bit c_stale = 1'b0;
      automatic bit o_stale = 1'b0;

      now <= now + 1;

      // a sequence beat that passed the header checks, taken the edge before
      if (rx_accept) begin
        pk_seq_at[(pk_h+pk_n)%PK_SLOTS]  = spec_seq_at;
        pk_end_at[(pk_h+pk_n)%PK_SLOTS]  = -1;
        pk_decided[(pk_h+pk_n)%PK_SLOTS] = 1'b0;
        pk_n++;
      end

      // beats at the port
      if (s_axis_spec_tvalid && s_axis_spec_tready) begin
        if (spec_beat == 1) spec_seq_at <= now;
        if (spec_beat >= 2 && !spec_ended && (s_axis_spec_tlast ||
            int'(rx_beats_m1) == spec_beat - 2)) begin
          for (int i = 0; i < pk_n; i++) begin
            if (pk_seq_at[(pk_h+i)%PK_SLOTS] == spec_seq_at) pk_end_at[(pk_h+i)%PK_SLOTS] = now;
          end
          spec_ended <= 1'b1;
        end
        if (s_axis_spec_tlast) begin
          spec_beat  <= 0;
          spec_ended <= 1'b0;
        end else begin
          spec_beat <= spec_beat + 1;
        end
      end

      // sequence decision of the oldest undecided packet
      if (rx_dec_valid) begin
        for (int i = 0; i < pk_n; i++) begin
          automatic int slot = (pk_h + i) % PK_SLOTS;
          if (!pk_decided[slot] && !found) begin
            found = 1'b1;
            pk_decided[slot] = 1'b1;
            pk_nobuf[slot] = rx_dec_nobuf;
            pk_start[slot] = rx_dec_start;
            pk_beam[slot] = rx_dec_beam;
            if (rx_dec_drop) begin
              for (int j = i; j < pk_n - 1; j++) begin
                automatic int to = (pk_h + j) % PK_SLOTS;
                automatic int from = (pk_h + j + 1) % PK_SLOTS;
                pk_seq_at[to] = pk_seq_at[from];
                pk_end_at[to] = pk_end_at[from];
                pk_decided[to] = pk_decided[from];
                pk_nobuf[to] = pk_nobuf[from];
                pk_start[to] = pk_start[from];
                pk_beam[to] = pk_beam[from];
                pk_gen[to] = pk_gen[from];
              end
              pk_n--;
            end else begin
              if (rx_dec_restart) beam_gen[rx_dec_beam] = beam_gen[rx_dec_beam] + 1;
              pk_gen[slot] = beam_gen[rx_dec_beam];
              if (rx_dec_start && !first_known[rx_dec_beam]) begin
                first_known[rx_dec_beam]  <= 1'b1;
                first_seq_at[rx_dec_beam] <= pk_seq_at[slot];
                first_row_at[rx_dec_beam] <= -1;
              end
            end
          end
        end
      end

      // a row reaches the pointer unit three edges after its event
      if (tk_push) begin
        automatic int slot = (tk_h + tk_n) % TK_SLOTS;
        tk_range[slot] = tk_gap || !tk_ok;
        if (pk_n > 0 && pk_decided[pk_h] && row_event(pk_h) >= 0) begin
          off = now != row_event(pk_h) + 3;
          tk_at[slot] = row_event(pk_h);
          tk_beam[slot] = pk_beam[pk_h];
          tk_gen[slot] = pk_gen[pk_h];
          if (pk_start[pk_h] && first_known[pk_beam[pk_h]] &&
              first_seq_at[pk_beam[pk_h]] == pk_seq_at[pk_h]) begin
            first_row_at[pk_beam[pk_h]] <= row_event(pk_h);
          end
          pk_h = (pk_h + 1) % PK_SLOTS;
          pk_n--;
        end else begin
          off = 1'b1;
          tk_at[slot] = now - 3;
          tk_beam[slot] = '0;
          tk_gen[slot] = beam_gen[0];
        end
        if (tk_ok) ok_slot = slot;
        tk_n++;
      end

      // a row whose last write response came the edge before, of the oldest row written
      if (cp_push) begin
        automatic int slot = (cp_h + cp_n) % CP_SLOTS;
        c_off = !b_seen;
        cp_at[slot] = now - 1;
        cp_range[slot] = cp_err;
        if (wq_n > 0) begin
          c_row_off = wq_beam[wq_h] != cp_beam;
          cp_row_beam[slot] = wq_beam[wq_h];
          cp_gen[slot] = wq_gen[wq_h];
          wq_h = (wq_h + 1) % WQ_SLOTS;
          wq_n--;
        end else begin
          c_row_off = 1'b1;
          cp_row_beam[slot] = cp_beam;
          cp_gen[slot] = beam_gen[cp_beam];
        end
        cp_n++;
      end
      b_seen <= m_axi_bvalid && m_axi_bready;

      if (ok_slot >= 0) begin
        wq_beam[(wq_h+wq_n)%WQ_SLOTS] = tk_beam[ok_slot];
        wq_gen[(wq_h+wq_n)%WQ_SLOTS]  = tk_gen[ok_slot];
        wq_n++;
      end

      // the pointer unit acts on the row; an added range is in the ring views at the next edge
      if (rg_is_tk && tk_n > 0) begin
        if (rg_rt_add) begin
          late  = tk_gen[tk_h] == beam_gen[tk_beam[tk_h]] && now + 1 - tk_at[tk_h] > 6 + ROW_WAIT;
          early = now + 1 - tk_at[tk_h] < 6;
        end
        tk_h = (tk_h + 1) % TK_SLOTS;
        tk_n--;
      end
      if (rg_is_cp && cp_n > 0) begin
        if (rg_rt_add) begin
          c_late = cp_gen[cp_h] == beam_gen[cp_row_beam[cp_h]] &&
              now + 1 - cp_at[cp_h] > 4 + ROW_WAIT;
          c_early = now + 1 - cp_at[cp_h] < 4;
        end
        cp_h = (cp_h + 1) % CP_SLOTS;
        cp_n--;
      end

      // a decision in the cycle of a bump belongs to the old generation, so the bump counts last
      if (cfg_gen_bump) begin
        for (int b = 0; b < BEAMS; b++) beam_gen[b] = beam_gen[b] + 1;
      end

      // first broadcast of a started beam: a candidate accepted four edges before its views
      // change or later sees it
      if (ing_bc_valid && ing_bc_started && !view_started[ing_bc_beam]) begin
        view_started[ing_bc_beam] <= 1'b1;
        start_beam <= ing_bc_beam;
        if (first_known[ing_bc_beam]) begin
          s_early = now + 1 - 4 < first_seq_at[ing_bc_beam] + 3;
          s_late = first_row_at[ing_bc_beam] >= 0 &&
              now + 1 - 4 > first_row_at[ing_bc_beam] + 2 + ROW_WAIT;
        end else begin
          s_early = 1'b1;
        end
      end

      // ranges and started beams that are overdue. rows and completions of an older generation add
      // no range and can wait out any number of bumps, so only those that add a range to their
      // beam's current generation are timed
      for (int i = 0; i < tk_n; i++) begin
        automatic int slot = (tk_h + i) % TK_SLOTS;
        if (now > tk_at[slot] + 5 + ROW_WAIT) begin
          if (tk_gen[slot] != beam_gen[tk_beam[slot]]) o_stale = 1'b1;
          else if (tk_range[slot]) t_stale = 1'b1;
        end
      end
      for (int i = 0; i < cp_n; i++) begin
        automatic int slot = (cp_h + i) % CP_SLOTS;
        if (now > cp_at[slot] + 3 + ROW_WAIT) begin
          if (cp_gen[slot] != beam_gen[cp_row_beam[slot]]) o_stale = 1'b1;
          else if (cp_range[slot]) c_stale = 1'b1;
        end
      end
      tk_stale <= t_stale;
      cp_stale <= c_stale;
      old_stale <= o_stale;
      start_stale <= 1'b0;
      for (int b = 0; b < BEAMS; b++) begin
        if (first_known[b] && !view_started[b] && !(ing_bc_valid && ing_bc_beam == b) &&
            first_row_at[b] >= 0 && now > first_row_at[b] + 6 + ROW_WAIT) begin
          start_stale <= 1'b1;
          start_beam  <= b[BEAM_W-1:0];
        end
      end

      pk_head <= pk_h;
      pk_count <= pk_n;
      tk_head <= tk_h;
      tk_count <= tk_n;
      cp_head <= cp_h;
      cp_count <= cp_n;
      wq_head <= wq_h;
      wq_count <= wq_n;
      row_late <= late;
      row_early <= early;
      cp_late <= c_late;
      cp_early <= c_early;
      start_early <= s_early;
      start_late <= s_late;
      push_off <= off;
      cp_off <= c_off;
      cp_row_off <= c_row_off;
    end
  end

  a_row_push :
  assert property (@(posedge clk) disable iff (!rst_n) !push_off)
  else $error("%m: a row reached the pointer unit off its event by other than 3 edges");

  a_row_range_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) !row_late && !tk_stale)
  else $error("%m: a row's range in the views more than %0d edges after its event", 6 + ROW_WAIT);

  a_row_range_early :
  assert property (@(posedge clk) disable iff (!rst_n) !row_early)
  else $error("%m: a row's range in the views before the sixth edge after its event");

  a_error_push :
  assert property (@(posedge clk) disable iff (!rst_n) !cp_off)
  else $error("%m: a row completed without a write response the edge before");

  a_completion_row :
  assert property (@(posedge clk) disable iff (!rst_n) !cp_row_off)
  else $error("%m: a completion that is not of the oldest row handed to the write engine");

  a_error_range_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) !cp_late && !cp_stale)
  else $error("%m: a failed row's range in the views more than %0d edges after its response",
              4 + ROW_WAIT);

  a_error_range_early :
  assert property (@(posedge clk) disable iff (!rst_n) !cp_early)
  else $error("%m: a failed row's range in the views before the fourth edge after its response");

  a_started_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) !start_late && !start_stale)
  else $error("%m: beam %0d started later than %0d edges after its first row's event", start_beam,
              2 + ROW_WAIT);

  a_started_early :
  assert property (@(posedge clk) disable iff (!rst_n) !start_early)
  else $error("%m: beam %0d started before the third edge after its first sequence beat",
              start_beam);

  // pointer unit queues: 9 rows before a bump and 12 more during its 34-cycle stop
  a_row_queue :
  assert property (@(posedge clk) disable iff (!rst_n) int'(tk_queue) <= TK_MAX)
  else $error("%m: %0d rows wait in the pointer unit, more than %0d", tk_queue, TK_MAX);

  a_completion_queue :
  assert property (@(posedge clk) disable iff (!rst_n) int'(cp_queue) <= CP_MAX)
  else $error("%m: %0d completions wait in the pointer unit, more than %0d", cp_queue, CP_MAX);

  a_written_rows :
  assert property (@(posedge clk) disable iff (!rst_n) wq_count < WQ_SLOTS)
  else $error("%m: %0d rows handed to the write engine without a completion", wq_count);

  // a row or completion of an older generation waits longer than a range may
  c_old_waits :
  cover property (@(posedge clk) disable iff (!rst_n) old_stale);

  c_row_queue_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) tk_queue >= 8 && cp_queue != 0);

  c_bump :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_gen_bump);
  c_retire :
  cover property (@(posedge clk) disable iff (!rst_n) ing_bc_valid && ing_bc_range_op == OP_RETIRE);

endmodule
