module hvf_cand_intake (
    clk,
    rst_n,
    s_axis_cand_tvalid,
    s_axis_cand_tready,
    s_axis_cand_tdata,
    cfg_enable,
    cfg_active_valid,
    cfg_active_bank,
    cfg_bank_param,
    cfg_bank_win,
    cfg_ring_depth,
    cfg_margin,
    cfg_intake_hold,
    drop_full,
    ev_valid,
    ev_beam,
    ev_started,
    ev_gen,
    ev_gen_start,
    ev_committed,
    ev_oldest_margin,
    rv_started,
    rv_committed,
    rv_oldest,
    rv_gen_start,
    rv_gen,
    cnd_ref_take,
    cand_fire,
    out_valid,
    out_ready,
    out_beam,
    out_seq,
    out_dm,
    out_wcode,
    out_tag,
    out_snr,
    out_bank,
    out_active,
    out_gen,
    out_first,
    out_last,
    out_reason,
    out_gen_fail,
    out_expired,
    out_future,
    out_ready_now
);

  `include "hvf_params.vh"
  `include "hvf_defs.vh"

  input wire clk;
  input wire rst_n;

  // candidate stream
  input wire s_axis_cand_tvalid;
  output wire s_axis_cand_tready;
  /* verilator lint_off UNUSEDSIGNAL */
  // bits 63:58 and 127:96 are reserved
  input wire [HVF_CAND_W-1:0] s_axis_cand_tdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // configuration
  input wire cfg_enable;
  input wire cfg_active_valid;
  input wire cfg_active_bank;
  input wire [2*HVF_BP_W-1:0] cfg_bank_param;
  input wire [2*HVF_WCODES*HVF_WENT_W-1:0] cfg_bank_win;
  input wire [HVF_DEPTH_W-1:0] cfg_ring_depth;
  input wire [15:0] cfg_margin;
  input wire cfg_intake_hold;
  input wire drop_full;

  // registered ring event
  input wire ev_valid;
  input wire [HVF_BEAM_W-1:0] ev_beam;
  input wire ev_started;
  input wire [HVF_GEN_W-1:0] ev_gen;
  input wire [HVF_SEQ_W-1:0] ev_gen_start;
  input wire [HVF_SEQ_W-1:0] ev_committed;
  input wire [HVF_SEQ_W-1:0] ev_oldest_margin;

  // ring view
  input wire [HVF_BEAMS-1:0] rv_started;
  input wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_committed;
  input wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_oldest;
  input wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_gen_start;
  input wire [HVF_BEAMS*HVF_GEN_W-1:0] rv_gen;

  output wire cnd_ref_take;
  output wire cand_fire;

  // checked candidate
  output wire out_valid;
  input wire out_ready;
  output wire [HVF_CAND_BEAM_W-1:0] out_beam;
  output wire [HVF_SEQ_W-1:0] out_seq;
  output wire [HVF_DM_W-1:0] out_dm;
  output wire [HVF_WCODE_W-1:0] out_wcode;
  output wire [HVF_TAG_W-1:0] out_tag;
  output wire [HVF_SNR_W-1:0] out_snr;
  output wire out_bank;
  output wire out_active;
  output wire [HVF_GEN_W-1:0] out_gen;
  output wire [HVF_SEQ_W-1:0] out_first;
  output wire [HVF_SEQ_W-1:0] out_last;
  output wire [HVF_REASON_W-1:0] out_reason;
  output wire out_gen_fail;
  output wire out_expired;
  output wire out_future;
  output wire out_ready_now;

  localparam integer STAGES = 7;
  localparam integer CMAX_SPLIT = HVF_CONST_W / 3;
  localparam integer PART_W = HVF_DM_W + CMAX_SPLIT;
  localparam integer PROD_W = HVF_DM_W + HVF_CONST_W;
  localparam integer DMAX_W = PROD_W - HVF_CONST_FRAC;
  localparam integer SPAN_W = DMAX_W + 2;
  localparam integer LIMIT_W = HVF_DEPTH_W + 2;
  localparam integer WSUM_W = ((HVF_WIN_W > HVF_GUARD_W) ? HVF_WIN_W : HVF_GUARD_W) + 3;
  localparam integer WPAD_W = WSUM_W - HVF_WIN_W;
  localparam integer GPAD_W = WSUM_W - HVF_GUARD_W;
  localparam integer TPROD_W = HVF_WIN_W + HVF_SCALE_W;
  localparam integer XMAX_W = TPROD_W - HVF_SCALE_FRAC;
  localparam [PROD_W-1:0] ROUND_HALF = {{(PROD_W - 1) {1'b0}}, 1'b1} << (HVF_CONST_FRAC - 1);
  localparam integer FINE_LSB = HVF_CONST_FRAC - HVF_DFRAC_W;
  localparam [PROD_W-1:0] ROUND_FINE = {{(PROD_W - 1) {1'b0}}, 1'b1} << (FINE_LSB - 1);
  localparam [HVF_WIN_W-1:0] WIN_MAX = HVF_WIN_MAX[HVF_WIN_W-1:0];
  localparam [1:0] GAP_CYCLES = 2'd3;
  localparam integer SKID_W = HVF_SNR_W + HVF_TAG_W + HVF_WCODE_W + HVF_DM_W + HVF_SEQ_W +
      HVF_CAND_BEAM_W + 3;

  // stage valids, a stage loads when it is empty or moves on
  reg  [STAGES:1] cand_valid_q;
  wire [STAGES:1] cand_load;

  assign cand_load[STAGES] = ~cand_valid_q[STAGES] | out_ready;
  genvar stage;
  generate
    for (stage = 1; stage < STAGES; stage = stage + 1) begin : g_load
      assign cand_load[stage] = ~cand_valid_q[stage] | cand_load[stage+1];
    end
  endgenerate

  // intake, at most one candidate every fourth cycle
  reg cand_tready_q;
  reg [1:0] cand_gap_q;
  reg cand_skid_valid_q;
  reg [SKID_W-1:0] cand_skid_q;

  assign s_axis_cand_tready = cand_tready_q;
  assign cand_fire = s_axis_cand_tvalid & cand_tready_q;
  assign cnd_ref_take = cand_fire & cfg_active_valid;

  // the bank and enables are latched with the beat, also when it waits in the skid register
  wire [SKID_W-1:0] cand_port_s0 = {
    cfg_enable,
    cfg_active_valid,
    cfg_active_bank,
    s_axis_cand_tdata[HVF_CAND_SNR_LSB+:HVF_SNR_W],
    s_axis_cand_tdata[HVF_CAND_TAG_LSB+:HVF_TAG_W],
    s_axis_cand_tdata[HVF_CAND_WCODE_LSB+:HVF_WCODE_W],
    s_axis_cand_tdata[HVF_CAND_DM_LSB+:HVF_DM_W],
    s_axis_cand_tdata[HVF_CAND_SEQ_LSB+:HVF_SEQ_W],
    s_axis_cand_tdata[HVF_CAND_BEAM_LSB+:HVF_CAND_BEAM_W]
  };
  wire [SKID_W-1:0] cand_in_s0 = cand_skid_valid_q ? cand_skid_q : cand_port_s0;

  // tready follows the full flag and the hold a cycle late. A beat taken in the first cycle of a
  // hold, or while stage 1 is stuck, waits in the skid register, and during a hold it waits for
  // the new ring pointers before its checks.
  wire cand_offer_s0 = cand_skid_valid_q | cand_fire;
  wire cand_enter_s0 = cand_offer_s0 & cand_load[1] & ~cfg_intake_hold;
  wire cand_skid_next = cand_offer_s0 & ~cand_enter_s0;
  wire [1:0] cand_gap_next = cand_fire ? GAP_CYCLES :
      (cand_gap_q != 2'd0) ? cand_gap_q - 2'd1 : 2'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_tready_q     <= 1'b0;
      cand_gap_q        <= 2'd0;
      cand_skid_valid_q <= 1'b0;
    end else begin
      cand_tready_q <= (cand_gap_next == 2'd0) & ~cand_skid_next & ~drop_full & ~cfg_intake_hold;
      cand_gap_q <= cand_gap_next;
      cand_skid_valid_q <= cand_skid_next;
    end
  end

  // the skid register follows the port while it is empty, so tvalid does not
  // reach its enables
  always @(posedge clk) begin
    if (!cand_skid_valid_q) begin
      cand_skid_q <= cand_port_s0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= {STAGES{1'b0}};
    end else begin
      if (cand_load[1]) begin
        cand_valid_q[1] <= cand_enter_s0;
      end
      if (cand_load[2]) begin
        cand_valid_q[2] <= cand_valid_q[1];
      end
      if (cand_load[3]) begin
        cand_valid_q[3] <= cand_valid_q[2];
      end
      if (cand_load[4]) begin
        cand_valid_q[4] <= cand_valid_q[3];
      end
      if (cand_load[5]) begin
        cand_valid_q[5] <= cand_valid_q[4];
      end
      if (cand_load[6]) begin
        cand_valid_q[6] <= cand_valid_q[5];
      end
      if (cand_load[7]) begin
        cand_valid_q[7] <= cand_valid_q[6];
      end
    end
  end

  // stage 1: candidate fields and the latched bank
  reg [HVF_CAND_BEAM_W-1:0] cand_beam_s1;
  reg [HVF_SEQ_W-1:0] cand_seq_s1;
  reg [HVF_DM_W-1:0] cand_dm_s1;
  reg [HVF_WCODE_W-1:0] cand_wcode_s1;
  reg [HVF_TAG_W-1:0] cand_tag_s1;
  reg [HVF_SNR_W-1:0] cand_snr_s1;
  reg cand_bank_s1;
  reg cand_active_s1;
  reg cand_enable_s1;

  always @(posedge clk) begin
    if (cand_load[1]) begin
      {cand_enable_s1, cand_active_s1, cand_bank_s1, cand_snr_s1, cand_tag_s1, cand_wcode_s1,
       cand_dm_s1, cand_seq_s1, cand_beam_s1} <= cand_in_s0;
    end
  end

  // bank parameters and window entry
  wire [HVF_CONST_W-1:0] cand_cmax_s1 =
      cfg_bank_param[cand_bank_s1*HVF_BP_W+HVF_BP_CMAX_LSB+:HVF_CONST_W];
  wire cand_linear_s1 = cfg_bank_param[cand_bank_s1*HVF_BP_W+HVF_BP_DMODE_LSB];
  wire [HVF_WENT_W-1:0] cand_win_s1 = cfg_bank_win[{cand_bank_s1, cand_wcode_s1}*HVF_WENT_W+:HVF_WENT_W];
  wire [HVF_WIN_W-1:0] cand_on_s1 = cand_win_s1[HVF_WENT_ON_LSB+:HVF_WIN_W];
  wire [HVF_WIN_W-1:0] cand_pre_s1 = cand_win_s1[HVF_WENT_PRE_LSB+:HVF_WIN_W];
  wire [HVF_WIN_W-1:0] cand_post_s1 = cand_win_s1[HVF_WENT_POST_LSB+:HVF_WIN_W];
  wire [HVF_GUARD_W-1:0] cand_guard_s1 = cand_win_s1[HVF_WENT_GUARD_LSB+:HVF_GUARD_W];
  wire [HVF_WIN_W-1:0] cand_tail_s1 = cand_win_s1[HVF_WENT_TAIL_LSB+:HVF_WIN_W];
  wire [HVF_SCALE_W-1:0] cand_smax_s1 =
      cfg_bank_param[cand_bank_s1*HVF_BP_W+HVF_BP_SMAX_LSB+:HVF_SCALE_W];
  wire [WSUM_W-1:0] cand_flank_s1 = {{WPAD_W{1'b0}}, cand_pre_s1} + {{WPAD_W{1'b0}}, cand_post_s1};
  wire cand_win_ok_s1 = (cand_on_s1 != {HVF_WIN_W{1'b0}}) & (cand_on_s1 <= WIN_MAX) &
      (cand_pre_s1 <= WIN_MAX) & (cand_post_s1 <= WIN_MAX) & (cand_flank_s1 >= 2);

  // stage 2: multiplier inputs and window sums
  reg [HVF_CAND_BEAM_W-1:0] cand_beam_s2;
  reg [HVF_SEQ_W-1:0] cand_seq_s2;
  reg [HVF_DM_W-1:0] cand_dm_s2;
  reg [HVF_WCODE_W-1:0] cand_wcode_s2;
  reg [HVF_TAG_W-1:0] cand_tag_s2;
  reg [HVF_SNR_W-1:0] cand_snr_s2;
  reg cand_bank_s2;
  reg cand_active_s2;
  reg [HVF_REASON_W-1:0] cand_reason_s2;
  reg [HVF_CONST_W-1:0] cand_cmax_s2;
  reg cand_linear_s2;
  reg [WSUM_W-1:0] cand_before_s2;
  reg [WSUM_W-1:0] cand_after_s2;
  reg [WSUM_W-1:0] cand_total_s2;
  reg [HVF_WIN_W-1:0] cand_tail_s2;
  reg [HVF_SCALE_W-1:0] cand_smax_s2;

  always @(posedge clk) begin
    if (cand_load[2]) begin
      cand_beam_s2   <= cand_beam_s1;
      cand_seq_s2    <= cand_seq_s1;
      cand_dm_s2     <= cand_dm_s1;
      cand_wcode_s2  <= cand_wcode_s1;
      cand_tag_s2    <= cand_tag_s1;
      cand_snr_s2    <= cand_snr_s1;
      cand_bank_s2   <= cand_bank_s1;
      cand_active_s2 <= cand_active_s1;
      if (!cand_enable_s1 || !cand_active_s1) begin
        cand_reason_s2 <= HVF_DROP_DISABLED;
      end else if (cand_beam_s1[HVF_CAND_BEAM_W-1] || !cand_win_ok_s1) begin
        cand_reason_s2 <= HVF_DROP_BAD_PARAM;
      end else begin
        cand_reason_s2 <= HVF_DROP_NONE;
      end
      cand_cmax_s2 <= cand_cmax_s1;
      cand_linear_s2 <= cand_linear_s1;
      cand_tail_s2 <= cand_tail_s1;
      cand_smax_s2 <= cand_smax_s1;
      cand_before_s2 <= {{WPAD_W{1'b0}}, cand_pre_s1} + {{GPAD_W{1'b0}}, cand_guard_s1};

      // linear mode reads one row more after the on-pulse window
      cand_after_s2 <= {{WPAD_W{1'b0}}, cand_on_s1} + {{GPAD_W{1'b0}}, cand_guard_s1} +
          {{WPAD_W{1'b0}}, cand_post_s1} - {{(WSUM_W - 1) {1'b0}}, ~cand_linear_s1};
      cand_total_s2 <= cand_flank_s1 + {{WPAD_W{1'b0}}, cand_on_s1} +
          {{(GPAD_W - 1) {1'b0}}, cand_guard_s1, cand_linear_s1};
    end
  end

  // stage 3: partial products of m * C_MAX, and TAIL * SCALE_max
  reg [HVF_CAND_BEAM_W-1:0] cand_beam_s3;
  reg [HVF_SEQ_W-1:0] cand_seq_s3;
  reg [HVF_DM_W-1:0] cand_dm_s3;
  reg [HVF_WCODE_W-1:0] cand_wcode_s3;
  reg [HVF_TAG_W-1:0] cand_tag_s3;
  reg [HVF_SNR_W-1:0] cand_snr_s3;
  reg cand_bank_s3;
  reg cand_active_s3;
  reg [HVF_REASON_W-1:0] cand_reason_s3;
  reg [WSUM_W-1:0] cand_before_s3;
  reg [WSUM_W-1:0] cand_after_s3;
  reg [WSUM_W-1:0] cand_total_s3;
  reg [PART_W-1:0] cand_part_low_s3;
  reg [PART_W-1:0] cand_part_mid_s3;
  reg [PART_W-1:0] cand_part_high_s3;
  reg cand_linear_s3;
  reg [TPROD_W-1:0] cand_tail_prod_s3;

  always @(posedge clk) begin
    if (cand_load[3]) begin
      cand_beam_s3      <= cand_beam_s2;
      cand_seq_s3       <= cand_seq_s2;
      cand_dm_s3        <= cand_dm_s2;
      cand_wcode_s3     <= cand_wcode_s2;
      cand_tag_s3       <= cand_tag_s2;
      cand_snr_s3       <= cand_snr_s2;
      cand_bank_s3      <= cand_bank_s2;
      cand_active_s3    <= cand_active_s2;
      cand_reason_s3    <= cand_reason_s2;
      cand_before_s3    <= cand_before_s2;
      cand_after_s3     <= cand_after_s2;
      cand_total_s3     <= cand_total_s2;
      cand_linear_s3    <= cand_linear_s2;
      cand_part_low_s3  <= cand_dm_s2 * cand_cmax_s2[CMAX_SPLIT-1:0];
      cand_part_mid_s3  <= cand_dm_s2 * cand_cmax_s2[2*CMAX_SPLIT-1:CMAX_SPLIT];
      cand_part_high_s3 <= cand_dm_s2 * cand_cmax_s2[HVF_CONST_W-1:2*CMAX_SPLIT];
      cand_tail_prod_s3 <= cand_tail_s2 * cand_smax_s2;
    end
  end

  // stage 4: D = (m * C_MAX + 2^19) >> 20, or D8 >> 8 = (m * C_MAX + 2^11) >> 20 in linear mode,
  // and the window sums with X_max
  reg [HVF_CAND_BEAM_W-1:0] cand_beam_s4;
  reg [HVF_SEQ_W-1:0] cand_seq_s4;
  reg [HVF_DM_W-1:0] cand_dm_s4;
  reg [HVF_WCODE_W-1:0] cand_wcode_s4;
  reg [HVF_TAG_W-1:0] cand_tag_s4;
  reg [HVF_SNR_W-1:0] cand_snr_s4;
  reg cand_bank_s4;
  reg cand_active_s4;
  reg [HVF_REASON_W-1:0] cand_reason_s4;
  reg [WSUM_W-1:0] cand_before_s4;
  reg [WSUM_W-1:0] cand_after_s4;
  reg [WSUM_W-1:0] cand_total_s4;
  reg [DMAX_W-1:0] cand_dmax_s4;

  /* verilator lint_off UNUSEDSIGNAL */
  // the fraction below the rounding point is dropped
  wire [PROD_W-1:0] cand_prod_s3 = {cand_part_high_s3, {(2 * CMAX_SPLIT) {1'b0}}} +
      {{CMAX_SPLIT{1'b0}}, cand_part_mid_s3, {CMAX_SPLIT{1'b0}}} +
      {{(PROD_W - PART_W) {1'b0}}, cand_part_low_s3} +
      (cand_linear_s3 ? ROUND_FINE : ROUND_HALF);
  /* verilator lint_on UNUSEDSIGNAL */

  // X_max rounds up, so a fraction left below the scale point carries one row into the sums
  wire [XMAX_W-1:0] cand_xmax_floor_s3 = cand_tail_prod_s3[TPROD_W-1:HVF_SCALE_FRAC];
  wire cand_xmax_carry_s3 = |cand_tail_prod_s3[HVF_SCALE_FRAC-1:0];
  wire [WSUM_W-1:0] cand_xmax_s3 = {{(WSUM_W - XMAX_W) {1'b0}}, cand_xmax_floor_s3};

  always @(posedge clk) begin
    if (cand_load[4]) begin
      cand_beam_s4   <= cand_beam_s3;
      cand_seq_s4    <= cand_seq_s3;
      cand_dm_s4     <= cand_dm_s3;
      cand_wcode_s4  <= cand_wcode_s3;
      cand_tag_s4    <= cand_tag_s3;
      cand_snr_s4    <= cand_snr_s3;
      cand_bank_s4   <= cand_bank_s3;
      cand_active_s4 <= cand_active_s3;
      cand_reason_s4 <= cand_reason_s3;
      cand_before_s4 <= cand_before_s3;
      cand_after_s4  <= cand_after_s3 + cand_xmax_s3 + {{(WSUM_W - 1) {1'b0}}, cand_xmax_carry_s3};
      cand_total_s4  <= cand_total_s3 + cand_xmax_s3 + {{(WSUM_W - 1) {1'b0}}, cand_xmax_carry_s3};
      cand_dmax_s4   <= cand_prod_s3[PROD_W-1:HVF_CONST_FRAC];
    end
  end

  // stage 5: row range offsets and the depth checks
  reg [HVF_CAND_BEAM_W-1:0] cand_beam_s5;
  reg [HVF_SEQ_W-1:0] cand_seq_s5;
  reg [HVF_DM_W-1:0] cand_dm_s5;
  reg [HVF_WCODE_W-1:0] cand_wcode_s5;
  reg [HVF_TAG_W-1:0] cand_tag_s5;
  reg [HVF_SNR_W-1:0] cand_snr_s5;
  reg cand_bank_s5;
  reg cand_active_s5;
  reg [HVF_REASON_W-1:0] cand_reason_s5;
  reg [WSUM_W-1:0] cand_before_s5;
  reg [SPAN_W-1:0] cand_after_s5;
  reg [SPAN_W-1:0] cand_span_s5;
  reg [LIMIT_W-1:0] cand_limit_s5;

  wire cand_bad_dm_s4 = ({{(DMAX_W - HVF_DEPTH_W) {1'b0}}, cfg_ring_depth} <= cand_dmax_s4) |
      (cand_dmax_s4[DMAX_W-1:HVF_DM_W] != {(DMAX_W - HVF_DM_W) {1'b0}});

  always @(posedge clk) begin
    if (cand_load[5]) begin
      cand_beam_s5   <= cand_beam_s4;
      cand_seq_s5    <= cand_seq_s4;
      cand_dm_s5     <= cand_dm_s4;
      cand_wcode_s5  <= cand_wcode_s4;
      cand_tag_s5    <= cand_tag_s4;
      cand_snr_s5    <= cand_snr_s4;
      cand_bank_s5   <= cand_bank_s4;
      cand_active_s5 <= cand_active_s4;
      if ((cand_reason_s4 == HVF_DROP_NONE) && cand_bad_dm_s4) begin
        cand_reason_s5 <= HVF_DROP_BAD_DM;
      end else begin
        cand_reason_s5 <= cand_reason_s4;
      end
      cand_before_s5 <= cand_before_s4;
      cand_after_s5  <= {2'b00, cand_dmax_s4} + {{(SPAN_W - WSUM_W) {1'b0}}, cand_after_s4};
      cand_span_s5   <= {2'b00, cand_dmax_s4} + {{(SPAN_W - WSUM_W) {1'b0}}, cand_total_s4};
      cand_limit_s5  <= {2'b00, cfg_ring_depth} - {2'b00, cfg_margin};
    end
  end

  // stage 6: rows and a snapshot of the beam pointers
  reg [HVF_CAND_BEAM_W-1:0] cand_beam_s6;
  reg [HVF_SEQ_W-1:0] cand_seq_s6;
  reg [HVF_DM_W-1:0] cand_dm_s6;
  reg [HVF_WCODE_W-1:0] cand_wcode_s6;
  reg [HVF_TAG_W-1:0] cand_tag_s6;
  reg [HVF_SNR_W-1:0] cand_snr_s6;
  reg cand_bank_s6;
  reg cand_active_s6;
  reg [HVF_REASON_W-1:0] cand_reason_s6;
  reg [HVF_SEQ_W-1:0] cand_first_s6;
  reg [HVF_SEQ_W-1:0] cand_last_s6;
  reg cand_started_s6;
  reg [HVF_GEN_W-1:0] cand_gen_s6;
  reg [HVF_SEQ_W-1:0] cand_gen_start_s6;
  reg [HVF_SEQ_W-1:0] cand_oldest_s6;
  reg [HVF_SEQ_W-1:0] cand_committed_s6;

  wire [HVF_BEAM_W-1:0] cand_ring_beam_s5 = cand_beam_s5[HVF_BEAM_W-1:0];
  wire cand_too_long_s5 = $signed(
      {1'b0, cand_span_s5}
  ) > $signed(
      {{(SPAN_W - LIMIT_W + 1) {cand_limit_s5[LIMIT_W-1]}}, cand_limit_s5}
  );

  always @(posedge clk) begin
    if (cand_load[6]) begin
      cand_beam_s6   <= cand_beam_s5;
      cand_seq_s6    <= cand_seq_s5;
      cand_dm_s6     <= cand_dm_s5;
      cand_wcode_s6  <= cand_wcode_s5;
      cand_tag_s6    <= cand_tag_s5;
      cand_snr_s6    <= cand_snr_s5;
      cand_bank_s6   <= cand_bank_s5;
      cand_active_s6 <= cand_active_s5;
      if ((cand_reason_s5 == HVF_DROP_NONE) && cand_too_long_s5) begin
        cand_reason_s6 <= HVF_DROP_TOO_LONG;
      end else begin
        cand_reason_s6 <= cand_reason_s5;
      end
      cand_first_s6 <= cand_seq_s5 - {{(HVF_SEQ_W - WSUM_W) {1'b0}}, cand_before_s5};
      cand_last_s6 <= cand_seq_s5 + {{(HVF_SEQ_W - SPAN_W) {1'b0}}, cand_after_s5};
      cand_started_s6 <= rv_started[cand_ring_beam_s5];
      cand_gen_s6 <= rv_gen[cand_ring_beam_s5*HVF_GEN_W+:HVF_GEN_W];
      cand_gen_start_s6 <= rv_gen_start[cand_ring_beam_s5*HVF_SEQ_W+:HVF_SEQ_W];
      cand_oldest_s6 <= rv_oldest[cand_ring_beam_s5*HVF_SEQ_W+:HVF_SEQ_W];
      cand_committed_s6 <= rv_committed[cand_ring_beam_s5*HVF_SEQ_W+:HVF_SEQ_W];
    end
  end

  // events that land after the snapshot are tracked from here on
  wire cand_hit_gen_bad_s6;
  wire cand_hit_expired_s6;
  wire cand_hit_ready_s6;

  hvf_cand_hit u_hit_s6 (
      .ev_valid        (ev_valid),
      .ev_beam         (ev_beam),
      .ev_started      (ev_started),
      .ev_gen          (ev_gen),
      .ev_gen_start    (ev_gen_start),
      .ev_committed    (ev_committed),
      .ev_oldest_margin(ev_oldest_margin),
      .hit_beam        (cand_beam_s6[HVF_BEAM_W-1:0]),
      .hit_gen         (cand_gen_s6),
      .hit_first       (cand_first_s6),
      .hit_last        (cand_last_s6),
      .hit_gen_bad     (cand_hit_gen_bad_s6),
      .hit_expired     (cand_hit_expired_s6),
      .hit_ready       (cand_hit_ready_s6)
  );

  reg cand_acc_gen_bad_s6;
  reg cand_acc_expired_s6;
  reg cand_acc_ready_s6;

  always @(posedge clk) begin
    if (cand_load[6]) begin
      cand_acc_gen_bad_s6 <= 1'b0;
      cand_acc_expired_s6 <= 1'b0;
      cand_acc_ready_s6   <= 1'b0;
    end else begin
      cand_acc_gen_bad_s6 <= cand_acc_gen_bad_s6 | cand_hit_gen_bad_s6;
      cand_acc_expired_s6 <= cand_acc_expired_s6 | cand_hit_expired_s6;
      cand_acc_ready_s6   <= cand_acc_ready_s6 | cand_hit_ready_s6;
    end
  end

  // stage 7: pointer checks
  reg [HVF_CAND_BEAM_W-1:0] cand_beam_s7;
  reg [HVF_SEQ_W-1:0] cand_seq_s7;
  reg [HVF_DM_W-1:0] cand_dm_s7;
  reg [HVF_WCODE_W-1:0] cand_wcode_s7;
  reg [HVF_TAG_W-1:0] cand_tag_s7;
  reg [HVF_SNR_W-1:0] cand_snr_s7;
  reg cand_bank_s7;
  reg cand_active_s7;
  reg [HVF_REASON_W-1:0] cand_reason_s7;
  reg [HVF_SEQ_W-1:0] cand_first_s7;
  reg [HVF_SEQ_W-1:0] cand_last_s7;
  reg [HVF_GEN_W-1:0] cand_gen_s7;
  reg cand_gen_fail_s7;
  reg [HVF_SEQ_W-1:0] cand_oldest_margin_s7;
  reg [HVF_SEQ_W-1:0] cand_ahead_s7;
  reg cand_acc_gen_bad_s7;
  reg cand_acc_expired_s7;
  reg cand_acc_ready_s7;

  wire [HVF_SEQ_W-1:0] cand_first_gen_s6 = cand_first_s6 - cand_gen_start_s6;
  wire cand_hit_gen_bad_s7;
  wire cand_hit_expired_s7;
  wire cand_hit_ready_s7;

  always @(posedge clk) begin
    if (cand_load[7]) begin
      cand_beam_s7          <= cand_beam_s6;
      cand_seq_s7           <= cand_seq_s6;
      cand_dm_s7            <= cand_dm_s6;
      cand_wcode_s7         <= cand_wcode_s6;
      cand_tag_s7           <= cand_tag_s6;
      cand_snr_s7           <= cand_snr_s6;
      cand_bank_s7          <= cand_bank_s6;
      cand_active_s7        <= cand_active_s6;
      cand_reason_s7        <= cand_reason_s6;
      cand_first_s7         <= cand_first_s6;
      cand_last_s7          <= cand_last_s6;
      cand_gen_s7           <= cand_gen_s6;
      cand_gen_fail_s7      <= ~cand_started_s6 | cand_first_gen_s6[HVF_SEQ_W-1];
      cand_oldest_margin_s7 <= cand_oldest_s6 + {{(HVF_SEQ_W - 16) {1'b0}}, cfg_margin};
      cand_ahead_s7         <= cand_last_s6 - cand_committed_s6;
      cand_acc_gen_bad_s7   <= cand_acc_gen_bad_s6 | cand_hit_gen_bad_s6;
      cand_acc_expired_s7   <= cand_acc_expired_s6 | cand_hit_expired_s6;
      cand_acc_ready_s7     <= cand_acc_ready_s6 | cand_hit_ready_s6;
    end else begin
      cand_acc_gen_bad_s7 <= cand_acc_gen_bad_s7 | cand_hit_gen_bad_s7;
      cand_acc_expired_s7 <= cand_acc_expired_s7 | cand_hit_expired_s7;
      cand_acc_ready_s7   <= cand_acc_ready_s7 | cand_hit_ready_s7;
    end
  end

  hvf_cand_hit u_hit_s7 (
      .ev_valid        (ev_valid),
      .ev_beam         (ev_beam),
      .ev_started      (ev_started),
      .ev_gen          (ev_gen),
      .ev_gen_start    (ev_gen_start),
      .ev_committed    (ev_committed),
      .ev_oldest_margin(ev_oldest_margin),
      .hit_beam        (cand_beam_s7[HVF_BEAM_W-1:0]),
      .hit_gen         (cand_gen_s7),
      .hit_first       (cand_first_s7),
      .hit_last        (cand_last_s7),
      .hit_gen_bad     (cand_hit_gen_bad_s7),
      .hit_expired     (cand_hit_expired_s7),
      .hit_ready       (cand_hit_ready_s7)
  );

  wire [HVF_SEQ_W-1:0] cand_first_oldest_s7 = cand_first_s7 - cand_oldest_margin_s7;
  wire cand_behind_s7 = cand_ahead_s7[HVF_SEQ_W-1];
  wire cand_future_s7 = ~cand_behind_s7 &
      (cand_ahead_s7 >= {{(HVF_SEQ_W - HVF_DEPTH_W) {1'b0}}, cfg_ring_depth});

  assign out_valid = cand_valid_q[STAGES];
  assign out_beam = cand_beam_s7;
  assign out_seq = cand_seq_s7;
  assign out_dm = cand_dm_s7;
  assign out_wcode = cand_wcode_s7;
  assign out_tag = cand_tag_s7;
  assign out_snr = cand_snr_s7;
  assign out_bank = cand_bank_s7;
  assign out_active = cand_active_s7;
  assign out_gen = cand_gen_s7;
  assign out_first = cand_first_s7;
  assign out_last = cand_last_s7;
  assign out_reason = cand_reason_s7;
  assign out_gen_fail = cand_gen_fail_s7 | cand_acc_gen_bad_s7 | cand_hit_gen_bad_s7;
  assign out_expired   = cand_first_oldest_s7[HVF_SEQ_W-1] | cand_acc_expired_s7 | cand_hit_expired_s7;
  assign out_future = cand_future_s7;
  assign out_ready_now = cand_behind_s7 | cand_acc_ready_s7 | cand_hit_ready_s7;

endmodule
