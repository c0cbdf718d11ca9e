module hvf_fetch_setup (
    clk,
    rst_n,
    dly_span_valid,
    dly_span_ready,
    dly_span_slot,
    dly_span_sb,
    dly_span_first,
    dly_span_last,
    dly_span_flags,
    dly_span_sb_last,
    dly_span_job,
    dly_span_tail,
    cfg_bank_param,
    fch_geo_base,
    fch_geo_stride,
    fch_geo_depth,
    rv_started,
    rv_issued,
    rv_committed,
    rv_oldest,
    rv_issued_slot,
    rv_gen,
    rv_range_valid,
    rv_range_beam,
    rv_range_first,
    rv_range_last,
    fch_jt_beam,
    fch_jt_seq,
    fch_jt_gen,
    fch_jt_b32,
    fch_jt_sb_tail,
    fch_sp_empty,
    fch_sp_pop,
    fch_sp_slot,
    fch_sp_sb,
    fch_sp_sb_last,
    fch_sp_flags,
    fch_sp_token,
    fch_sp_drop,
    fch_sp_first,
    fch_sp_last,
    fch_sp_chgroup,
    fch_sp_base,
    fch_sp_blocks,
    fch_sp_block,
    fch_sp_head,
    fch_sp_tail,
    fch_sp_bursts,
    fch_sp_b32
);

  `include "hvf_params.vh"
  `include "hvf_defs.vh"

  localparam integer FCH_BLK_W = HVF_AXI_AW - 8;
  localparam integer FCH_B32_W = 6;
  localparam integer FCH_RBLK_W = HVF_DEPTH_W - 3 + FCH_B32_W;
  localparam integer FCH_T_W = HVF_ROWOFF_W + FCH_B32_W;
  localparam integer FCH_BCNT_W = FCH_T_W - 2;
  localparam integer FCH_SBB_W = HVF_SB_W + FCH_B32_W;

  input wire clk;
  input wire rst_n;

  // spans
  input wire dly_span_valid;
  output wire dly_span_ready;
  input wire dly_span_slot;
  input wire [HVF_SB_W-1:0] dly_span_sb;
  input wire [HVF_ROWOFF_W-1:0] dly_span_first;
  input wire [HVF_ROWOFF_W-1:0] dly_span_last;
  input wire [HVF_FLAGS_W-1:0] dly_span_flags;
  input wire dly_span_sb_last;
  // of the job only beam, sequence, generation and bank are needed
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HVF_JOB_W-1:0] dly_span_job;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [HVF_WIN_W-1:0] dly_span_tail;

  // layout; only channels per subband are read from the bank parameters
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2*HVF_BP_W-1:0] cfg_bank_param;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [FCH_BLK_W-1:0] fch_geo_base;
  input wire [FCH_BLK_W-1:0] fch_geo_stride;
  input wire [HVF_DEPTH_W-1:0] fch_geo_depth;

  // ring view
  input wire [HVF_BEAMS-1:0] rv_started;
  input wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_issued;
  input wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_committed;
  input wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_oldest;
  input wire [HVF_BEAMS*HVF_DEPTH_W-1:0] rv_issued_slot;
  input wire [HVF_BEAMS*HVF_GEN_W-1:0] rv_gen;
  input wire [HVF_INVALID_RANGES-1:0] rv_range_valid;
  input wire [HVF_INVALID_RANGES*HVF_BEAM_W-1:0] rv_range_beam;
  input wire [HVF_INVALID_RANGES*HVF_SEQ_W-1:0] rv_range_first;
  input wire [HVF_INVALID_RANGES*HVF_SEQ_W-1:0] rv_range_last;

  // job table, one entry per delay slot
  output wire [HVF_SLOTS*HVF_BEAM_W-1:0] fch_jt_beam;
  output wire [HVF_SLOTS*HVF_SEQ_W-1:0] fch_jt_seq;
  output wire [HVF_SLOTS*HVF_GEN_W-1:0] fch_jt_gen;
  output wire [HVF_SLOTS*FCH_B32_W-1:0] fch_jt_b32;
  output wire [HVF_SLOTS*HVF_SB_MAX*HVF_WIN_W-1:0] fch_jt_sb_tail;

  // prepared spans
  output wire fch_sp_empty;
  input wire fch_sp_pop;
  output wire fch_sp_slot;
  output wire [HVF_SB_W-1:0] fch_sp_sb;
  output wire fch_sp_sb_last;
  output wire [HVF_FLAGS_W-1:0] fch_sp_flags;
  output wire fch_sp_token;
  output wire fch_sp_drop;
  output wire [HVF_ROWOFF_W-1:0] fch_sp_first;
  output wire [HVF_ROWOFF_W-1:0] fch_sp_last;
  output wire [HVF_GROUP_W-1:0] fch_sp_chgroup;
  output wire [FCH_BLK_W-1:0] fch_sp_base;
  output wire [FCH_RBLK_W-1:0] fch_sp_blocks;
  output wire [FCH_RBLK_W-1:0] fch_sp_block;
  output wire [2:0] fch_sp_head;
  output wire [2:0] fch_sp_tail;
  output wire [FCH_BCNT_W-1:0] fch_sp_bursts;
  output wire [FCH_B32_W-1:0] fch_sp_b32;

  localparam integer PREP_DEPTH = 8;
  localparam integer PREP_CNT_W = $clog2(PREP_DEPTH + 1);
  localparam [PREP_CNT_W-1:0] PREP_FULL = PREP_DEPTH[PREP_CNT_W-1:0];
  localparam integer ROWS_W = HVF_ROWOFF_W;
  localparam integer DEP8_W = HVF_DEPTH_W - 3;
  localparam integer MUL_BEAM_W = FCH_BLK_W + HVF_BEAM_W;
  localparam integer REGOFF_W = FCH_SBB_W + DEP8_W;
  localparam integer P_W = HVF_DEPTH_W + FCH_B32_W;

  genvar entry;
  genvar subband;

  // span acceptance, gated by room reserved in the prepared queue
  reg [PREP_CNT_W-1:0] fch_prep_used_q;
  reg fch_prep_room_q;
  wire fch_span_take = dly_span_valid & fch_prep_room_q;
  wire [PREP_CNT_W-1:0] fch_prep_used_next = fch_prep_used_q + {{(PREP_CNT_W - 1) {1'b0}}, fch_span_take}
      - {{(PREP_CNT_W - 1) {1'b0}}, fch_sp_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_prep_used_q <= {PREP_CNT_W{1'b0}};
      fch_prep_room_q <= 1'b1;
    end else begin
      fch_prep_used_q <= fch_prep_used_next;
      fch_prep_room_q <= (fch_prep_used_next != PREP_FULL);
    end
  end

  assign dly_span_ready = fch_prep_room_q;

  // stage 1: span registered
  reg fch_valid_s1;
  reg fch_slot_s1;
  reg [HVF_SB_W-1:0] fch_sb_s1;
  reg [HVF_ROWOFF_W-1:0] fch_first_s1;
  reg [HVF_ROWOFF_W-1:0] fch_last_s1;
  reg [HVF_FLAGS_W-1:0] fch_flags_s1;
  reg fch_sb_last_s1;
  reg [HVF_BEAM_W-1:0] fch_beam_s1;
  reg [HVF_SEQ_W-1:0] fch_seq_s1;
  reg [HVF_GEN_W-1:0] fch_gen_s1;
  reg fch_bank_s1;
  reg [HVF_WIN_W-1:0] fch_sb_tail_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_valid_s1 <= 1'b0;
    end else begin
      fch_valid_s1 <= fch_span_take;
    end
  end

  always @(posedge clk) begin
    if (fch_span_take) begin
      fch_slot_s1    <= dly_span_slot;
      fch_sb_s1      <= dly_span_sb;
      fch_first_s1   <= dly_span_first;
      fch_last_s1    <= dly_span_last;
      fch_flags_s1   <= dly_span_flags;
      fch_sb_last_s1 <= dly_span_sb_last;
      fch_beam_s1    <= dly_span_job[HVF_JOB_BEAM_LSB+:HVF_BEAM_W];
      fch_seq_s1     <= dly_span_job[HVF_JOB_SEQ_LSB+:HVF_SEQ_W];
      fch_gen_s1     <= dly_span_job[HVF_JOB_GEN_LSB+:HVF_GEN_W];
      fch_bank_s1    <= dly_span_job[HVF_JOB_BANK_LSB];
      fch_sb_tail_s1 <= dly_span_tail;
    end
  end

  // stage 2: absolute rows, row count, channel groups per row
  // channels per subband are a multiple of 32
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HVF_SBCH_W-1:0] fch_sbch_s1 = fch_bank_s1 ?
      cfg_bank_param[HVF_BP_W+HVF_BP_SBCH_LSB+:HVF_SBCH_W] :
      cfg_bank_param[HVF_BP_SBCH_LSB+:HVF_SBCH_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FCH_B32_W-1:0] fch_b32_s1 = fch_sbch_s1[HVF_SBCH_W-1:5];
  wire [HVF_SEQ_W-1:0] fch_first_ext_s1 = {
    {(HVF_SEQ_W - HVF_ROWOFF_W) {fch_first_s1[HVF_ROWOFF_W-1]}}, fch_first_s1
  };
  wire [HVF_SEQ_W-1:0] fch_last_ext_s1 = {
    {(HVF_SEQ_W - HVF_ROWOFF_W) {fch_last_s1[HVF_ROWOFF_W-1]}}, fch_last_s1
  };

  reg fch_valid_s2;
  reg fch_slot_s2;
  reg [HVF_SB_W-1:0] fch_sb_s2;
  reg [HVF_ROWOFF_W-1:0] fch_first_s2;
  reg [HVF_ROWOFF_W-1:0] fch_last_s2;
  reg [HVF_FLAGS_W-1:0] fch_flags_s2;
  reg fch_sb_last_s2;
  reg [HVF_BEAM_W-1:0] fch_beam_s2;
  reg [HVF_GEN_W-1:0] fch_gen_s2;
  reg [FCH_B32_W-1:0] fch_b32_s2;
  reg [HVF_SEQ_W-1:0] fch_first_abs_s2;
  reg [HVF_SEQ_W-1:0] fch_last_abs_s2;
  reg [ROWS_W-1:0] fch_rows_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_valid_s2 <= 1'b0;
    end else begin
      fch_valid_s2 <= fch_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (fch_valid_s1) begin
      fch_slot_s2      <= fch_slot_s1;
      fch_sb_s2        <= fch_sb_s1;
      fch_first_s2     <= fch_first_s1;
      fch_last_s2      <= fch_last_s1;
      fch_flags_s2     <= fch_flags_s1;
      fch_sb_last_s2   <= fch_sb_last_s1;
      fch_beam_s2      <= fch_beam_s1;
      fch_gen_s2       <= fch_gen_s1;
      fch_b32_s2       <= fch_b32_s1;
      fch_first_abs_s2 <= fch_seq_s1 + fch_first_ext_s1;
      fch_last_abs_s2  <= fch_seq_s1 + fch_last_ext_s1;
      fch_rows_s2      <= fch_last_s1 - fch_first_s1 + {{(ROWS_W - 1) {1'b0}}, 1'b1};
    end
  end

  // job table, rewritten by every span of the job
  reg [HVF_BEAM_W-1:0] fch_jt_beam_q[0:HVF_SLOTS-1];
  reg [ HVF_SEQ_W-1:0] fch_jt_seq_q [0:HVF_SLOTS-1];
  reg [ HVF_GEN_W-1:0] fch_jt_gen_q [0:HVF_SLOTS-1];
  reg [ FCH_B32_W-1:0] fch_jt_b32_q [0:HVF_SLOTS-1];

  generate
    for (entry = 0; entry < HVF_SLOTS; entry = entry + 1) begin : g_job
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fch_jt_beam_q[entry] <= {HVF_BEAM_W{1'b0}};
          fch_jt_seq_q[entry]  <= {HVF_SEQ_W{1'b0}};
          fch_jt_gen_q[entry]  <= {HVF_GEN_W{1'b0}};
          fch_jt_b32_q[entry]  <= {FCH_B32_W{1'b0}};
        end else if (fch_valid_s1 && (fch_slot_s1 == entry[0])) begin
          fch_jt_beam_q[entry] <= fch_beam_s1;
          fch_jt_seq_q[entry]  <= fch_seq_s1;
          fch_jt_gen_q[entry]  <= fch_gen_s1;
          fch_jt_b32_q[entry]  <= fch_b32_s1;
        end
      end

      assign fch_jt_beam[entry*HVF_BEAM_W+:HVF_BEAM_W] = fch_jt_beam_q[entry];
      assign fch_jt_seq[entry*HVF_SEQ_W+:HVF_SEQ_W]    = fch_jt_seq_q[entry];
      assign fch_jt_gen[entry*HVF_GEN_W+:HVF_GEN_W]    = fch_jt_gen_q[entry];
      assign fch_jt_b32[entry*FCH_B32_W+:FCH_B32_W]    = fch_jt_b32_q[entry];
    end
  endgenerate

  // tail of each subband of the slot's job, read as the subband's beats leave
  reg [HVF_WIN_W-1:0] fch_jt_sb_tail_q[0:HVF_SLOTS*HVF_SB_MAX-1];

  generate
    for (entry = 0; entry < HVF_SLOTS; entry = entry + 1) begin : g_tail_slot
      for (subband = 0; subband < HVF_SB_MAX; subband = subband + 1) begin : g_tail
        localparam integer INDEX = entry * HVF_SB_MAX + subband;
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            fch_jt_sb_tail_q[INDEX] <= {HVF_WIN_W{1'b0}};
          end else if (fch_valid_s1 && (fch_slot_s1 == entry[0]) &&
                       (fch_sb_s1 == subband[HVF_SB_W-1:0])) begin
            fch_jt_sb_tail_q[INDEX] <= fch_sb_tail_s1;
          end
        end

        assign fch_jt_sb_tail[INDEX*HVF_WIN_W+:HVF_WIN_W] = fch_jt_sb_tail_q[INDEX];
      end
    end
  endgenerate

  // stage 3: invalid-range overlap and the beam's pointers, sampled in one cycle
  wire [HVF_INVALID_RANGES-1:0] fch_overlap_s2;

  generate
    for (entry = 0; entry < HVF_INVALID_RANGES; entry = entry + 1) begin : g_range
      wire [HVF_SEQ_W-1:0] fch_first_gap = rv_range_first[entry*HVF_SEQ_W+:HVF_SEQ_W] -
          fch_last_abs_s2;
      wire [HVF_SEQ_W-1:0] fch_last_gap = rv_range_last[entry*HVF_SEQ_W+:HVF_SEQ_W] -
          fch_first_abs_s2;
      wire fch_first_ok = fch_first_gap[HVF_SEQ_W-1] | (fch_first_gap == {HVF_SEQ_W{1'b0}});
      assign fch_overlap_s2[entry] = rv_range_valid[entry] &
          (rv_range_beam[entry*HVF_BEAM_W+:HVF_BEAM_W] == fch_beam_s2) &
          fch_first_ok & ~fch_last_gap[HVF_SEQ_W-1];
    end
  endgenerate

  wire [FCH_SBB_W-1:0] fch_sbb_s2 = fch_sb_s2 * fch_b32_s2;
  wire [FCH_T_W-1:0] fch_total_s2 = fch_rows_s2 * fch_b32_s2;
  // addresses wrap at the bus width
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MUL_BEAM_W-1:0] fch_beam_off_s2 = fch_beam_s2 * fch_geo_stride;
  /* verilator lint_on UNUSEDSIGNAL */

  reg fch_valid_s3;
  reg fch_slot_s3;
  reg [HVF_SB_W-1:0] fch_sb_s3;
  reg [HVF_ROWOFF_W-1:0] fch_first_s3;
  reg [HVF_ROWOFF_W-1:0] fch_last_s3;
  reg [HVF_FLAGS_W-1:0] fch_flags_s3;
  reg fch_sb_last_s3;
  reg [HVF_GEN_W-1:0] fch_gen_s3;
  reg [FCH_B32_W-1:0] fch_b32_s3;
  reg [HVF_SEQ_W-1:0] fch_first_abs_s3;
  reg [HVF_SEQ_W-1:0] fch_last_abs_s3;
  reg [HVF_INVALID_RANGES-1:0] fch_overlap_s3;
  reg fch_started_s3;
  reg [HVF_SEQ_W-1:0] fch_issued_s3;
  reg [HVF_SEQ_W-1:0] fch_committed_s3;
  reg [HVF_SEQ_W-1:0] fch_oldest_s3;
  reg [HVF_DEPTH_W-1:0] fch_islot_s3;
  reg [HVF_GEN_W-1:0] fch_ring_gen_s3;
  reg [FCH_SBB_W-1:0] fch_sbb_s3;
  reg [FCH_T_W-1:0] fch_total_s3;
  reg [FCH_BLK_W-1:0] fch_beam_off_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_valid_s3 <= 1'b0;
    end else begin
      fch_valid_s3 <= fch_valid_s2;
    end
  end

  always @(posedge clk) begin
    if (fch_valid_s2) begin
      fch_slot_s3      <= fch_slot_s2;
      fch_sb_s3        <= fch_sb_s2;
      fch_first_s3     <= fch_first_s2;
      fch_last_s3      <= fch_last_s2;
      fch_flags_s3     <= fch_flags_s2;
      fch_sb_last_s3   <= fch_sb_last_s2;
      fch_gen_s3       <= fch_gen_s2;
      fch_b32_s3       <= fch_b32_s2;
      fch_first_abs_s3 <= fch_first_abs_s2;
      fch_last_abs_s3  <= fch_last_abs_s2;
      fch_overlap_s3   <= fch_overlap_s2;
      fch_started_s3   <= rv_started[fch_beam_s2];
      fch_issued_s3    <= rv_issued[fch_beam_s2*HVF_SEQ_W+:HVF_SEQ_W];
      fch_committed_s3 <= rv_committed[fch_beam_s2*HVF_SEQ_W+:HVF_SEQ_W];
      fch_oldest_s3    <= rv_oldest[fch_beam_s2*HVF_SEQ_W+:HVF_SEQ_W];
      fch_islot_s3     <= rv_issued_slot[fch_beam_s2*HVF_DEPTH_W+:HVF_DEPTH_W];
      fch_ring_gen_s3  <= rv_gen[fch_beam_s2*HVF_GEN_W+:HVF_GEN_W];
      fch_sbb_s3       <= fch_sbb_s2;
      fch_total_s3     <= fch_total_s2;
      fch_beam_off_s3  <= fch_beam_off_s2[FCH_BLK_W-1:0];
    end
  end

  // stage 4: checks, distance from issued, region offset and size
  wire [HVF_SEQ_W-1:0] fch_old_diff_s3 = fch_first_abs_s3 - fch_oldest_s3;
  wire [HVF_SEQ_W-1:0] fch_com_diff_s3 = fch_last_abs_s3 - fch_committed_s3;
  wire [DEP8_W-1:0] fch_dep8_s3 = fch_geo_depth[HVF_DEPTH_W-1:3];
  wire [REGOFF_W-1:0] fch_regoff_s3 = fch_sbb_s3 * fch_dep8_s3;
  wire [FCH_RBLK_W-1:0] fch_rblk_s3 = fch_b32_s3 * fch_dep8_s3;

  reg fch_valid_s4;
  reg fch_slot_s4;
  reg [HVF_SB_W-1:0] fch_sb_s4;
  reg [HVF_ROWOFF_W-1:0] fch_first_s4;
  reg [HVF_ROWOFF_W-1:0] fch_last_s4;
  reg [HVF_FLAGS_W-1:0] fch_flags_s4;
  reg fch_sb_last_s4;
  reg [FCH_B32_W-1:0] fch_b32_s4;
  reg fch_gap_s4;
  reg fch_gen_bad_s4;
  // a first row more than a depth behind issued is older than oldest valid and read as a gap
  /* verilator lint_off UNUSEDSIGNAL */
  reg [HVF_SEQ_W-1:0] fch_behind_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [HVF_DEPTH_W-1:0] fch_islot_s4;
  reg [FCH_SBB_W-1:0] fch_sbb_s4;
  reg [FCH_T_W-1:0] fch_total_s4;
  reg [REGOFF_W-1:0] fch_regoff_s4;
  reg [FCH_RBLK_W-1:0] fch_rblk_s4;
  reg [FCH_BLK_W-1:0] fch_beam_base_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_valid_s4 <= 1'b0;
    end else begin
      fch_valid_s4 <= fch_valid_s3;
    end
  end

  always @(posedge clk) begin
    if (fch_valid_s3) begin
      fch_slot_s4 <= fch_slot_s3;
      fch_sb_s4 <= fch_sb_s3;
      fch_first_s4 <= fch_first_s3;
      fch_last_s4 <= fch_last_s3;
      fch_flags_s4 <= fch_flags_s3;
      fch_sb_last_s4 <= fch_sb_last_s3;
      fch_b32_s4 <= fch_b32_s3;
      fch_gap_s4       <= (|fch_overlap_s3) | fch_old_diff_s3[HVF_SEQ_W-1] |
          ~fch_com_diff_s3[HVF_SEQ_W-1];
      fch_gen_bad_s4 <= ~fch_started_s3 | (fch_ring_gen_s3 != fch_gen_s3);
      fch_behind_s4 <= fch_issued_s3 - fch_first_abs_s3;
      fch_islot_s4 <= fch_islot_s3;
      fch_sbb_s4 <= fch_sbb_s3;
      fch_total_s4 <= fch_total_s3;
      fch_regoff_s4 <= fch_regoff_s3;
      fch_rblk_s4 <= fch_rblk_s3;
      fch_beam_base_s4 <= fch_geo_base + fch_beam_off_s3;
    end
  end

  // stage 5: ring slot of the first row and the region base
  wire [HVF_DEPTH_W:0] fch_slot_raw_s4 = {1'b0, fch_islot_s4} - {1'b0, fch_behind_s4[HVF_DEPTH_W-1:0]};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HVF_DEPTH_W:0] fch_slot_wrap_s4 = fch_slot_raw_s4 + {1'b0, fch_geo_depth};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [HVF_DEPTH_W-1:0] fch_slot_first_s4 = fch_slot_raw_s4[HVF_DEPTH_W] ?
      fch_slot_wrap_s4[HVF_DEPTH_W-1:0] : fch_slot_raw_s4[HVF_DEPTH_W-1:0];

  reg fch_valid_s5;
  reg fch_slot_s5;
  reg [HVF_SB_W-1:0] fch_sb_s5;
  reg [HVF_ROWOFF_W-1:0] fch_first_s5;
  reg [HVF_ROWOFF_W-1:0] fch_last_s5;
  reg [HVF_FLAGS_W-1:0] fch_flags_s5;
  reg fch_sb_last_s5;
  reg [FCH_B32_W-1:0] fch_b32_s5;
  reg fch_gap_s5;
  reg fch_gen_bad_s5;
  reg [HVF_DEPTH_W-1:0] fch_ring_slot_s5;
  reg [FCH_SBB_W-1:0] fch_sbb_s5;
  reg [FCH_T_W-1:0] fch_total_s5;
  reg [FCH_RBLK_W-1:0] fch_rblk_s5;
  reg [FCH_BLK_W-1:0] fch_base_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_valid_s5 <= 1'b0;
    end else begin
      fch_valid_s5 <= fch_valid_s4;
    end
  end

  always @(posedge clk) begin
    if (fch_valid_s4) begin
      fch_slot_s5      <= fch_slot_s4;
      fch_sb_s5        <= fch_sb_s4;
      fch_first_s5     <= fch_first_s4;
      fch_last_s5      <= fch_last_s4;
      fch_flags_s5     <= fch_flags_s4;
      fch_sb_last_s5   <= fch_sb_last_s4;
      fch_b32_s5       <= fch_b32_s4;
      fch_gap_s5       <= fch_gap_s4;
      fch_gen_bad_s5   <= fch_gen_bad_s4;
      fch_ring_slot_s5 <= fch_slot_first_s4;
      fch_sbb_s5       <= fch_sbb_s4;
      fch_total_s5     <= fch_total_s4;
      fch_rblk_s5      <= fch_rblk_s4;
      fch_base_s5      <= fch_beam_base_s4 + {{(FCH_BLK_W - REGOFF_W) {1'b0}}, fch_regoff_s4};
    end
  end

  // stage 6: beat offset of the first row within the region
  wire [P_W-1:0] fch_pos_s5 = fch_ring_slot_s5 * fch_b32_s5;

  reg fch_valid_s6;
  reg fch_slot_s6;
  reg [HVF_SB_W-1:0] fch_sb_s6;
  reg [HVF_ROWOFF_W-1:0] fch_first_s6;
  reg [HVF_ROWOFF_W-1:0] fch_last_s6;
  reg [HVF_FLAGS_W-1:0] fch_flags_s6;
  reg fch_sb_last_s6;
  reg [FCH_B32_W-1:0] fch_b32_s6;
  reg fch_gap_s6;
  reg fch_gen_bad_s6;
  reg [P_W-1:0] fch_pos_s6;
  // a consistent bank keeps the channel group of the subband within the row
  /* verilator lint_off UNUSEDSIGNAL */
  reg [FCH_SBB_W-1:0] fch_sbb_s6;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [FCH_T_W-1:0] fch_total_s6;
  reg [FCH_RBLK_W-1:0] fch_rblk_s6;
  reg [FCH_BLK_W-1:0] fch_base_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_valid_s6 <= 1'b0;
    end else begin
      fch_valid_s6 <= fch_valid_s5;
    end
  end

  always @(posedge clk) begin
    if (fch_valid_s5) begin
      fch_slot_s6    <= fch_slot_s5;
      fch_sb_s6      <= fch_sb_s5;
      fch_first_s6   <= fch_first_s5;
      fch_last_s6    <= fch_last_s5;
      fch_flags_s6   <= fch_flags_s5;
      fch_sb_last_s6 <= fch_sb_last_s5;
      fch_b32_s6     <= fch_b32_s5;
      fch_gap_s6     <= fch_gap_s5;
      fch_gen_bad_s6 <= fch_gen_bad_s5;
      fch_pos_s6     <= fch_pos_s5;
      fch_sbb_s6     <= fch_sbb_s5;
      fch_total_s6   <= fch_total_s5;
      fch_rblk_s6    <= fch_rblk_s5;
      fch_base_s6    <= fch_base_s5;
    end
  end

  // burst count and the ends of the first and last block
  wire [2:0] fch_head_s6 = fch_pos_s6[2:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FCH_T_W:0] fch_span_end_s6 = {1'b0, fch_total_s6} + {{(FCH_T_W - 2) {1'b0}}, fch_head_s6} +
      {{(FCH_T_W - 2) {1'b0}}, 3'd7};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FCH_BCNT_W-1:0] fch_bursts_s6 = fch_span_end_s6[FCH_T_W:3];
  wire [2:0] fch_tail_s6 = fch_head_s6 + fch_total_s6[2:0] - 3'd1;
  wire fch_token_s6 = fch_gap_s6 | fch_gen_bad_s6;
  wire [HVF_FLAGS_W-1:0] fch_gap_flag_s6 = {{(HVF_FLAGS_W - 1) {1'b0}}, 1'b1} << HVF_FLAG_GAP;
  wire [HVF_FLAGS_W-1:0] fch_flags_out_s6 = fch_flags_s6 |
      ((fch_gap_s6 & ~fch_gen_bad_s6) ? fch_gap_flag_s6 : {HVF_FLAGS_W{1'b0}});

  // prepared span fields
  localparam integer SP_SLOT = 0;
  localparam integer SP_SB_LSB = SP_SLOT + 1;
  localparam integer SP_SB_LAST = SP_SB_LSB + HVF_SB_W;
  localparam integer SP_FLAGS_LSB = SP_SB_LAST + 1;
  localparam integer SP_TOKEN = SP_FLAGS_LSB + HVF_FLAGS_W;
  localparam integer SP_DROP = SP_TOKEN + 1;
  localparam integer SP_FIRST_LSB = SP_DROP + 1;
  localparam integer SP_LAST_LSB = SP_FIRST_LSB + HVF_ROWOFF_W;
  localparam integer SP_CHG_LSB = SP_LAST_LSB + HVF_ROWOFF_W;
  localparam integer SP_BASE_LSB = SP_CHG_LSB + HVF_GROUP_W;
  localparam integer SP_BLOCKS_LSB = SP_BASE_LSB + FCH_BLK_W;
  localparam integer SP_BLOCK_LSB = SP_BLOCKS_LSB + FCH_RBLK_W;
  localparam integer SP_HEAD_LSB = SP_BLOCK_LSB + FCH_RBLK_W;
  localparam integer SP_TAIL_LSB = SP_HEAD_LSB + 3;
  localparam integer SP_BURSTS_LSB = SP_TAIL_LSB + 3;
  localparam integer SP_B32_LSB = SP_BURSTS_LSB + FCH_BCNT_W;
  localparam integer SP_W = SP_B32_LSB + FCH_B32_W;

  wire [SP_W-1:0] fch_sp_push_data;
  wire [SP_W-1:0] fch_sp_data;

  assign fch_sp_push_data[SP_SLOT]                    = fch_slot_s6;
  assign fch_sp_push_data[SP_SB_LSB+:HVF_SB_W]        = fch_sb_s6;
  assign fch_sp_push_data[SP_SB_LAST]                 = fch_sb_last_s6;
  assign fch_sp_push_data[SP_FLAGS_LSB+:HVF_FLAGS_W]  = fch_flags_out_s6;
  assign fch_sp_push_data[SP_TOKEN]                   = fch_token_s6;
  assign fch_sp_push_data[SP_DROP]                    = fch_gen_bad_s6;
  assign fch_sp_push_data[SP_FIRST_LSB+:HVF_ROWOFF_W] = fch_first_s6;
  assign fch_sp_push_data[SP_LAST_LSB+:HVF_ROWOFF_W]  = fch_last_s6;
  assign fch_sp_push_data[SP_CHG_LSB+:HVF_GROUP_W]    = fch_sbb_s6[HVF_GROUP_W-1:0];
  assign fch_sp_push_data[SP_BASE_LSB+:FCH_BLK_W]     = fch_base_s6;
  assign fch_sp_push_data[SP_BLOCKS_LSB+:FCH_RBLK_W]  = fch_rblk_s6;
  assign fch_sp_push_data[SP_BLOCK_LSB+:FCH_RBLK_W]   = fch_pos_s6[FCH_RBLK_W+2:3];
  assign fch_sp_push_data[SP_HEAD_LSB+:3]             = fch_head_s6;
  assign fch_sp_push_data[SP_TAIL_LSB+:3]             = fch_tail_s6;
  assign fch_sp_push_data[SP_BURSTS_LSB+:FCH_BCNT_W]  = fch_bursts_s6;
  assign fch_sp_push_data[SP_B32_LSB+:FCH_B32_W]      = fch_b32_s6;

  assign fch_sp_slot                                  = fch_sp_data[SP_SLOT];
  assign fch_sp_sb                                    = fch_sp_data[SP_SB_LSB+:HVF_SB_W];
  assign fch_sp_sb_last                               = fch_sp_data[SP_SB_LAST];
  assign fch_sp_flags                                 = fch_sp_data[SP_FLAGS_LSB+:HVF_FLAGS_W];
  assign fch_sp_token                                 = fch_sp_data[SP_TOKEN];
  assign fch_sp_drop                                  = fch_sp_data[SP_DROP];
  assign fch_sp_first                                 = fch_sp_data[SP_FIRST_LSB+:HVF_ROWOFF_W];
  assign fch_sp_last                                  = fch_sp_data[SP_LAST_LSB+:HVF_ROWOFF_W];
  assign fch_sp_chgroup                               = fch_sp_data[SP_CHG_LSB+:HVF_GROUP_W];
  assign fch_sp_base                                  = fch_sp_data[SP_BASE_LSB+:FCH_BLK_W];
  assign fch_sp_blocks                                = fch_sp_data[SP_BLOCKS_LSB+:FCH_RBLK_W];
  assign fch_sp_block                                 = fch_sp_data[SP_BLOCK_LSB+:FCH_RBLK_W];
  assign fch_sp_head                                  = fch_sp_data[SP_HEAD_LSB+:3];
  assign fch_sp_tail                                  = fch_sp_data[SP_TAIL_LSB+:3];
  assign fch_sp_bursts                                = fch_sp_data[SP_BURSTS_LSB+:FCH_BCNT_W];
  assign fch_sp_b32                                   = fch_sp_data[SP_B32_LSB+:FCH_B32_W];

  // prepared spans; room was reserved at acceptance
  /* verilator lint_off UNUSEDSIGNAL */
  wire fch_sp_full;
  wire fch_sp_afull;
  wire [PREP_CNT_W-1:0] fch_sp_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hvf_fifo #(
      .WIDTH(SP_W),
      .DEPTH(PREP_DEPTH)
  ) u_prep_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (fch_valid_s6),
      .push_data  (fch_sp_push_data),
      .pop        (fch_sp_pop),
      .pop_data   (fch_sp_data),
      .full       (fch_sp_full),
      .empty      (fch_sp_empty),
      .almost_full(fch_sp_afull),
      .count      (fch_sp_count)
  );

endmodule
