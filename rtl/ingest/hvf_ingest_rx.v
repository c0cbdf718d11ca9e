module hvf_ingest_rx (
    clk,
    rst_n,
    s_axis_spec_tvalid,
    s_axis_spec_tdata,
    s_axis_spec_tlast,
    cfg_ingest_en,
    cfg_ring_base,
    cfg_beam_stride,
    cfg_ring_depth,
    cfg_active_bank,
    cfg_bank_param,
    cfg_gen_bump,
    rx_buf_wr,
    rx_buf_addr,
    rx_buf_wdata,
    wr_slot_free,
    wr_slot_free_idx,
    rx_tk_push,
    rx_tk_beam,
    rx_tk_gen,
    rx_tk_seq,
    rx_tk_gap,
    rx_tk_gap_first,
    rx_tk_ok,
    rx_tk_start,
    rx_tk_restart,
    rx_tk_bslot,
    rx_tk_rslot,
    rx_info_beam,
    rx_info_gen,
    rx_info_seq,
    rx_info_addr,
    rx_info_sbw,
    rx_info_sbcnt,
    rx_info_sbstride,
    rx_lay_depth,
    rx_expected,
    rx_started,
    rx_gen,
    rx_evt
);

  // the shared headers carry more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORDS_MAX = HVF_CH_MAX / HVF_LANES;
  localparam integer BUF_ROWS = 4;
  localparam integer BUF_ROW_W = 2;
  localparam integer BUF_DEPTH = BUF_ROWS * WORDS_MAX;
  localparam integer BUF_AW = $clog2(BUF_DEPTH);
  localparam integer WORD_W = $clog2(WORDS_MAX);
  localparam integer BEAT_W = HVF_CH_W;
  localparam integer LANE_W = 3;
  localparam integer SBW_W = 6;
  localparam integer SBS_W = 27;
  localparam integer SLOTPROD_W = HVF_DEPTH_W + SBW_W;
  localparam integer BEAM_FIELD_W = HVF_SPEC_BEAM_W;
  localparam [BUF_AW-1:0] ROW_STEP = WORDS_MAX[BUF_AW-1:0];

  localparam [1:0] PK_HDR0 = 2'd0;
  localparam [1:0] PK_HDR1 = 2'd1;
  localparam [1:0] PK_BODY = 2'd2;
  localparam [1:0] PK_SKIP = 2'd3;

  localparam [1:0] END_OK = 2'd0;
  localparam [1:0] END_SHORT = 2'd1;
  localparam [1:0] END_LONG = 2'd2;

  localparam [HVF_SEQ_W-1:0] SEQ_ONE = 1;
  localparam [BEAT_W-1:0] BEAT_ONE = 1;
  localparam [HVF_DEPTH_W-1:0] SLOT_ONE = 1;
  localparam [HVF_GEN_W-1:0] GEN_ONE = 1;

  input wire clk;
  input wire rst_n;

  // spectrum stream
  input wire s_axis_spec_tvalid;
  input wire [HVF_SPEC_W-1:0] s_axis_spec_tdata;
  input wire s_axis_spec_tlast;

  // configuration
  input wire cfg_ingest_en;
  input wire [HVF_AXI_AW-1:0] cfg_ring_base;
  input wire [HVF_AXI_AW-1:0] cfg_beam_stride;
  input wire [HVF_DEPTH_W-1:0] cfg_ring_depth;
  input wire cfg_active_bank;
  input wire [2*HVF_BP_W-1:0] cfg_bank_param;
  input wire cfg_gen_bump;

  // row buffer write port
  output wire rx_buf_wr;
  output wire [BUF_AW-1:0] rx_buf_addr;
  output wire [HVF_AXI_DW-1:0] rx_buf_wdata;

  // buffer rows released by the write engine
  input wire wr_slot_free;
  input wire [BUF_ROW_W-1:0] wr_slot_free_idx;

  // tickets, one per packet that passes the sequence rules
  output wire rx_tk_push;
  output wire [HVF_BEAM_W-1:0] rx_tk_beam;
  output wire [HVF_GEN_W-1:0] rx_tk_gen;
  output wire [HVF_SEQ_W-1:0] rx_tk_seq;
  output wire rx_tk_gap;
  output wire [HVF_SEQ_W-1:0] rx_tk_gap_first;
  output wire rx_tk_ok;
  output wire rx_tk_start;
  output wire rx_tk_restart;
  output wire [BUF_ROW_W-1:0] rx_tk_bslot;
  output wire [HVF_DEPTH_W-1:0] rx_tk_rslot;

  // row descriptors of the buffer rows, row i in slice i
  output wire [BUF_ROWS*HVF_BEAM_W-1:0] rx_info_beam;
  output wire [BUF_ROWS*HVF_GEN_W-1:0] rx_info_gen;
  output wire [BUF_ROWS*HVF_SEQ_W-1:0] rx_info_seq;
  output wire [BUF_ROWS*HVF_AXI_AW-1:0] rx_info_addr;
  output wire [BUF_ROWS*SBW_W-1:0] rx_info_sbw;
  output wire [BUF_ROWS*HVF_SBCNT_W-1:0] rx_info_sbcnt;
  output wire [BUF_ROWS*SBS_W-1:0] rx_info_sbstride;

  // receive-side beam state, read at a generation bump
  output wire [HVF_DEPTH_W-1:0] rx_lay_depth;
  output wire [HVF_BEAMS*HVF_SEQ_W-1:0] rx_expected;
  output wire [HVF_BEAMS-1:0] rx_started;
  output wire [HVF_BEAMS*HVF_GEN_W-1:0] rx_gen;

  output wire [HVF_EVT_W-1:0] rx_evt;

  integer b;

  // input register
  reg ing_in_valid_s0;
  reg ing_in_last_s0;
  reg [HVF_SPEC_W-1:0] ing_in_data_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_in_valid_s0 <= 1'b0;
      ing_in_last_s0  <= 1'b0;
    end else begin
      ing_in_valid_s0 <= s_axis_spec_tvalid;
      ing_in_last_s0  <= s_axis_spec_tvalid & s_axis_spec_tlast;
    end
  end

  // the data is taken every cycle and used only with its valid, so tvalid
  // drives two flops and not the enables of the beat
  always @(posedge clk) begin
    ing_in_data_s0 <= s_axis_spec_tdata;
  end

  // layout, latched at a generation bump
  wire [HVF_BP_W-1:0] ing_bp_active = cfg_bank_param[cfg_active_bank*HVF_BP_W+:HVF_BP_W];
  wire [HVF_SBCNT_W-1:0] ing_bp_subbands = ing_bp_active[HVF_BP_SUBBANDS_LSB+:HVF_SBCNT_W];
  wire [SBW_W-1:0] ing_bp_sbw = ing_bp_active[HVF_BP_SBCH_LSB+5+:SBW_W];
  wire [BEAT_W-1:0] ing_bp_beats = {
    {(BEAT_W - HVF_CHCNT_W + 2) {1'b0}}, ing_bp_active[HVF_BP_CHANNELS_LSB+2+:HVF_CHCNT_W-2]
  };

  reg ing_lay_valid_q;
  reg [HVF_AXI_AW-1:0] ing_lay_base_q;
  reg [HVF_AXI_AW-1:0] ing_lay_stride_q;
  reg [HVF_DEPTH_W-1:0] ing_lay_depth_q;
  reg [SBW_W-1:0] ing_lay_sbw_q;
  reg [HVF_SBCNT_W-1:0] ing_lay_sbcnt_q;
  reg [BEAT_W-1:0] ing_lay_beats_m1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_lay_valid_q    <= 1'b0;
      ing_lay_base_q     <= {HVF_AXI_AW{1'b0}};
      ing_lay_stride_q   <= {HVF_AXI_AW{1'b0}};
      ing_lay_depth_q    <= {HVF_DEPTH_W{1'b0}};
      ing_lay_sbw_q      <= {SBW_W{1'b0}};
      ing_lay_sbcnt_q    <= {HVF_SBCNT_W{1'b0}};
      ing_lay_beats_m1_q <= {BEAT_W{1'b0}};
    end else if (cfg_gen_bump) begin
      ing_lay_valid_q    <= ing_bp_active[HVF_BP_VALID_LSB];
      ing_lay_base_q     <= cfg_ring_base;
      ing_lay_stride_q   <= cfg_beam_stride;
      ing_lay_depth_q    <= cfg_ring_depth;
      ing_lay_sbw_q      <= ing_bp_sbw;
      ing_lay_sbcnt_q    <= ing_bp_subbands;
      ing_lay_beats_m1_q <= ing_bp_beats - BEAT_ONE;
    end
  end

  assign rx_lay_depth = ing_lay_depth_q;

  // packet framing
  reg [1:0] ing_pk_state_q;
  reg [BEAM_FIELD_W-1:0] ing_hdr_beam_q;
  reg ing_hdr_type_ok_q;
  reg [BEAT_W-1:0] ing_body_cnt_q;

  wire ing_beat_hdr0 = ing_in_valid_s0 & (ing_pk_state_q == PK_HDR0);
  wire ing_beat_hdr1 = ing_in_valid_s0 & (ing_pk_state_q == PK_HDR1);
  wire ing_beat_body = ing_in_valid_s0 & (ing_pk_state_q == PK_BODY);
  wire ing_beat_skip = ing_in_valid_s0 & (ing_pk_state_q == PK_SKIP);

  wire ing_hdr_ok = ing_hdr_type_ok_q & ~ing_hdr_beam_q[BEAM_FIELD_W-1] & cfg_ingest_en &
      ing_lay_valid_q;
  wire ing_accept_d0 = ing_beat_hdr1 & ~ing_in_last_s0 & ing_hdr_ok;
  wire ing_discard = (ing_beat_hdr0 & ing_in_last_s0) | (ing_beat_hdr1 & (ing_in_last_s0 |
      ~ing_hdr_ok));

  reg [BEAT_W-1:0] ing_ctx_beats_m1_q;
  wire ing_body_full = ing_body_cnt_q == ing_ctx_beats_m1_q;
  wire ing_end_now = ing_beat_body & (ing_in_last_s0 | ing_body_full);
  reg [1:0] ing_end_kind;

  always @(*) begin
    if (ing_in_last_s0 && ing_body_full) begin
      ing_end_kind = END_OK;
    end else if (ing_in_last_s0) begin
      ing_end_kind = END_SHORT;
    end else begin
      ing_end_kind = END_LONG;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_pk_state_q    <= PK_HDR0;
      ing_hdr_beam_q    <= {BEAM_FIELD_W{1'b0}};
      ing_hdr_type_ok_q <= 1'b0;
      ing_body_cnt_q    <= {BEAT_W{1'b0}};
    end else begin
      if (ing_beat_hdr0) begin
        ing_hdr_beam_q    <= ing_in_data_s0[HVF_SPEC_BEAM_LSB+:BEAM_FIELD_W];
        ing_hdr_type_ok_q <= ing_in_data_s0[HVF_SPEC_TYPE_LSB+:4] == HVF_SPEC_TYPE;
        if (!ing_in_last_s0) begin
          ing_pk_state_q <= PK_HDR1;
        end
      end
      if (ing_beat_hdr1) begin
        ing_body_cnt_q <= {BEAT_W{1'b0}};
        if (ing_in_last_s0) begin
          ing_pk_state_q <= PK_HDR0;
        end else if (ing_hdr_ok) begin
          ing_pk_state_q <= PK_BODY;
        end else begin
          ing_pk_state_q <= PK_SKIP;
        end
      end
      if (ing_beat_body) begin
        ing_body_cnt_q <= ing_body_cnt_q + BEAT_ONE;
        if (ing_in_last_s0) begin
          ing_pk_state_q <= PK_HDR0;
        end else if (ing_body_full) begin
          ing_pk_state_q <= PK_SKIP;
        end
      end
      if (ing_beat_skip && ing_in_last_s0) begin
        ing_pk_state_q <= PK_HDR0;
      end
    end
  end

  // receive-side beam state
  reg [HVF_SEQ_W-1:0] ing_exp_q[0:HVF_BEAMS-1];
  reg [HVF_DEPTH_W-1:0] ing_eslot_q[0:HVF_BEAMS-1];
  reg [HVF_SEQ_W-1:0] ing_rpt_q[0:HVF_BEAMS-1];
  reg [HVF_BEAMS-1:0] ing_rpt_valid_q;
  reg [HVF_BEAMS-1:0] ing_started_q;
  reg [HVF_GEN_W-1:0] ing_gen_q[0:HVF_BEAMS-1];

  // decision, stage 1: read the beam
  wire [HVF_BEAM_W-1:0] ing_beam_d0 = ing_hdr_beam_q[HVF_BEAM_W-1:0];

  reg ing_dec_valid_d1;
  reg [HVF_BEAM_W-1:0] ing_dec_beam_d1;
  reg [HVF_SEQ_W-1:0] ing_dec_seq_d1;
  reg [HVF_SEQ_W-1:0] ing_dec_exp_d1;
  reg [HVF_DEPTH_W-1:0] ing_dec_eslot_d1;
  reg [HVF_SEQ_W-1:0] ing_dec_rpt_d1;
  reg ing_dec_rpt_valid_d1;
  reg ing_dec_started_d1;
  reg ing_dec_bump_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_dec_valid_d1 <= 1'b0;
    end else begin
      ing_dec_valid_d1 <= ing_accept_d0;
    end
  end

  always @(posedge clk) begin
    if (ing_accept_d0) begin
      ing_dec_beam_d1      <= ing_beam_d0;
      ing_dec_seq_d1       <= ing_in_data_s0;
      ing_dec_exp_d1       <= ing_exp_q[ing_beam_d0];
      ing_dec_eslot_d1     <= ing_eslot_q[ing_beam_d0];
      ing_dec_rpt_d1       <= ing_rpt_q[ing_beam_d0];
      ing_dec_rpt_valid_d1 <= ing_rpt_valid_q[ing_beam_d0];
      ing_dec_started_d1   <= ing_started_q[ing_beam_d0];
      ing_dec_bump_d1      <= cfg_gen_bump;
    end
  end

  // decision, stage 2: distance to expected
  reg ing_dec_valid_d2;
  reg [HVF_BEAM_W-1:0] ing_dec_beam_d2;
  reg [HVF_SEQ_W-1:0] ing_dec_seq_d2;
  reg [HVF_SEQ_W-1:0] ing_dec_seq_p1_d2;
  reg [HVF_SEQ_W-1:0] ing_dec_exp_d2;
  reg [HVF_SEQ_W-1:0] ing_dec_diff_d2;
  reg [HVF_DEPTH_W-1:0] ing_dec_eslot_d2;
  reg ing_dec_rpt_hit_d2;
  reg ing_dec_started_d2;
  reg ing_dec_bump_d2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_dec_valid_d2 <= 1'b0;
    end else begin
      ing_dec_valid_d2 <= ing_dec_valid_d1;
    end
  end

  always @(posedge clk) begin
    if (ing_dec_valid_d1) begin
      ing_dec_beam_d2    <= ing_dec_beam_d1;
      ing_dec_seq_d2     <= ing_dec_seq_d1;
      ing_dec_seq_p1_d2  <= ing_dec_seq_d1 + SEQ_ONE;
      ing_dec_exp_d2     <= ing_dec_exp_d1;
      ing_dec_diff_d2    <= ing_dec_seq_d1 - ing_dec_exp_d1;
      ing_dec_eslot_d2   <= ing_dec_eslot_d1;
      ing_dec_rpt_hit_d2 <= ing_dec_rpt_valid_d1 & (ing_dec_seq_d1 == ing_dec_rpt_d1);
      ing_dec_started_d2 <= ing_dec_started_d1;
      ing_dec_bump_d2    <= ing_dec_bump_d1 | cfg_gen_bump;
    end
  end

  // decision, stage 3: sequence rules and buffer row
  reg [BUF_ROWS-1:0] ing_buf_busy_q;

  // a bump after the beam was read restarts the slot count of the new generation
  wire [HVF_DEPTH_W-1:0] ing_dec_eslot = ing_dec_bump_d2 ? {HVF_DEPTH_W{1'b0}} : ing_dec_eslot_d2;
  wire [HVF_DEPTH_W-1:0] ing_dec_dist = ing_dec_diff_d2[HVF_DEPTH_W-1:0];
  wire ing_dec_in_window = ing_dec_started_d2 & ~ing_dec_diff_d2[HVF_SEQ_W-1] &
      (ing_dec_diff_d2[HVF_SEQ_W-2:HVF_DEPTH_W] == {(HVF_SEQ_W - HVF_DEPTH_W - 1) {1'b0}}) &
      (ing_dec_dist < ing_lay_depth_q);
  wire ing_dec_start = ~ing_dec_started_d2;
  wire ing_dec_restart = ing_dec_started_d2 & ~ing_dec_in_window & ing_dec_rpt_hit_d2;
  wire ing_dec_drop = ing_dec_started_d2 & ~ing_dec_in_window & ~ing_dec_rpt_hit_d2;
  wire ing_dec_take = ~ing_dec_drop;
  wire ing_dec_gap = ing_dec_in_window & (ing_dec_dist != {HVF_DEPTH_W{1'b0}});

  // ring slot of the row and of the next expected row, without a divide
  wire [HVF_DEPTH_W:0] ing_dec_sum0 = {1'b0, ing_dec_eslot} + {1'b0, ing_dec_dist};
  wire [HVF_DEPTH_W:0] ing_dec_sum1 = {1'b0, ing_dec_eslot} + {1'b0, ing_dec_dist} + 1'b1;
  wire [HVF_DEPTH_W+1:0] ing_dec_wrap0 = {1'b0, ing_dec_sum0} - {2'b0, ing_lay_depth_q};
  wire [HVF_DEPTH_W+1:0] ing_dec_wrap1 = {1'b0, ing_dec_sum1} - {2'b0, ing_lay_depth_q};
  wire [HVF_DEPTH_W-1:0] ing_dec_slot_win = ing_dec_wrap0[HVF_DEPTH_W+1] ?
      ing_dec_sum0[HVF_DEPTH_W-1:0] : ing_dec_wrap0[HVF_DEPTH_W-1:0];
  wire [HVF_DEPTH_W-1:0] ing_dec_next_win = ing_dec_wrap1[HVF_DEPTH_W+1] ?
      ing_dec_sum1[HVF_DEPTH_W-1:0] : ing_dec_wrap1[HVF_DEPTH_W-1:0];
  wire [HVF_DEPTH_W-1:0] ing_dec_slot = ing_dec_in_window ? ing_dec_slot_win : {HVF_DEPTH_W{1'b0}};
  wire [HVF_DEPTH_W-1:0] ing_dec_next_slot = ing_dec_in_window ? ing_dec_next_win : SLOT_ONE;

  reg [BUF_ROW_W-1:0] ing_buf_pick;
  always @(*) begin
    ing_buf_pick = {BUF_ROW_W{1'b0}};
    for (b = BUF_ROWS - 1; b >= 0; b = b - 1) begin
      if (!ing_buf_busy_q[b]) begin
        ing_buf_pick = b[BUF_ROW_W-1:0];
      end
    end
  end

  wire ing_buf_any = ~&ing_buf_busy_q;
  wire ing_dec_fire = ing_dec_valid_d2 & ing_dec_take;
  wire ing_dec_buffered = ing_dec_fire & ing_buf_any;
  wire ing_dec_nobuf = ing_dec_fire & ~ing_buf_any;
  wire [HVF_GEN_W-1:0] ing_dec_gen = ing_gen_q[ing_dec_beam_d2] +
      {{(HVF_GEN_W - 1) {1'b0}}, ing_dec_restart};

  // beam state update; a bump in the decision cycle applies after it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < HVF_BEAMS; b = b + 1) begin
        ing_exp_q[b]   <= {HVF_SEQ_W{1'b0}};
        ing_eslot_q[b] <= {HVF_DEPTH_W{1'b0}};
        ing_rpt_q[b]   <= {HVF_SEQ_W{1'b0}};
        ing_gen_q[b]   <= {HVF_GEN_W{1'b0}};
      end
      ing_rpt_valid_q <= {HVF_BEAMS{1'b0}};
      ing_started_q   <= {HVF_BEAMS{1'b0}};
    end else begin
      for (b = 0; b < HVF_BEAMS; b = b + 1) begin
        if (ing_dec_valid_d2 && ing_dec_beam_d2 == b[HVF_BEAM_W-1:0]) begin
          if (ing_dec_take) begin
            ing_exp_q[b]       <= ing_dec_seq_p1_d2;
            ing_rpt_valid_q[b] <= 1'b0;
            ing_started_q[b]   <= 1'b1;
          end else begin
            ing_rpt_q[b]       <= ing_dec_seq_p1_d2;
            ing_rpt_valid_q[b] <= 1'b1;
          end
        end
        if (cfg_gen_bump) begin
          ing_eslot_q[b] <= {HVF_DEPTH_W{1'b0}};
        end else if (ing_dec_fire && ing_dec_beam_d2 == b[HVF_BEAM_W-1:0]) begin
          ing_eslot_q[b] <= ing_dec_next_slot;
        end
        if (ing_dec_fire && ing_dec_beam_d2 == b[HVF_BEAM_W-1:0]) begin
          ing_gen_q[b] <= ing_dec_gen + {{(HVF_GEN_W - 1) {1'b0}}, cfg_gen_bump};
        end else if (cfg_gen_bump) begin
          ing_gen_q[b] <= ing_gen_q[b] + GEN_ONE;
        end
      end
    end
  end

  // packet context, held until the next decision
  reg ing_ctx_buf_q;
  reg ing_ctx_nobuf_q;
  reg [BUF_ROW_W-1:0] ing_ctx_bslot_q;
  reg [HVF_BEAM_W-1:0] ing_ctx_beam_q;
  reg [HVF_GEN_W-1:0] ing_ctx_gen_q;
  reg [HVF_SEQ_W-1:0] ing_ctx_seq_q;
  reg ing_ctx_gap_q;
  reg [HVF_SEQ_W-1:0] ing_ctx_gap_first_q;
  reg ing_ctx_start_q;
  reg ing_ctx_restart_q;
  reg [HVF_DEPTH_W-1:0] ing_ctx_rslot_q;
  reg [HVF_AXI_AW-1:0] ing_ctx_base_q;
  reg [HVF_AXI_AW-1:0] ing_ctx_stride_q;
  reg [SBW_W-1:0] ing_ctx_sbw_q;
  reg [HVF_SBCNT_W-1:0] ing_ctx_sbcnt_q;
  reg [HVF_DEPTH_W-1:0] ing_ctx_depth_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_ctx_buf_q      <= 1'b0;
      ing_ctx_nobuf_q    <= 1'b0;
      ing_ctx_beats_m1_q <= {BEAT_W{1'b1}};
    end else begin
      ing_ctx_nobuf_q <= ing_dec_nobuf;
      if (ing_dec_valid_d2) begin
        ing_ctx_buf_q      <= ing_dec_buffered;
        ing_ctx_beats_m1_q <= ing_lay_beats_m1_q;
      end
    end
  end

  always @(posedge clk) begin
    if (ing_dec_valid_d2) begin
      ing_ctx_bslot_q     <= ing_buf_pick;
      ing_ctx_beam_q      <= ing_dec_beam_d2;
      ing_ctx_gen_q       <= ing_dec_gen;
      ing_ctx_seq_q       <= ing_dec_seq_d2;
      ing_ctx_gap_q       <= ing_dec_gap;
      ing_ctx_gap_first_q <= ing_dec_exp_d2;
      ing_ctx_start_q     <= ing_dec_start;
      ing_ctx_restart_q   <= ing_dec_restart;
      ing_ctx_rslot_q     <= ing_dec_slot;
      ing_ctx_base_q      <= ing_lay_base_q;
      ing_ctx_stride_q    <= ing_lay_stride_q;
      ing_ctx_sbw_q       <= ing_lay_sbw_q;
      ing_ctx_sbcnt_q     <= ing_lay_sbcnt_q;
      ing_ctx_depth_q     <= ing_lay_depth_q;
    end
  end

  // row address: base + beam * stride + slot * channels per subband, the beam product in two halves
  reg ing_adr_valid_d4;
  reg ing_adr_valid_d5;
  reg [HVF_AXI_AW-1:0] ing_adr_beam_lo_d4;
  reg [HVF_AXI_AW-4:0] ing_adr_beam_hi_d4;
  reg [SLOTPROD_W-1:0] ing_adr_slot_off_d4;
  reg [SLOTPROD_W-1:0] ing_adr_sbstride_d4;
  reg [HVF_AXI_AW-1:0] ing_adr_addr_d5;

  reg ing_adr_go_q;
  wire ing_adr_start_d3 = ing_adr_go_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_adr_go_q     <= 1'b0;
      ing_adr_valid_d4 <= 1'b0;
      ing_adr_valid_d5 <= 1'b0;
    end else begin
      ing_adr_go_q     <= ing_dec_buffered;
      ing_adr_valid_d4 <= ing_adr_start_d3;
      ing_adr_valid_d5 <= ing_adr_valid_d4;
    end
  end

  always @(posedge clk) begin
    if (ing_adr_start_d3) begin
      ing_adr_beam_lo_d4  <= ing_ctx_stride_q * ing_ctx_beam_q[2:0];
      ing_adr_beam_hi_d4  <= ing_ctx_stride_q[HVF_AXI_AW-4:0] * ing_ctx_beam_q[HVF_BEAM_W-1:3];
      ing_adr_slot_off_d4 <= ing_ctx_rslot_q * ing_ctx_sbw_q;
      ing_adr_sbstride_d4 <= ing_ctx_depth_q * ing_ctx_sbw_q;
    end
    if (ing_adr_valid_d4) begin
      ing_adr_addr_d5 <= ing_ctx_base_q + ing_adr_beam_lo_d4 + {ing_adr_beam_hi_d4, 3'b0} +
          {{(HVF_AXI_AW - SLOTPROD_W - 5) {1'b0}}, ing_adr_slot_off_d4, 5'b0};
    end
  end

  // row descriptors
  reg [HVF_BEAM_W-1:0] ing_info_beam_q[0:BUF_ROWS-1];
  reg [HVF_GEN_W-1:0] ing_info_gen_q[0:BUF_ROWS-1];
  reg [HVF_SEQ_W-1:0] ing_info_seq_q[0:BUF_ROWS-1];
  reg [HVF_AXI_AW-1:0] ing_info_addr_q[0:BUF_ROWS-1];
  reg [SBW_W-1:0] ing_info_sbw_q[0:BUF_ROWS-1];
  reg [HVF_SBCNT_W-1:0] ing_info_sbcnt_q[0:BUF_ROWS-1];
  reg [SBS_W-1:0] ing_info_sbstride_q[0:BUF_ROWS-1];

  always @(posedge clk) begin
    if (ing_adr_valid_d5) begin
      ing_info_beam_q[ing_ctx_bslot_q]     <= ing_ctx_beam_q;
      ing_info_gen_q[ing_ctx_bslot_q]      <= ing_ctx_gen_q;
      ing_info_seq_q[ing_ctx_bslot_q]      <= ing_ctx_seq_q;
      ing_info_addr_q[ing_ctx_bslot_q]     <= ing_adr_addr_d5;
      ing_info_sbw_q[ing_ctx_bslot_q]      <= ing_ctx_sbw_q;
      ing_info_sbcnt_q[ing_ctx_bslot_q]    <= ing_ctx_sbcnt_q;
      ing_info_sbstride_q[ing_ctx_bslot_q] <= {ing_adr_sbstride_d4, 5'b0};
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < BUF_ROWS; slot = slot + 1) begin : g_info
      assign rx_info_beam[slot*HVF_BEAM_W+:HVF_BEAM_W] = ing_info_beam_q[slot];
      assign rx_info_gen[slot*HVF_GEN_W+:HVF_GEN_W] = ing_info_gen_q[slot];
      assign rx_info_seq[slot*HVF_SEQ_W+:HVF_SEQ_W] = ing_info_seq_q[slot];
      assign rx_info_addr[slot*HVF_AXI_AW+:HVF_AXI_AW] = ing_info_addr_q[slot];
      assign rx_info_sbw[slot*SBW_W+:SBW_W] = ing_info_sbw_q[slot];
      assign rx_info_sbcnt[slot*HVF_SBCNT_W+:HVF_SBCNT_W] = ing_info_sbcnt_q[slot];
      assign rx_info_sbstride[slot*SBS_W+:SBS_W] = ing_info_sbstride_q[slot];
    end
  endgenerate

  // gathering, eight beats to a word
  reg [HVF_AXI_DW-HVF_SPEC_W-1:0] ing_gather_q;
  reg ing_bw_valid_q;
  reg [BUF_AW-1:0] ing_bw_addr_q;
  reg [HVF_AXI_DW-1:0] ing_bw_data_q;

  wire [LANE_W-1:0] ing_lane = ing_body_cnt_q[LANE_W-1:0];
  wire [WORD_W-1:0] ing_word = ing_body_cnt_q[LANE_W+:WORD_W];
  wire ing_word_done = ing_beat_body & (&ing_lane);
  wire [BUF_AW-1:0] ing_row_base = {{(BUF_AW - BUF_ROW_W) {1'b0}}, ing_ctx_bslot_q} * ROW_STEP;

  always @(posedge clk) begin
    if (ing_beat_body) begin
      ing_gather_q[ing_lane*HVF_SPEC_W+:HVF_SPEC_W] <= ing_in_data_s0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_bw_valid_q <= 1'b0;
    end else begin
      ing_bw_valid_q <= ing_word_done & ing_ctx_buf_q;
    end
  end

  always @(posedge clk) begin
    if (ing_word_done) begin
      ing_bw_addr_q <= ing_row_base + {{(BUF_AW - WORD_W) {1'b0}}, ing_word};
      ing_bw_data_q <= {ing_in_data_s0, ing_gather_q};
    end
  end

  assign rx_buf_wr = ing_bw_valid_q;
  assign rx_buf_addr = ing_bw_addr_q;
  assign rx_buf_wdata = ing_bw_data_q;

  // packet end, taken two cycles later so that the decision is known
  reg ing_end_valid_e1;
  reg [1:0] ing_end_kind_e1;
  reg ing_end_valid_e2;
  reg [1:0] ing_end_kind_e2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_end_valid_e1 <= 1'b0;
      ing_end_kind_e1  <= END_OK;
      ing_end_valid_e2 <= 1'b0;
      ing_end_kind_e2  <= END_OK;
    end else begin
      ing_end_valid_e1 <= ing_end_now;
      ing_end_kind_e1  <= ing_end_kind;
      ing_end_valid_e2 <= ing_end_valid_e1;
      ing_end_kind_e2  <= ing_end_kind_e1;
    end
  end

  wire ing_end_row = ing_end_valid_e2 & ing_ctx_buf_q;
  wire ing_end_good = ing_end_row & (ing_end_kind_e2 == END_OK);
  wire ing_end_short = ing_end_row & (ing_end_kind_e2 == END_SHORT);
  wire ing_end_long = ing_end_row & (ing_end_kind_e2 == END_LONG);

  // buffer rows
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_buf_busy_q <= {BUF_ROWS{1'b0}};
    end else begin
      for (b = 0; b < BUF_ROWS; b = b + 1) begin
        if (ing_dec_buffered && ing_buf_pick == b[BUF_ROW_W-1:0]) begin
          ing_buf_busy_q[b] <= 1'b1;
        end else if ((ing_end_short || ing_end_long) && ing_ctx_bslot_q == b[BUF_ROW_W-1:0]) begin
          ing_buf_busy_q[b] <= 1'b0;
        end else if (wr_slot_free && wr_slot_free_idx == b[BUF_ROW_W-1:0]) begin
          ing_buf_busy_q[b] <= 1'b0;
        end
      end
    end
  end

  // tickets
  assign rx_tk_push = ing_ctx_nobuf_q | ing_end_row;
  assign rx_tk_beam = ing_ctx_beam_q;
  assign rx_tk_gen = ing_ctx_gen_q;
  assign rx_tk_seq = ing_ctx_seq_q;
  assign rx_tk_gap = ing_ctx_gap_q;
  assign rx_tk_gap_first = ing_ctx_gap_first_q;
  assign rx_tk_ok = ing_end_good;
  assign rx_tk_start = ing_ctx_start_q;
  assign rx_tk_restart = ing_ctx_restart_q;
  assign rx_tk_bslot = ing_ctx_bslot_q;
  assign rx_tk_rslot = ing_ctx_rslot_q;

  // state seen by a bump
  generate
    for (slot = 0; slot < HVF_BEAMS; slot = slot + 1) begin : g_beam_out
      assign rx_expected[slot*HVF_SEQ_W+:HVF_SEQ_W] = ing_exp_q[slot];
      assign rx_gen[slot*HVF_GEN_W+:HVF_GEN_W] = ing_gen_q[slot];
    end
  endgenerate
  assign rx_started = ing_started_q;

  // events
  reg [HVF_EVT_W-1:0] ing_evt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_evt_q <= {HVF_EVT_W{1'b0}};
    end else begin
      ing_evt_q <= {HVF_EVT_W{1'b0}};
      ing_evt_q[HVF_EVT_PKT_DISCARD] <= ing_discard;
      ing_evt_q[HVF_EVT_PKT_SHORT] <= ing_end_short;
      ing_evt_q[HVF_EVT_PKT_LONG] <= ing_end_long;
      ing_evt_q[HVF_EVT_PKT_NOBUF] <= ing_dec_nobuf;
      ing_evt_q[HVF_EVT_PKT_BACKWARD] <= ing_dec_valid_d2 & ing_dec_drop;
      ing_evt_q[HVF_EVT_RESTART] <= ing_dec_valid_d2 & ing_dec_restart;
    end
  end

  assign rx_evt = ing_evt_q;

endmodule
