module hvf_delay (
    clk,
    rst_n,
    cnd_job_valid,
    cnd_job_ready,
    cnd_job,
    cnd_job_stale,
    ing_bc_valid,
    ing_bc_beam,
    ing_bc_gen,
    cfg_gen_bump,
    cfg_bank_param,
    cfg_bank_scale,
    dly_const_rd_en,
    dly_const_rd_bank,
    dly_const_rd_addr,
    cfg_const_rd_data,
    int_dly_rd_en,
    int_dly_rd_slot,
    int_dly_rd_group,
    dly_rd_data,
    int_slot_free,
    int_slot_free_id,
    dly_slot_job,
    dly_slot_stale,
    dly_span_valid,
    dly_span_ready,
    dly_span_slot,
    dly_span_sb,
    dly_span_first,
    dly_span_last,
    dly_span_flags,
    dly_span_sb_last,
    dly_span_tail,
    dly_span_job
);

  `include "hvf_params.vh"
  `include "hvf_defs.vh"

  input wire clk;
  input wire rst_n;

  // jobs
  input wire cnd_job_valid;
  output wire cnd_job_ready;
  input wire [HVF_JOB_W-1:0] cnd_job;
  input wire cnd_job_stale;
  input wire [2*HVF_BP_W-1:0] cfg_bank_param;
  input wire [2*HVF_SB_MAX*HVF_SCALE_W-1:0] cfg_bank_scale;

  // generation changes from the ring broadcast
  input wire ing_bc_valid;
  input wire [HVF_BEAM_W-1:0] ing_bc_beam;
  input wire [HVF_GEN_W-1:0] ing_bc_gen;

  // a bump changes every beam's generation at once, ahead of its announcement
  input wire cfg_gen_bump;

  // delay constants, four channels per read
  output wire dly_const_rd_en;
  output wire dly_const_rd_bank;
  output wire [HVF_CH_W-3:0] dly_const_rd_addr;
  input wire [4*HVF_CONST_W-1:0] cfg_const_rd_data;

  // delay RAM read port
  input wire int_dly_rd_en;
  input wire int_dly_rd_slot;
  input wire [HVF_GROUP_W-1:0] int_dly_rd_group;
  output wire [HVF_DWORD_W-1:0] dly_rd_data;

  // slots
  input wire int_slot_free;
  input wire int_slot_free_id;
  output wire [2*HVF_JOB_W-1:0] dly_slot_job;
  output wire [1:0] dly_slot_stale;

  // spans
  output wire dly_span_valid;
  input wire dly_span_ready;
  output wire dly_span_slot;
  output wire [HVF_SB_W-1:0] dly_span_sb;
  output wire [HVF_ROWOFF_W-1:0] dly_span_first;
  output wire [HVF_ROWOFF_W-1:0] dly_span_last;
  output wire [HVF_FLAGS_W-1:0] dly_span_flags;
  output wire dly_span_sb_last;
  output wire [HVF_WIN_W-1:0] dly_span_tail;
  output wire [HVF_JOB_W-1:0] dly_span_job;

  localparam integer LANES_PER_READ = 4;
  localparam integer QUAD_W = HVF_CH_W - 2;
  localparam integer LANE_SEL_W = 3;
  localparam integer CONST_SPLIT = HVF_CONST_W / 3;
  localparam integer PART_W = HVF_DM_W + CONST_SPLIT;
  localparam integer PROD_W = HVF_DM_W + HVF_CONST_W;
  localparam integer FINE_LSB = HVF_CONST_FRAC - HVF_DFRAC_W;
  localparam integer RAW_W = PROD_W - FINE_LSB;
  localparam integer SIDE_W = HVF_ROWOFF_W;
  localparam integer SPAN_DEPTH = 4;
  localparam integer CREDIT_W = $clog2(SPAN_DEPTH + 1);
  localparam integer SPAN_W = 1 + HVF_SB_W + 2 * HVF_ROWOFF_W + HVF_FLAGS_W + HVF_WIN_W + 1;
  localparam integer TPROD_W = HVF_WIN_W + HVF_SCALE_W;
  localparam integer BANK_SCALE_W = HVF_SB_MAX * HVF_SCALE_W;
  localparam [PROD_W-1:0] ROUND_HALF = {{(PROD_W - 1) {1'b0}}, 1'b1} << (HVF_CONST_FRAC - 1);
  localparam [PROD_W-1:0] ROUND_FINE = {{(PROD_W - 1) {1'b0}}, 1'b1} << (FINE_LSB - 1);
  localparam [CREDIT_W-1:0] CREDIT_FULL = SPAN_DEPTH[CREDIT_W-1:0];
  localparam [CREDIT_W-1:0] CREDIT_ONE = 1;

  // job fields
  wire [HVF_DM_W-1:0] job_dm = cnd_job[HVF_JOB_DM_LSB+:HVF_DM_W];
  wire job_bank = cnd_job[HVF_JOB_BANK_LSB];
  wire job_linear = cnd_job[HVF_JOB_DMODE_LSB];
  wire [HVF_WIN_W-1:0] job_on = cnd_job[HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W];
  wire [HVF_WIN_W-1:0] job_pre = cnd_job[HVF_JOB_WIN_LSB+HVF_WENT_PRE_LSB+:HVF_WIN_W];
  wire [HVF_WIN_W-1:0] job_post = cnd_job[HVF_JOB_WIN_LSB+HVF_WENT_POST_LSB+:HVF_WIN_W];
  wire [HVF_GUARD_W-1:0] job_guard = cnd_job[HVF_JOB_WIN_LSB+HVF_WENT_GUARD_LSB+:HVF_GUARD_W];
  wire [HVF_WIN_W-1:0] job_tail = cnd_job[HVF_JOB_WIN_LSB+HVF_WENT_TAIL_LSB+:HVF_WIN_W];
  wire [HVF_SBCNT_W-1:0] job_subbands =
      cfg_bank_param[job_bank*HVF_BP_W+HVF_BP_SUBBANDS_LSB+:HVF_SBCNT_W];
  wire [HVF_SBGRPCNT_W-1:0] job_words =
      cfg_bank_param[job_bank*HVF_BP_W+HVF_BP_SBCH_LSB+5+:HVF_SBGRPCNT_W];
  wire [HVF_CONST_W-1:0] job_cmax = cfg_bank_param[job_bank*HVF_BP_W+HVF_BP_CMAX_LSB+:HVF_CONST_W];

  // window sides as row offsets, the extra row of linear mode after the on-pulse
  wire [SIDE_W-1:0] job_before = {{(SIDE_W - HVF_WIN_W) {1'b0}}, job_pre} +
      {{(SIDE_W - HVF_GUARD_W) {1'b0}}, job_guard};
  wire [SIDE_W-1:0] job_after = {{(SIDE_W - HVF_WIN_W) {1'b0}}, job_on} +
      {{(SIDE_W - HVF_GUARD_W) {1'b0}}, job_guard} + {{(SIDE_W - HVF_WIN_W) {1'b0}}, job_post} -
      {{(SIDE_W - 1) {1'b0}}, ~job_linear};

  // slots and job intake
  reg [1:0] slot_busy_q;
  reg slot_next_q;
  reg [HVF_JOB_W-1:0] slot_job_q[0:1];
  reg eng_busy_q;

  assign cnd_job_ready = ~eng_busy_q & ~slot_busy_q[slot_next_q];
  wire job_take = cnd_job_valid & cnd_job_ready;

  // job being expanded
  reg eng_slot_q;
  reg eng_bank_q;
  reg eng_linear_q;
  reg [HVF_DM_W-1:0] eng_dm_q;
  reg [HVF_CONST_W-1:0] eng_cmax_q;
  reg [SIDE_W-1:0] eng_before_q;
  reg [SIDE_W-1:0] eng_after_q;
  reg [HVF_WIN_W-1:0] eng_tail_q;
  reg [HVF_SBCNT_W-1:0] eng_subbands_q;
  reg [HVF_SBGRPCNT_W-1:0] eng_words_q;

  // issue counters
  reg iss_active_q;
  reg [QUAD_W-1:0] iss_quad_q;
  reg [HVF_SB_W-1:0] iss_sb_q;
  reg [HVF_SBGRPCNT_W-1:0] iss_word_q;
  reg [CREDIT_W-1:0] iss_credit_q;

  wire iss_word_end = (iss_quad_q[LANE_SEL_W-1:0] == {LANE_SEL_W{1'b1}});
  wire iss_sb_end = iss_word_end & (iss_word_q == eng_words_q - {{(HVF_SBGRPCNT_W - 1) {1'b0}}, 1'b1});
  wire iss_job_end = iss_sb_end &
      ({{(HVF_SBCNT_W - HVF_SB_W) {1'b0}}, iss_sb_q} == eng_subbands_q - {{(HVF_SBCNT_W - 1) {1'b0}}, 1'b1});
  wire iss_fire = iss_active_q & (~iss_sb_end | (iss_credit_q != {CREDIT_W{1'b0}}));
  wire span_pop = dly_span_valid & dly_span_ready;
  wire span_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q  <= 2'b00;
      slot_next_q  <= 1'b0;
      eng_busy_q   <= 1'b0;
      iss_active_q <= 1'b0;
      iss_quad_q   <= {QUAD_W{1'b0}};
      iss_sb_q     <= {HVF_SB_W{1'b0}};
      iss_word_q   <= {HVF_SBGRPCNT_W{1'b0}};
      iss_credit_q <= CREDIT_FULL;
    end else begin
      if (job_take) begin
        slot_busy_q[slot_next_q] <= 1'b1;
        slot_next_q              <= ~slot_next_q;
      end
      if (int_slot_free) begin
        slot_busy_q[int_slot_free_id] <= 1'b0;
      end
      if (job_take) begin
        eng_busy_q <= 1'b1;
      end else if (span_done) begin
        eng_busy_q <= 1'b0;
      end
      if (job_take) begin
        iss_active_q <= 1'b1;
        iss_quad_q   <= {QUAD_W{1'b0}};
        iss_sb_q     <= {HVF_SB_W{1'b0}};
        iss_word_q   <= {HVF_SBGRPCNT_W{1'b0}};
      end else if (iss_fire) begin
        iss_quad_q <= iss_quad_q + {{(QUAD_W - 1) {1'b0}}, 1'b1};
        if (iss_job_end) begin
          iss_active_q <= 1'b0;
        end
        if (iss_sb_end) begin
          iss_sb_q   <= iss_sb_q + {{(HVF_SB_W - 1) {1'b0}}, 1'b1};
          iss_word_q <= {HVF_SBGRPCNT_W{1'b0}};
        end else if (iss_word_end) begin
          iss_word_q <= iss_word_q + {{(HVF_SBGRPCNT_W - 1) {1'b0}}, 1'b1};
        end
      end
      iss_credit_q <= iss_credit_q - ((iss_fire & iss_sb_end) ? CREDIT_ONE : {CREDIT_W{1'b0}}) +
          (span_pop ? CREDIT_ONE : {CREDIT_W{1'b0}});
    end
  end

  // stale marks: a broadcast of another generation of the job's beam, from the cycle the job
  // is offered until its slot is taken again
  wire [HVF_BEAM_W-1:0] job_beam = cnd_job[HVF_JOB_BEAM_LSB+:HVF_BEAM_W];
  wire [HVF_GEN_W-1:0] job_gen = cnd_job[HVF_JOB_GEN_LSB+:HVF_GEN_W];
  wire job_moved = ing_bc_valid & (ing_bc_beam == job_beam) & (ing_bc_gen != job_gen);
  reg wait_stale_q;
  reg [1:0] slot_stale_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_stale_q <= 1'b0;
    end else if (job_take) begin
      wait_stale_q <= 1'b0;
    end else if (cnd_job_valid) begin
      wait_stale_q <= wait_stale_q | job_moved | cfg_gen_bump;
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_stale
      wire [HVF_BEAM_W-1:0] slot_beam = slot_job_q[slot][HVF_JOB_BEAM_LSB+:HVF_BEAM_W];
      wire [HVF_GEN_W-1:0] slot_gen = slot_job_q[slot][HVF_JOB_GEN_LSB+:HVF_GEN_W];
      wire slot_moved = ing_bc_valid & (ing_bc_beam == slot_beam) & (ing_bc_gen != slot_gen);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_stale_q[slot] <= 1'b0;
        end else if (job_take && (slot_next_q == slot[0])) begin
          slot_stale_q[slot] <= cnd_job_stale | wait_stale_q | job_moved | cfg_gen_bump;
        end else if (slot_busy_q[slot]) begin
          slot_stale_q[slot] <= slot_stale_q[slot] | slot_moved | cfg_gen_bump;
        end
      end
    end
  endgenerate

  assign dly_slot_stale = slot_stale_q;

  always @(posedge clk) begin
    if (job_take) begin
      slot_job_q[slot_next_q] <= cnd_job;
      eng_slot_q              <= slot_next_q;
      eng_bank_q              <= job_bank;
      eng_linear_q            <= job_linear;
      eng_dm_q                <= job_dm;
      eng_cmax_q              <= job_cmax;
      eng_before_q            <= job_before;
      eng_after_q             <= job_after;
      eng_tail_q              <= job_tail;
      eng_subbands_q          <= job_subbands;
      eng_words_q             <= job_words;
    end
  end

  // clip limit from m * C_MAX with the rounding of the job's mode: {D, 0} or D8, ready two
  // cycles after the take, long before the first constant comes back
  reg [PART_W-1:0] eng_part_low_q;
  reg [PART_W-1:0] eng_part_mid_q;
  reg [PART_W-1:0] eng_part_high_q;
  reg [HVF_DENTRY_W-1:0] eng_limit_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // an admitted job has D below 65,536, so only the entry bits of the product are kept
  wire [PROD_W-1:0] eng_prod = {eng_part_high_q, {(2 * CONST_SPLIT) {1'b0}}} +
      {{CONST_SPLIT{1'b0}}, eng_part_mid_q, {CONST_SPLIT{1'b0}}} +
      {{(PROD_W - PART_W) {1'b0}}, eng_part_low_q} + (eng_linear_q ? ROUND_FINE : ROUND_HALF);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    eng_part_low_q <= eng_dm_q * eng_cmax_q[CONST_SPLIT-1:0];
    eng_part_mid_q <= eng_dm_q * eng_cmax_q[2*CONST_SPLIT-1:CONST_SPLIT];
    eng_part_high_q <= eng_dm_q * eng_cmax_q[HVF_CONST_W-1:2*CONST_SPLIT];
    eng_limit_q <= {
      eng_prod[FINE_LSB+HVF_DFRAC_W+:HVF_DELAY_W],
      eng_linear_q ? eng_prod[FINE_LSB+:HVF_DFRAC_W] : {HVF_DFRAC_W{1'b0}}
    };
  end

  assign dly_const_rd_en   = iss_fire;
  assign dly_const_rd_bank = eng_bank_q;
  assign dly_const_rd_addr = iss_quad_q;

  // tags follow the table read
  localparam integer TAG_W = LANE_SEL_W + HVF_GROUP_W + HVF_SB_W + 3;
  wire [TAG_W-1:0] iss_tag = {
    iss_job_end,
    iss_sb_end,
    iss_word_end,
    iss_sb_q,
    iss_quad_q[QUAD_W-1:LANE_SEL_W],
    iss_quad_q[LANE_SEL_W-1:0]
  };
  reg [HVF_TBL_LAT-1:0] tbl_valid_q;
  reg [TAG_W-1:0] tbl_tag_q[0:HVF_TBL_LAT-1];
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_valid_q <= {HVF_TBL_LAT{1'b0}};
    end else begin
      tbl_valid_q[0] <= iss_fire;
      for (stage = 1; stage < HVF_TBL_LAT; stage = stage + 1) begin
        tbl_valid_q[stage] <= tbl_valid_q[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    tbl_tag_q[0] <= iss_tag;
    for (stage = 1; stage < HVF_TBL_LAT; stage = stage + 1) begin
      tbl_tag_q[stage] <= tbl_tag_q[stage-1];
    end
  end

  // multiplier pipeline: constants, partial products, rounding, clipping
  reg mul_valid_s1;
  reg mul_valid_s2;
  reg mul_valid_s3;
  reg mul_valid_s4;
  reg [TAG_W-1:0] mul_tag_s1;
  reg [TAG_W-1:0] mul_tag_s2;
  reg [TAG_W-1:0] mul_tag_s3;
  reg [TAG_W-1:0] mul_tag_s4;
  reg [4*HVF_CONST_W-1:0] mul_const_s1;
  reg [4*PART_W-1:0] mul_low_s2;
  reg [4*PART_W-1:0] mul_mid_s2;
  reg [4*PART_W-1:0] mul_high_s2;
  reg [4*RAW_W-1:0] mul_raw_s3;
  reg [4*HVF_DENTRY_W-1:0] mul_entry_s4;
  reg [3:0] mul_clip_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_s1 <= 1'b0;
      mul_valid_s2 <= 1'b0;
      mul_valid_s3 <= 1'b0;
      mul_valid_s4 <= 1'b0;
    end else begin
      mul_valid_s1 <= tbl_valid_q[HVF_TBL_LAT-1];
      mul_valid_s2 <= mul_valid_s1;
      mul_valid_s3 <= mul_valid_s2;
      mul_valid_s4 <= mul_valid_s3;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES_PER_READ; lane = lane + 1) begin : g_lane
      wire [HVF_CONST_W-1:0] lane_const = mul_const_s1[lane*HVF_CONST_W+:HVF_CONST_W];
      /* verilator lint_off UNUSEDSIGNAL */
      // the fraction below the finer rounding point is dropped
      wire [PROD_W-1:0] lane_prod = {mul_high_s2[lane*PART_W+:PART_W], {(2 * CONST_SPLIT) {1'b0}}} +
          {{CONST_SPLIT{1'b0}}, mul_mid_s2[lane*PART_W+:PART_W], {CONST_SPLIT{1'b0}}} +
          {{(PROD_W - PART_W) {1'b0}}, mul_low_s2[lane*PART_W+:PART_W]} +
          (eng_linear_q ? ROUND_FINE : ROUND_HALF);
      /* verilator lint_on UNUSEDSIGNAL */

      // d8, or the nearest delay times 256, is the entry itself with the rows above the fraction
      wire [RAW_W-1:0] lane_raw = mul_raw_s3[lane*RAW_W+:RAW_W];
      wire [RAW_W-1:0] lane_value = {
        lane_raw[RAW_W-1:HVF_DFRAC_W],
        eng_linear_q ? lane_raw[HVF_DFRAC_W-1:0] : {HVF_DFRAC_W{1'b0}}
      };
      wire lane_clip = lane_value > {{(RAW_W - HVF_DENTRY_W) {1'b0}}, eng_limit_q};
      wire [HVF_DENTRY_W-1:0] lane_entry = lane_clip ? eng_limit_q : lane_value[HVF_DENTRY_W-1:0];

      always @(posedge clk) begin
        mul_low_s2[lane*PART_W+:PART_W] <= eng_dm_q * lane_const[CONST_SPLIT-1:0];
        mul_mid_s2[lane*PART_W+:PART_W] <= eng_dm_q * lane_const[2*CONST_SPLIT-1:CONST_SPLIT];
        mul_high_s2[lane*PART_W+:PART_W] <= eng_dm_q * lane_const[HVF_CONST_W-1:2*CONST_SPLIT];
        mul_raw_s3[lane*RAW_W+:RAW_W] <= lane_prod[PROD_W-1:FINE_LSB];
        mul_clip_s4[lane] <= lane_clip;
        mul_entry_s4[lane*HVF_DENTRY_W+:HVF_DENTRY_W] <= lane_entry;
      end
    end
  endgenerate

  always @(posedge clk) begin
    mul_const_s1 <= cfg_const_rd_data;
    mul_tag_s1   <= tbl_tag_q[HVF_TBL_LAT-1];
    mul_tag_s2   <= mul_tag_s1;
    mul_tag_s3   <= mul_tag_s2;
    mul_tag_s4   <= mul_tag_s3;
  end

  // tag fields at stage 4
  wire [LANE_SEL_W-1:0] mul_lane_s4 = mul_tag_s4[LANE_SEL_W-1:0];

  // subband tail X_j beside the multiplier, from the subband of each quad's tag
  wire [HVF_SB_W-1:0] mul_sb_s1 = mul_tag_s1[LANE_SEL_W+HVF_GROUP_W+:HVF_SB_W];
  wire [BANK_SCALE_W-1:0] mul_bank_scale_s1 = eng_bank_q ?
      cfg_bank_scale[BANK_SCALE_W+:BANK_SCALE_W] : cfg_bank_scale[0+:BANK_SCALE_W];
  reg [HVF_SCALE_W-1:0] mul_scale_s2;
  reg [TPROD_W-1:0] mul_tail_prod_s3;
  reg [HVF_WIN_W-1:0] mul_tail_s4;

  // SCALE is at most 1.0, so X_j is at most TAIL and the top bit of the rounded product is unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TPROD_W-HVF_SCALE_FRAC-1:0] mul_tail_floor_s3 = mul_tail_prod_s3[TPROD_W-1:HVF_SCALE_FRAC];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [HVF_WIN_W-1:0] mul_tail_round_s3 = mul_tail_floor_s3[HVF_WIN_W-1:0] +
      {{(HVF_WIN_W - 1) {1'b0}}, |mul_tail_prod_s3[HVF_SCALE_FRAC-1:0]};

  always @(posedge clk) begin
    mul_scale_s2 <= mul_bank_scale_s1[mul_sb_s1*HVF_SCALE_W+:HVF_SCALE_W];
    mul_tail_prod_s3 <= eng_tail_q * mul_scale_s2;
    mul_tail_s4 <= mul_tail_round_s3;
  end

  // gather words and the least and greatest delay of each quad
  reg acc_valid_s5;
  reg [TAG_W-1:0] acc_tag_s5;
  reg [HVF_DWORD_W-1:0] acc_word_q;
  reg [HVF_DELAY_W-1:0] acc_quad_min_s5;
  reg [HVF_DELAY_W-1:0] acc_quad_max_s5;
  reg acc_quad_clip_s5;
  reg [HVF_WIN_W-1:0] acc_tail_s5;

  wire [HVF_DELAY_W-1:0] acc_d0 = mul_entry_s4[0*HVF_DENTRY_W+HVF_DENT_ROWS_LSB+:HVF_DELAY_W];
  wire [HVF_DELAY_W-1:0] acc_d1 = mul_entry_s4[1*HVF_DENTRY_W+HVF_DENT_ROWS_LSB+:HVF_DELAY_W];
  wire [HVF_DELAY_W-1:0] acc_d2 = mul_entry_s4[2*HVF_DENTRY_W+HVF_DENT_ROWS_LSB+:HVF_DELAY_W];
  wire [HVF_DELAY_W-1:0] acc_d3 = mul_entry_s4[3*HVF_DENTRY_W+HVF_DENT_ROWS_LSB+:HVF_DELAY_W];
  wire [HVF_DELAY_W-1:0] acc_min01 = (acc_d1 < acc_d0) ? acc_d1 : acc_d0;
  wire [HVF_DELAY_W-1:0] acc_min23 = (acc_d3 < acc_d2) ? acc_d3 : acc_d2;
  wire [HVF_DELAY_W-1:0] acc_max01 = (acc_d1 > acc_d0) ? acc_d1 : acc_d0;
  wire [HVF_DELAY_W-1:0] acc_max23 = (acc_d3 > acc_d2) ? acc_d3 : acc_d2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_s5 <= 1'b0;
    end else begin
      acc_valid_s5 <= mul_valid_s4;
    end
  end

  always @(posedge clk) begin
    acc_tag_s5       <= mul_tag_s4;
    acc_quad_min_s5  <= (acc_min23 < acc_min01) ? acc_min23 : acc_min01;
    acc_quad_max_s5  <= (acc_max23 > acc_max01) ? acc_max23 : acc_max01;
    acc_quad_clip_s5 <= |mul_clip_s4;
    acc_tail_s5      <= mul_tail_s4;
    if (mul_valid_s4) begin
      acc_word_q[mul_lane_s4*LANES_PER_READ*HVF_DENTRY_W+:LANES_PER_READ*HVF_DENTRY_W] <=
          mul_entry_s4;
    end
  end

  // tag fields at stage 5
  wire acc_job_end_s5 = acc_tag_s5[TAG_W-1];
  wire acc_sb_end_s5 = acc_tag_s5[TAG_W-2];
  wire acc_word_end_s5 = acc_tag_s5[TAG_W-3];
  wire [HVF_SB_W-1:0] acc_sb_s5 = acc_tag_s5[LANE_SEL_W+HVF_GROUP_W+:HVF_SB_W];
  wire [HVF_GROUP_W-1:0] acc_group_s5 = acc_tag_s5[LANE_SEL_W+:HVF_GROUP_W];

  // running span of the subband, and the word write
  reg run_fresh_q;
  reg [HVF_DELAY_W-1:0] run_min_q;
  reg [HVF_DELAY_W-1:0] run_max_q;
  reg run_clip_q;

  // the next word's first quad lands in the same edge, after the RAM has sampled this one
  wire ram_wen = acc_valid_s5 & acc_word_end_s5;

  wire [HVF_DELAY_W-1:0] run_min_next = (run_fresh_q || (acc_quad_min_s5 < run_min_q)) ?
      acc_quad_min_s5 : run_min_q;
  wire [HVF_DELAY_W-1:0] run_max_next = (run_fresh_q || (acc_quad_max_s5 > run_max_q)) ?
      acc_quad_max_s5 : run_max_q;
  wire run_clip_next = (run_clip_q & ~run_fresh_q) | acc_quad_clip_s5;

  reg span_valid_s6;
  reg span_job_end_s6;
  reg [HVF_SB_W-1:0] span_sb_s6;
  reg [HVF_DELAY_W-1:0] span_min_s6;
  reg [HVF_DELAY_W-1:0] span_max_s6;
  reg span_clip_s6;
  reg [HVF_WIN_W-1:0] span_tail_s6;
  reg [SIDE_W-1:0] span_after_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_fresh_q     <= 1'b1;
      span_valid_s6   <= 1'b0;
      span_job_end_s6 <= 1'b0;
    end else begin
      if (acc_valid_s5) begin
        run_fresh_q <= acc_sb_end_s5;
      end
      span_valid_s6   <= acc_valid_s5 & acc_sb_end_s5;
      span_job_end_s6 <= acc_valid_s5 & acc_job_end_s5;
    end
  end

  always @(posedge clk) begin
    if (acc_valid_s5) begin
      run_min_q  <= run_min_next;
      run_max_q  <= run_max_next;
      run_clip_q <= run_clip_next;
    end
    span_sb_s6 <= acc_sb_s5;
    span_min_s6 <= run_min_next;
    span_max_s6 <= run_max_next;
    span_clip_s6 <= run_clip_next;
    span_tail_s6 <= acc_tail_s5;
    span_after_s6 <= eng_after_q + {{(SIDE_W - HVF_WIN_W) {1'b0}}, acc_tail_s5};
  end

  // span rows, pushed two cycles after the subband's last word is written
  wire [HVF_ROWOFF_W-1:0] span_first = {{(HVF_ROWOFF_W - HVF_DELAY_W) {1'b0}}, span_min_s6} -
      eng_before_q;
  wire [HVF_ROWOFF_W-1:0] span_last = {{(HVF_ROWOFF_W - HVF_DELAY_W) {1'b0}}, span_max_s6} +
      span_after_s6;
  reg [HVF_FLAGS_W-1:0] span_flags;
  always @(*) begin
    span_flags = {HVF_FLAGS_W{1'b0}};
    span_flags[HVF_FLAG_TABLE] = span_clip_s6;
  end

  reg span_push_q;
  reg span_job_end_q;
  reg [SPAN_W-1:0] span_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_push_q    <= 1'b0;
      span_job_end_q <= 1'b0;
    end else begin
      span_push_q    <= span_valid_s6;
      span_job_end_q <= span_job_end_s6;
    end
  end

  always @(posedge clk) begin
    span_data_q <= {
      span_job_end_s6, span_tail_s6, span_flags, span_last, span_first, span_sb_s6, eng_slot_q
    };
  end

  assign span_done = span_push_q & span_job_end_q;

  wire [SPAN_W-1:0] span_head;
  wire span_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // the issue credit keeps the buffer from filling, so its flags are for the checker
  wire span_full;
  wire span_almost_full;
  wire [$clog2(SPAN_DEPTH+1)-1:0] span_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hvf_fifo #(
      .WIDTH(SPAN_W),
      .DEPTH(SPAN_DEPTH)
  ) u_span_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (span_push_q),
      .push_data  (span_data_q),
      .pop        (span_pop),
      .pop_data   (span_head),
      .full       (span_full),
      .empty      (span_empty),
      .almost_full(span_almost_full),
      .count      (span_count)
  );

  assign dly_span_valid   = ~span_empty;
  assign dly_span_slot    = span_head[0];
  assign dly_span_sb      = span_head[1+:HVF_SB_W];
  assign dly_span_first   = span_head[1+HVF_SB_W+:HVF_ROWOFF_W];
  assign dly_span_last    = span_head[1+HVF_SB_W+HVF_ROWOFF_W+:HVF_ROWOFF_W];
  assign dly_span_flags   = span_head[1+HVF_SB_W+2*HVF_ROWOFF_W+:HVF_FLAGS_W];
  assign dly_span_tail    = span_head[1+HVF_SB_W+2*HVF_ROWOFF_W+HVF_FLAGS_W+:HVF_WIN_W];
  assign dly_span_sb_last = span_head[SPAN_W-1];
  assign dly_span_job     = slot_job_q[dly_span_slot];
  assign dly_slot_job     = {slot_job_q[1], slot_job_q[0]};

  // delay RAM, one 1R1W array per slot
  reg rd_slot_q;
  wire [HVF_DWORD_W-1:0] ram_rdata0;
  wire [HVF_DWORD_W-1:0] ram_rdata1;

  always @(posedge clk) begin
    if (int_dly_rd_en) begin
      rd_slot_q <= int_dly_rd_slot;
    end
  end

  hvf_ram_1r1w #(
      .WIDTH(HVF_DWORD_W),
      .DEPTH(HVF_GROUPS_MAX)
  ) u_slot0_ram (
      .clk  (clk),
      .wen  (ram_wen & ~eng_slot_q),
      .waddr(acc_group_s5),
      .wdata(acc_word_q),
      .ren  (int_dly_rd_en & ~int_dly_rd_slot),
      .raddr(int_dly_rd_group),
      .rdata(ram_rdata0)
  );

  hvf_ram_1r1w #(
      .WIDTH(HVF_DWORD_W),
      .DEPTH(HVF_GROUPS_MAX)
  ) u_slot1_ram (
      .clk  (clk),
      .wen  (ram_wen & eng_slot_q),
      .waddr(acc_group_s5),
      .wdata(acc_word_q),
      .ren  (int_dly_rd_en & int_dly_rd_slot),
      .raddr(int_dly_rd_group),
      .rdata(ram_rdata1)
  );

  assign dly_rd_data = rd_slot_q ? ram_rdata1 : ram_rdata0;

endmodule
