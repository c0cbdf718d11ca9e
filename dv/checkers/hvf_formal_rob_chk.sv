module hvf_formal_rob_chk #(
    parameter int SB_W = 4,
    parameter int ROWOFF_W = 18,
    parameter int SBGRP_W = 5,
    parameter int FLAGS_W = 8,
    parameter int REASON_W = 4,
    parameter int FLAG_GAP = 0,
    parameter int FLAG_RACE = 1,
    parameter int IDW = 2,
    parameter int IDS = 4,
    parameter int ENTRIES = 32,
    parameter int BURST_BEATS = 8,
    parameter int SLOTS = 2,
    parameter int BEAMS = 32,
    parameter int BEAM_W = 5,
    parameter int SEQ_W = 32,
    parameter int GEN_W = 8,
    parameter int DEPTH_W = 16,
    parameter int B32_W = 6,
    parameter int LEN_W = 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      watch_pick,
    input logic                      fch_al_valid,
    input logic [               1:0] fch_al_kind,
    input logic                      fch_al_slot,
    input logic [          SB_W-1:0] fch_al_sb,
    input logic [      ROWOFF_W-1:0] fch_al_row,
    input logic [       SBGRP_W-1:0] fch_al_group,
    input logic [         LEN_W-1:0] fch_al_len,
    input logic [       FLAGS_W-1:0] fch_al_flags,
    input logic                      fch_al_drop,
    input logic [           IDW-1:0] fch_al_id,
    input logic                      fch_rob_room,
    input logic [           IDW-1:0] m_axi_rid,
    input logic                      m_axi_rvalid,
    input logic [  SLOTS*BEAM_W-1:0] fch_jt_beam,
    input logic [   SLOTS*SEQ_W-1:0] fch_jt_seq,
    input logic [   SLOTS*GEN_W-1:0] fch_jt_gen,
    input logic [   SLOTS*B32_W-1:0] fch_jt_b32,
    input logic [         BEAMS-1:0] rv_started,
    input logic [   BEAMS*SEQ_W-1:0] rv_issued,
    input logic [   BEAMS*SEQ_W-1:0] rv_oldest,
    input logic [   BEAMS*GEN_W-1:0] rv_gen,
    input logic [       DEPTH_W-1:0] fch_geo_depth,
    input logic                      fch_bt_valid,
    input logic                      fch_bt_slot,
    input logic [          SB_W-1:0] fch_bt_sb,
    input logic [      ROWOFF_W-1:0] fch_bt_row,
    input logic [       SBGRP_W-1:0] fch_bt_group,
    input logic                      fch_bt_token,
    input logic [       FLAGS_W-1:0] fch_bt_flags,
    input logic [      REASON_W-1:0] fch_bt_drop
);

  localparam int ID_DEPTH = ENTRIES / IDS;
  localparam int IDQ_W = $clog2(ID_DEPTH);
  localparam int IDCNT_W = $clog2(ID_DEPTH + 1);
  localparam int BEAT_W = $clog2(BURST_BEATS);
  localparam int OUT_W = $clog2(ENTRIES + 1) + 1;
  localparam int BEATS_W = $clog2(ENTRIES * BURST_BEATS + 1) + 1;
  localparam int SPAN_W = SBGRP_W + 1;
  localparam logic [1:0] KIND_DATA = 2'd0;
  localparam logic [1:0] KIND_TOKEN = 2'd2;
  localparam logic [LEN_W-1:0] LEN_ONE = 1;
  localparam logic [IDCNT_W-1:0] IDCNT_ONE = 1;
  localparam logic [BEATS_W-1:0] BEATS_ONE = 1;

  wire al_data = fch_al_valid && fch_al_kind == KIND_DATA;

  // outstanding bursts of each read id with their lengths
  logic [LEN_W-1:0] id_len_q[IDS][ID_DEPTH];
  logic [IDQ_W-1:0] id_head_q[IDS];
  logic [IDQ_W-1:0] id_tail_q[IDS];
  logic [IDCNT_W-1:0] id_count_q[IDS];
  logic [BEAT_W-1:0] id_beat_q[IDS];
  logic [IDW-1:0] next_id_q;
  logic [IDS-1:0] push;
  logic [IDS-1:0] pop;
  logic [OUT_W-1:0] outstanding;

  wire [LEN_W-1:0] head_len = id_len_q[m_axi_rid][id_head_q[m_axi_rid]];
  wire r_last = m_axi_rvalid && {1'b0, id_beat_q[m_axi_rid]} == head_len - LEN_ONE;

  always_comb begin
    outstanding = '0;
    for (int id = 0; id < IDS; id++) begin
      push[id] = al_data && fch_al_id == id[IDW-1:0];
      pop[id] = r_last && m_axi_rid == id[IDW-1:0];
      outstanding = outstanding + OUT_W'(id_count_q[id]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        id_head_q[id]  <= '0;
        id_tail_q[id]  <= '0;
        id_count_q[id] <= '0;
        id_beat_q[id]  <= '0;
      end
      next_id_q <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if (push[id]) begin
          id_tail_q[id] <= id_tail_q[id] + 1'b1;
        end
        if (pop[id]) begin
          id_head_q[id] <= id_head_q[id] + 1'b1;
        end
        id_count_q[id] <= id_count_q[id] + (push[id] ? IDCNT_ONE : '0) - (pop[id] ? IDCNT_ONE : '0);
        if (m_axi_rvalid && m_axi_rid == id[IDW-1:0]) begin
          id_beat_q[id] <= pop[id] ? '0 : id_beat_q[id] + 1'b1;
        end
      end
      if (al_data) begin
        next_id_q <= next_id_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (al_data) begin
      id_len_q[fch_al_id][id_tail_q[fch_al_id]] <= fch_al_len;
    end
  end

  // beats allocated and not yet released
  logic [BEATS_W-1:0] beats_q;

  wire [BEATS_W-1:0] al_beats = (fch_al_kind == KIND_TOKEN) ? BEATS_ONE : BEATS_W'(fch_al_len);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q <= '0;
    end else begin
      beats_q <= beats_q + (fch_al_valid ? al_beats : '0) - (fch_bt_valid ? BEATS_ONE : '0);
    end
  end

  // one watched burst at a time
  logic w_armed_q;
  logic w_slot_q;
  logic [SB_W-1:0] w_sb_q;
  logic [ROWOFF_W-1:0] w_row_q;
  logic [SBGRP_W-1:0] w_group_q;
  logic [LEN_W-1:0] w_len_q;
  logic [IDW-1:0] w_id_q;
  logic w_issue_ok_q;
  logic [IDCNT_W-1:0] w_ahead_q;
  logic w_returned_q;
  logic w_eval_q;
  logic w_checked_q;
  logic w_last_ok_q;
  logic [BEATS_W-1:0] w_beats_ahead_q;
  logic [LEN_W-1:0] w_released_q;

  wire arm = !w_armed_q && watch_pick && al_data;
  wire w_id_last = w_armed_q && pop[w_id_q];
  wire w_last_beat = w_id_last && !w_returned_q && w_ahead_q == '0;
  wire w_release = w_armed_q && fch_bt_valid && w_beats_ahead_q == '0;
  wire w_release_end = w_release && w_released_q == w_len_q - LEN_ONE;
  wire [FLAGS_W-1:0] al_gap = FLAGS_W'(1) << FLAG_GAP;
  wire bt_clean = !fch_bt_flags[FLAG_GAP] && !fch_bt_flags[FLAG_RACE] && fch_bt_drop == '0;

  // the retention rule at the last beat, from the ring view of the cycle after it
  wire [BEAM_W-1:0] w_beam = fch_jt_beam[w_slot_q*BEAM_W+:BEAM_W];
  wire [SEQ_W-1:0] w_seq = fch_jt_seq[w_slot_q*SEQ_W+:SEQ_W];
  wire [GEN_W-1:0] w_job_gen = fch_jt_gen[w_slot_q*GEN_W+:GEN_W];
  wire [B32_W-1:0] w_b32 = fch_jt_b32[w_slot_q*B32_W+:B32_W];
  wire [SEQ_W-1:0] w_oldest_row = w_seq + {{(SEQ_W - ROWOFF_W) {w_row_q[ROWOFF_W-1]}}, w_row_q};
  wire [SPAN_W-1:0] w_span = SPAN_W'(w_group_q) + SPAN_W'(w_len_q) - SPAN_W'(1);
  wire [SPAN_W-1:0] w_rows_crossed = w_span / SPAN_W'(w_b32);
  wire [SEQ_W-1:0] w_newest_row = w_oldest_row + SEQ_W'(w_rows_crossed);
  wire v_started = rv_started[w_beam];
  wire [SEQ_W-1:0] v_issued = rv_issued[w_beam*SEQ_W+:SEQ_W];
  wire [SEQ_W-1:0] v_oldest = rv_oldest[w_beam*SEQ_W+:SEQ_W];
  wire [GEN_W-1:0] v_gen = rv_gen[w_beam*GEN_W+:GEN_W];
  wire [SEQ_W-1:0] behind = v_issued - w_oldest_row;
  wire [SEQ_W-1:0] below = w_oldest_row - v_oldest;
  wire [SEQ_W-1:0] ahead = w_newest_row - v_issued;
  wire overwritten = $signed(behind) > $signed({{(SEQ_W - DEPTH_W) {1'b0}}, fch_geo_depth});
  wire last_ok = v_started && v_gen == w_job_gen && !overwritten && !below[SEQ_W-1] &&
      ahead[SEQ_W-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_armed_q <= 1'b0;
      w_returned_q <= 1'b0;
      w_eval_q <= 1'b0;
      w_checked_q <= 1'b0;
      w_released_q <= '0;
    end else begin
      w_eval_q <= w_last_beat;
      if (arm) begin
        w_armed_q <= 1'b1;
        w_slot_q <= fch_al_slot;
        w_sb_q <= fch_al_sb;
        w_row_q <= fch_al_row;
        w_group_q <= fch_al_group;
        w_len_q <= fch_al_len;
        w_id_q <= fch_al_id;
        w_issue_ok_q <= (fch_al_flags & al_gap) == '0 && !fch_al_drop;
        w_ahead_q <= id_count_q[fch_al_id] - (pop[fch_al_id] ? IDCNT_ONE : '0);
        w_beats_ahead_q <= beats_q - (fch_bt_valid ? BEATS_ONE : '0);
        w_returned_q <= 1'b0;
        w_checked_q <= 1'b0;
        w_released_q <= '0;
      end else if (w_armed_q) begin
        if (w_id_last && !w_returned_q && w_ahead_q != '0) begin
          w_ahead_q <= w_ahead_q - IDCNT_ONE;
        end
        if (w_last_beat) begin
          w_returned_q <= 1'b1;
        end
        if (w_eval_q) begin
          w_checked_q <= 1'b1;
          w_last_ok_q <= last_ok;
        end
        if (fch_bt_valid && w_beats_ahead_q != '0) begin
          w_beats_ahead_q <= w_beats_ahead_q - BEATS_ONE;
        end
        if (w_release) begin
          w_released_q <= w_released_q + LEN_ONE;
        end
        if (w_release_end) begin
          w_armed_q <= 1'b0;
        end
      end
    end
  end

  wire first_fields_ok = fch_bt_slot == w_slot_q && fch_bt_sb == w_sb_q && fch_bt_row == w_row_q &&
      fch_bt_group == w_group_q && !fch_bt_token;

`ifdef FORMAL

  // reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  wire [B32_W-1:0] al_b32 = fch_jt_b32[fch_al_slot*B32_W+:B32_W];

  // contract of the checks at issue: a burst issued clean in the job's generation ends
  // behind issued
  wire [BEAM_W-1:0] a_beam = fch_jt_beam[fch_al_slot*BEAM_W+:BEAM_W];
  wire [SEQ_W-1:0] a_oldest_row = fch_jt_seq[fch_al_slot*SEQ_W+:SEQ_W] +
      {{(SEQ_W - ROWOFF_W) {fch_al_row[ROWOFF_W-1]}}, fch_al_row};
  wire [SPAN_W-1:0] a_span = SPAN_W'(fch_al_group) + SPAN_W'(fch_al_len) - SPAN_W'(1);
  wire [SEQ_W-1:0] a_newest_row = a_oldest_row + SEQ_W'(a_span / SPAN_W'(al_b32));
  wire [SEQ_W-1:0] a_ahead = a_newest_row - rv_issued[a_beam*SEQ_W+:SEQ_W];
  wire a_gen_ok = rv_gen[a_beam*GEN_W+:GEN_W] == fch_jt_gen[fch_al_slot*GEN_W+:GEN_W];

  // a generation once left never comes back
  logic w_gen_left_q;

  always_ff @(posedge clk) begin
    w_gen_left_q <= arm ? !a_gen_ok : w_armed_q && (w_gen_left_q || v_gen != w_job_gen);
  end

  // job table and depth hold, the watched beam's pointers only move forward
  logic [SLOTS*(BEAM_W+SEQ_W+GEN_W+B32_W)-1:0] jt_prev_q;
  logic [DEPTH_W-1:0] depth_prev_q;
  logic v_started_prev_q;
  logic [SEQ_W-1:0] v_issued_prev_q;
  logic [SEQ_W-1:0] v_oldest_prev_q;
  logic [GEN_W-1:0] v_gen_prev_q;

  // from the burst's allocation on, the previous cycle's pointers of its beam
  wire [BEAM_W-1:0] p_beam = arm ? a_beam : w_beam;

  always_ff @(posedge clk) begin
    jt_prev_q <= {fch_jt_beam, fch_jt_seq, fch_jt_gen, fch_jt_b32};
    depth_prev_q <= fch_geo_depth;
    v_started_prev_q <= rv_started[p_beam];
    v_issued_prev_q <= rv_issued[p_beam*SEQ_W+:SEQ_W];
    v_oldest_prev_q <= rv_oldest[p_beam*SEQ_W+:SEQ_W];
    v_gen_prev_q <= rv_gen[p_beam*GEN_W+:GEN_W];
  end

  wire [SEQ_W-1:0] issued_step = v_issued - v_issued_prev_q;
  wire [SEQ_W-1:0] lead = v_issued - v_oldest;
  wire [SEQ_W-1:0] oldest_step = v_oldest - v_oldest_prev_q;

  always_comb begin
    assume (rst_n == !init_q);
    if (!init_q) begin
      assume ({fch_jt_beam, fch_jt_seq, fch_jt_gen, fch_jt_b32} == jt_prev_q);
      assume (fch_geo_depth == depth_prev_q);
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      assume (fch_jt_b32[slot*B32_W+:B32_W] != '0);
      assume (fch_jt_b32[slot*B32_W+:B32_W] <= B32_W'(32));
    end
    assume (fch_geo_depth >= DEPTH_W'(8));
    assume (fch_geo_depth[2:0] == 3'd0);
    if (fch_al_valid) begin
      assume (fch_rob_room);
      assume (fch_al_kind != 2'd3);
      assume (fch_al_len != '0);
      assume (fch_al_len <= LEN_W'(BURST_BEATS));
      assume (SPAN_W'(fch_al_group) < SPAN_W'(al_b32));
    end
    if (al_data) begin
      assume (fch_al_id == next_id_q);
    end
    if (m_axi_rvalid) begin
      assume (id_count_q[m_axi_rid] != '0);
    end
    if (arm && a_gen_ok) begin
      assume (rv_started[a_beam]);
    end
    if (arm && (fch_al_flags & al_gap) == '0 && !fch_al_drop && a_gen_ok) begin
      assume (a_ahead[SEQ_W-1]);
    end
    if (w_armed_q && !init_q) begin
      assume (v_gen == v_gen_prev_q || v_gen == v_gen_prev_q + 1'b1);
      if (v_gen == v_gen_prev_q && v_started_prev_q) begin
        assume (v_started);
        assume (issued_step <= SEQ_W'(1));
        assume (!oldest_step[SEQ_W-1]);
      end
    end
    if (w_armed_q && v_started) begin
      assume (!lead[SEQ_W-1]);
      assume ($signed(lead) <= $signed({{(SEQ_W - DEPTH_W) {1'b0}}, fch_geo_depth}));
    end
    if (w_armed_q && v_gen == w_job_gen) begin
      assume (v_started);
      assume (!w_gen_left_q);
    end
  end

  always_comb begin
    if (!init_q) begin
      p_release_after_check : assert (!w_release || w_checked_q);
      p_release_order : assert (!(w_release && w_released_q == '0) || first_fields_ok);
      p_clean_passed : assert (!(w_release && bt_clean) || w_issue_ok_q && w_last_ok_q);
    end
  end

`else

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= OUT_W'(ENTRIES))
  else $error("%m: %0d read bursts outstanding", outstanding);

  a_release_after_check :
  assert property (@(posedge clk) disable iff (!rst_n) w_release |-> w_checked_q)
  else $error("%m: beat of a burst released before its last beat was checked");

  a_release_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_release && w_released_q == '0 |-> first_fields_ok)
  else $error("%m: burst of slot %0d subband %0d row %0d released out of issue order", w_slot_q,
                w_sb_q, $signed(w_row_q));

  a_clean_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_release && bt_clean |-> w_issue_ok_q && w_last_ok_q)
  else $error("%m: beat released clean from a burst that failed the %s check",
                w_issue_ok_q ? "last-beat" : "issue");

  c_watched_race :
  cover property (@(posedge clk) disable iff (!rst_n) w_release && fch_bt_flags[FLAG_RACE]);

  c_watched_clean :
  cover property (@(posedge clk) disable iff (!rst_n) w_release_end && bt_clean);

`endif

endmodule
