module hvf_integ (
    clk,
    rst_n,
    fch_bt_valid,
    fch_bt_slot,
    fch_bt_sb,
    fch_bt_row,
    fch_bt_group,
    fch_bt_chgroup,
    fch_bt_first,
    fch_bt_last,
    fch_bt_sb_end,
    fch_bt_token,
    fch_bt_flags,
    fch_bt_drop,
    fch_bt_job_end,
    fch_bt_data,
    fch_bt_tail,
    dly_slot_job,
    dly_rd_data,
    int_dly_rd_en,
    int_dly_rd_slot,
    int_dly_rd_group,
    int_slot_free,
    int_slot_free_id,
    int_fw_valid,
    int_fw_data,
    int_fw_sb,
    int_fw_group,
    int_fw_sb_end,
    int_fw_token,
    int_fw_flags,
    int_fw_drop,
    int_fw_job_end,
    int_fw_job,
    int_fw_tail
);

  // shared include files, not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // window offsets and row bounds
  localparam integer OFFSET_W = ((HVF_WIN_W > HVF_GUARD_W) ? HVF_WIN_W : HVF_GUARD_W) + 2;
  localparam integer BOUND_W = HVF_ROWOFF_W + 2;
  localparam integer SQ_W = 2 * HVF_SAMPLE_W;
  localparam integer ON_ADD_W = HVF_SAMPLE_W + HVF_WEIGHT_W;
  localparam integer PROD_W = HVF_DFRAC_W + HVF_WEIGHT_W;
  localparam integer ONS_LSB = 0;
  localparam integer OFS_LSB = HVF_ONS_W;
  localparam integer SQS_LSB = HVF_ONS_W + HVF_OFS_W;
  localparam integer MOM_LSB = HVF_ONS_W + HVF_OFS_W + HVF_SQS_W;

  // the lag 2p - W + 1 and W - 1 fit in the bits above the fraction
  localparam integer LAG_W = HVF_TWT_W - HVF_DFRAC_W;
  localparam integer LEVER_W = LAG_W - 1;
  localparam integer EDGE_PROD_W = HVF_WEIGHT_W + LEVER_W + 1;
  localparam integer MOM_ADD_W = HVF_SAMPLE_W + HVF_TWT_W;
  localparam integer MOM_HI_W = HVF_MOM_W - MOM_ADD_W;

  input wire clk;
  input wire rst_n;
  input wire fch_bt_valid;
  input wire fch_bt_slot;
  input wire [HVF_SB_W-1:0] fch_bt_sb;
  input wire [HVF_ROWOFF_W-1:0] fch_bt_row;
  input wire [HVF_SBGRP_W-1:0] fch_bt_group;
  input wire [HVF_GROUP_W-1:0] fch_bt_chgroup;
  input wire fch_bt_first;
  input wire fch_bt_last;
  input wire fch_bt_sb_end;
  input wire fch_bt_token;
  input wire [HVF_FLAGS_W-1:0] fch_bt_flags;
  input wire [HVF_REASON_W-1:0] fch_bt_drop;
  input wire fch_bt_job_end;
  input wire [HVF_BEAT_W-1:0] fch_bt_data;
  input wire [HVF_WIN_W-1:0] fch_bt_tail;
  input wire [2*HVF_JOB_W-1:0] dly_slot_job;
  input wire [HVF_DWORD_W-1:0] dly_rd_data;
  output wire int_dly_rd_en;
  output wire int_dly_rd_slot;
  output wire [HVF_GROUP_W-1:0] int_dly_rd_group;
  output wire int_slot_free;
  output wire int_slot_free_id;
  output wire int_fw_valid;
  output wire [HVF_FWORD_W-1:0] int_fw_data;
  output wire [HVF_SB_W-1:0] int_fw_sb;
  output wire [HVF_SBGRP_W-1:0] int_fw_group;
  output wire int_fw_sb_end;
  output wire int_fw_token;
  output wire [HVF_FLAGS_W-1:0] int_fw_flags;
  output wire [HVF_REASON_W-1:0] int_fw_drop;
  output wire int_fw_job_end;
  output wire [HVF_JOB_W-1:0] int_fw_job;
  output wire [HVF_WIN_W-1:0] int_fw_tail;

  // beat control along the pipeline
  localparam integer CTL_FIRST = 0;
  localparam integer CTL_LAST = 1;
  localparam integer CTL_SB_END = 2;
  localparam integer CTL_TOKEN = 3;
  localparam integer CTL_JOB_END = 4;
  localparam integer CTL_SLOT = 5;
  localparam integer CTL_W = 6;
  localparam integer TAG_W = HVF_SB_W + HVF_SBGRP_W + HVF_FLAGS_W + HVF_REASON_W;

  // on-pulse width of the beat's subband, W = on + tail, added as the beat arrives so that the
  // window offsets of stage 2 have no more terms than without the tail; the slot descriptor is
  // loaded well before the first beat of its job
  wire [HVF_WIN_W-1:0] int_on_s0 = fch_bt_slot ?
      dly_slot_job[HVF_JOB_W+HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W] :
      dly_slot_job[HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W];
  wire [OFFSET_W-1:0] int_width_s0 = {{(OFFSET_W - HVF_WIN_W) {1'b0}}, int_on_s0} +
      {{(OFFSET_W - HVF_WIN_W) {1'b0}}, fch_bt_tail};

  // stage 1: registered beat, delay read
  reg int_valid_s1;
  reg [CTL_W-1:0] int_ctl_s1;
  reg [TAG_W-1:0] int_tag_s1;
  reg [HVF_ROWOFF_W-1:0] int_row_s1;
  reg [HVF_GROUP_W-1:0] int_chgroup_s1;
  reg [HVF_BEAT_W-1:0] int_data_s1;
  reg [HVF_WIN_W-1:0] int_tail_s1;
  reg [OFFSET_W-1:0] int_width_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_valid_s1 <= 1'b0;
    end else begin
      int_valid_s1 <= fch_bt_valid;
    end
  end

  always @(posedge clk) begin
    int_ctl_s1[CTL_FIRST]   <= fch_bt_first;
    int_ctl_s1[CTL_LAST]    <= fch_bt_last;
    int_ctl_s1[CTL_SB_END]  <= fch_bt_sb_end;
    int_ctl_s1[CTL_TOKEN]   <= fch_bt_token;
    int_ctl_s1[CTL_JOB_END] <= fch_bt_job_end;
    int_ctl_s1[CTL_SLOT]    <= fch_bt_slot;
    int_tag_s1              <= {fch_bt_sb, fch_bt_group, fch_bt_flags, fch_bt_drop};
    int_row_s1              <= fch_bt_row;
    int_chgroup_s1          <= fch_bt_chgroup;
    int_data_s1             <= fch_bt_data;
    int_tail_s1             <= fch_bt_tail;
    int_width_s1            <= int_width_s0;
  end

  assign int_dly_rd_en    = int_valid_s1 & ~int_ctl_s1[CTL_TOKEN];
  assign int_dly_rd_slot  = int_ctl_s1[CTL_SLOT];
  assign int_dly_rd_group = int_chgroup_s1;

  // window and delay mode of the beat's job
  wire [HVF_JOB_W-1:0] int_job_s1 = int_ctl_s1[CTL_SLOT] ? dly_slot_job[HVF_JOB_W+:HVF_JOB_W] :
      dly_slot_job[0+:HVF_JOB_W];
  // on was taken as the beat arrived, and the entry's own tail is not read
  wire [HVF_WENT_TAIL_LSB-1:HVF_WENT_PRE_LSB] int_win_s1 =
      int_job_s1[HVF_JOB_WIN_LSB+HVF_WENT_PRE_LSB+:HVF_WENT_TAIL_LSB-HVF_WENT_PRE_LSB];
  wire int_linear_s1 = (int_job_s1[HVF_JOB_DMODE_LSB] == HVF_DELAY_LINEAR);
  wire [OFFSET_W-1:0] int_pre_s1 = {
    {(OFFSET_W - HVF_WIN_W) {1'b0}}, int_win_s1[HVF_WENT_PRE_LSB+:HVF_WIN_W]
  };
  wire [OFFSET_W-1:0] int_post_s1 = {
    {(OFFSET_W - HVF_WIN_W) {1'b0}}, int_win_s1[HVF_WENT_POST_LSB+:HVF_WIN_W]
  };
  wire [OFFSET_W-1:0] int_guard_s1 = {
    {(OFFSET_W - HVF_GUARD_W) {1'b0}}, int_win_s1[HVF_WENT_GUARD_LSB+:HVF_GUARD_W]
  };

  // linear mode keeps one more row on-pulse and moves the post-flank with it
  wire [OFFSET_W-1:0] int_span_s1 = int_width_s1 + {{(OFFSET_W - 1) {1'b0}}, int_linear_s1};

  // stage 2: window offsets, delay word arrives
  reg int_valid_s2;
  reg [CTL_W-1:0] int_ctl_s2;
  reg [TAG_W-1:0] int_tag_s2;
  reg [HVF_ROWOFF_W-1:0] int_row_s2;
  reg [HVF_BEAT_W-1:0] int_data_s2;
  reg [HVF_WIN_W-1:0] int_tail_s2;
  reg int_linear_s2;
  reg [OFFSET_W-1:0] int_width_s2;
  reg [OFFSET_W-1:0] int_span_s2;
  reg [OFFSET_W-1:0] int_guard_s2;
  reg [OFFSET_W-1:0] int_guard_pre_s2;
  reg [OFFSET_W-1:0] int_span_guard_s2;
  reg [OFFSET_W-1:0] int_span_guard_post_s2;
  reg [LAG_W-1:0] int_centre_s2;
  reg [LEVER_W-1:0] int_lever_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_valid_s2 <= 1'b0;
    end else begin
      int_valid_s2 <= int_valid_s1;
    end
  end

  always @(posedge clk) begin
    int_ctl_s2             <= int_ctl_s1;
    int_tag_s2             <= int_tag_s1;
    int_row_s2             <= int_row_s1;
    int_data_s2            <= int_data_s1;
    int_tail_s2            <= int_tail_s1;
    int_linear_s2          <= int_linear_s1;
    int_width_s2           <= int_width_s1;
    int_span_s2            <= int_span_s1;
    int_guard_s2           <= int_guard_s1;
    int_guard_pre_s2       <= int_guard_s1 + int_pre_s1;
    int_span_guard_s2      <= int_span_s1 + int_guard_s1;
    int_span_guard_post_s2 <= int_span_s1 + int_guard_s1 + int_post_s1;
    int_centre_s2          <= {int_row_s1[LAG_W-2:0], 1'b0} - int_width_s1[LAG_W-1:0] + 1'b1;
    int_lever_s2           <= int_width_s1[LEVER_W-1:0] - 1'b1;
  end

  // row bounds on the delay: on-pulse when on_lo < d <= on_hi, likewise for both flanks
  wire signed [BOUND_W-1:0] int_row_ext_s2 = {
    {(BOUND_W - HVF_ROWOFF_W) {int_row_s2[HVF_ROWOFF_W-1]}}, int_row_s2
  };
  wire signed [BOUND_W-1:0] int_width_ext_s2 = {{(BOUND_W - OFFSET_W) {1'b0}}, int_width_s2};
  wire signed [BOUND_W-1:0] int_span_ext_s2 = {{(BOUND_W - OFFSET_W) {1'b0}}, int_span_s2};
  wire signed [BOUND_W-1:0] int_guard_ext_s2 = {{(BOUND_W - OFFSET_W) {1'b0}}, int_guard_s2};
  wire signed [BOUND_W-1:0] int_guard_pre_ext_s2 = {
    {(BOUND_W - OFFSET_W) {1'b0}}, int_guard_pre_s2
  };
  wire signed [BOUND_W-1:0] int_span_guard_ext_s2 = {
    {(BOUND_W - OFFSET_W) {1'b0}}, int_span_guard_s2
  };
  wire signed [BOUND_W-1:0] int_span_guard_post_ext_s2 = {
    {(BOUND_W - OFFSET_W) {1'b0}}, int_span_guard_post_s2
  };

  // stage 3: bounds and delays registered
  reg int_valid_s3;
  reg [CTL_W-1:0] int_ctl_s3;
  reg [TAG_W-1:0] int_tag_s3;
  reg [HVF_BEAT_W-1:0] int_data_s3;
  reg [HVF_DWORD_W-1:0] int_delay_s3;
  reg [HVF_WIN_W-1:0] int_tail_s3;
  reg int_linear_s3;
  reg signed [BOUND_W-1:0] int_on_hi_s3;
  reg signed [BOUND_W-1:0] int_on_lo_s3;
  reg signed [BOUND_W-1:0] int_on_end_s3;
  reg signed [BOUND_W-1:0] int_pre_hi_s3;
  reg signed [BOUND_W-1:0] int_pre_lo_s3;
  reg signed [BOUND_W-1:0] int_post_hi_s3;
  reg signed [BOUND_W-1:0] int_post_lo_s3;
  reg [LAG_W-1:0] int_centre_s3;
  reg [LEVER_W-1:0] int_lever_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_valid_s3 <= 1'b0;
    end else begin
      int_valid_s3 <= int_valid_s2;
    end
  end

  always @(posedge clk) begin
    int_ctl_s3     <= int_ctl_s2;
    int_tag_s3     <= int_tag_s2;
    int_data_s3    <= int_data_s2;
    int_delay_s3   <= dly_rd_data;
    int_tail_s3    <= int_tail_s2;
    int_linear_s3  <= int_linear_s2;
    int_on_hi_s3   <= int_row_ext_s2;
    int_on_lo_s3   <= int_row_ext_s2 - int_span_ext_s2;
    int_on_end_s3  <= int_row_ext_s2 - int_width_ext_s2;
    int_pre_hi_s3  <= int_row_ext_s2 + int_guard_pre_ext_s2;
    int_pre_lo_s3  <= int_row_ext_s2 + int_guard_ext_s2;
    int_post_hi_s3 <= int_row_ext_s2 - int_span_guard_ext_s2;
    int_post_lo_s3 <= int_row_ext_s2 - int_span_guard_post_ext_s2;
    int_centre_s3  <= int_centre_s2;
    int_lever_s3   <= int_lever_s2;
  end

  // stage 4: lane weights, state read
  reg int_valid_s4;
  reg [CTL_W-1:0] int_ctl_s4;
  reg [TAG_W-1:0] int_tag_s4;
  reg [HVF_BEAT_W-1:0] int_data_s4;
  reg [HVF_WIN_W-1:0] int_tail_s4;
  reg [HVF_LANES*HVF_WEIGHT_W-1:0] int_weight_s4;
  reg [HVF_LANES*HVF_TWT_W-1:0] int_moment_weight_s4;
  reg [HVF_LANES*HVF_DFRAC_W-1:0] int_frac_s4;
  reg [HVF_LANES-1:0] int_off_s4;
  wire [HVF_LANES*HVF_WEIGHT_W-1:0] int_weight_s3;
  wire [HVF_LANES*HVF_TWT_W-1:0] int_moment_weight_s3;
  wire [HVF_LANES*HVF_DFRAC_W-1:0] int_frac_s3;
  wire [HVF_LANES-1:0] int_off_s3;
  wire [HVF_SBGRP_W-1:0] int_group_s4 = int_tag_s4[HVF_FLAGS_W+HVF_REASON_W+:HVF_SBGRP_W];

  genvar lane;
  generate
    for (lane = 0; lane < HVF_LANES; lane = lane + 1) begin : g_class
      wire [HVF_DENTRY_W-1:0] int_entry_s3 = int_delay_s3[lane*HVF_DENTRY_W+:HVF_DENTRY_W];
      wire signed [BOUND_W-1:0] int_d_s3 = {
        {(BOUND_W - HVF_DELAY_W) {1'b0}}, int_entry_s3[HVF_DENT_ROWS_LSB+:HVF_DELAY_W]
      };
      // a fraction in a nearest-mode job is ignored, so its weights and h stay those of f = 0
      wire [HVF_DFRAC_W-1:0] int_f_s3 = int_linear_s3 ?
          int_entry_s3[HVF_DENT_FRAC_LSB+:HVF_DFRAC_W] : {HVF_DFRAC_W{1'b0}};
      wire [HVF_WEIGHT_W-1:0] int_f_ext_s3 = {1'b0, int_f_s3};
      wire [HVF_WEIGHT_W-1:0] int_full_s3 = {1'b1, {HVF_DFRAC_W{1'b0}}};
      wire int_in_on_s3 = (int_d_s3 <= int_on_hi_s3) & (int_d_s3 > int_on_lo_s3);
      wire int_at_start_s3 = (int_d_s3 == int_on_hi_s3);
      wire int_at_end_s3 = (int_d_s3 == int_on_end_s3);
      wire int_in_pre_s3 = (int_d_s3 <= int_pre_hi_s3) & (int_d_s3 > int_pre_lo_s3);
      wire int_in_post_s3 = (int_d_s3 <= int_post_hi_s3) & (int_d_s3 > int_post_lo_s3);
      reg [HVF_WEIGHT_W-1:0] int_w_s3;
      reg [HVF_TWT_W-1:0] int_t_s3;

      // edge weights
      always @(*) begin
        if (!int_in_on_s3) begin
          int_w_s3 = {HVF_WEIGHT_W{1'b0}};
        end else if (int_at_start_s3) begin
          int_w_s3 = int_full_s3 - int_f_ext_s3;
        end else if (int_at_end_s3) begin
          int_w_s3 = int_f_ext_s3;
        end else begin
          int_w_s3 = int_full_s3;
        end
      end

      // moment weight t = a (2p - W + 1) - 2f [p >= 1], modulo 2^HVF_TWT_W
      wire [LAG_W-1:0] int_lag_s3 = int_centre_s3 - {
        int_entry_s3[HVF_DENT_ROWS_LSB+:LAG_W-1], 1'b0
      };
      wire [HVF_TWT_W-1:0] int_inner_s3 = {int_lag_s3, {HVF_DFRAC_W{1'b0}}} - {
        {(LAG_W - 1) {1'b0}}, int_f_s3, 1'b0
      };

      // edge rows share one multiply: (f - 256)(W - 1) at p = 0 and f (W - 1) at p = W
      wire signed [HVF_WEIGHT_W-1:0] int_edge_a_s3 = {int_at_start_s3, int_f_s3};
      wire signed [LEVER_W:0] int_lever_ext_s3 = {1'b0, int_lever_s3};
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [EDGE_PROD_W-1:0] int_edge_t_s3 = int_edge_a_s3 * int_lever_ext_s3;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(*) begin
        if (!int_in_on_s3) begin
          int_t_s3 = {HVF_TWT_W{1'b0}};
        end else if (int_at_start_s3 | int_at_end_s3) begin
          int_t_s3 = int_edge_t_s3[HVF_TWT_W-1:0];
        end else begin
          int_t_s3 = int_inner_s3;
        end
      end

      assign int_weight_s3[lane*HVF_WEIGHT_W+:HVF_WEIGHT_W] = int_w_s3;
      assign int_moment_weight_s3[lane*HVF_TWT_W+:HVF_TWT_W] = int_t_s3;
      assign int_frac_s3[lane*HVF_DFRAC_W+:HVF_DFRAC_W] = int_f_s3;
      assign int_off_s3[lane] = int_in_pre_s3 | int_in_post_s3;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_valid_s4 <= 1'b0;
    end else begin
      int_valid_s4 <= int_valid_s3;
    end
  end

  always @(posedge clk) begin
    int_ctl_s4    <= int_ctl_s3;
    int_tag_s4    <= int_tag_s3;
    int_data_s4   <= int_data_s3;
    int_tail_s4   <= int_tail_s3;
    int_weight_s4 <= int_ctl_s3[CTL_TOKEN] ? {(HVF_LANES * HVF_WEIGHT_W) {1'b0}} : int_weight_s3;
    int_frac_s4   <= int_ctl_s3[CTL_TOKEN] ? {(HVF_LANES * HVF_DFRAC_W) {1'b0}} : int_frac_s3;
    int_off_s4    <= int_ctl_s3[CTL_TOKEN] ? {HVF_LANES{1'b0}} : int_off_s3;
  end

  always @(posedge clk) begin
    int_moment_weight_s4 <= int_ctl_s3[CTL_TOKEN] ? {(HVF_LANES * HVF_TWT_W) {1'b0}} :
        int_moment_weight_s3;
  end

  // stage 5: lane increments and forwarding selects
  reg int_valid_s5;
  reg [CTL_W-1:0] int_ctl_s5;
  reg [TAG_W-1:0] int_tag_s5;
  reg [HVF_WIN_W-1:0] int_tail_s5;
  reg [HVF_LANES*ON_ADD_W-1:0] int_on_add_s5;
  reg [HVF_LANES*HVF_SAMPLE_W-1:0] int_off_add_s5;
  reg [HVF_LANES*SQ_W-1:0] int_sq_add_s5;
  reg [HVF_LANES*MOM_ADD_W-1:0] int_mom_add_s5;
  reg [HVF_LANES*HVF_DFRAC_W-1:0] int_frac_s5;
  reg int_fwd1_s5;
  reg int_fwd2_s5;
  reg int_rd_s5;
  wire [HVF_LANES*ON_ADD_W-1:0] int_on_add_s4;
  wire [HVF_LANES*HVF_SAMPLE_W-1:0] int_off_add_s4;
  wire [HVF_LANES*SQ_W-1:0] int_sq_add_s4;
  wire [HVF_LANES*MOM_ADD_W-1:0] int_mom_add_s4;
  wire [HVF_SBGRP_W-1:0] int_group_s5 = int_tag_s5[HVF_FLAGS_W+HVF_REASON_W+:HVF_SBGRP_W];

  // the weight multiply stays ahead of the read-modify-write, so forwarding keeps its one cycle
  generate
    for (lane = 0; lane < HVF_LANES; lane = lane + 1) begin : g_incr
      wire [HVF_SAMPLE_W-1:0] int_x_s4 = int_data_s4[lane*HVF_SAMPLE_W+:HVF_SAMPLE_W];
      wire [HVF_WEIGHT_W-1:0] int_w_s4 = int_weight_s4[lane*HVF_WEIGHT_W+:HVF_WEIGHT_W];
      wire signed [HVF_SAMPLE_W:0] int_x_ext_s4 = {1'b0, int_x_s4};
      wire signed [HVF_TWT_W-1:0] int_t_s4 = int_moment_weight_s4[lane*HVF_TWT_W+:HVF_TWT_W];
      wire signed [MOM_ADD_W-1:0] int_xt_s4 = int_x_ext_s4 * int_t_s4;
      wire [SQ_W-1:0] int_sq_s4 = int_x_s4 * int_x_s4;
      assign int_on_add_s4[lane*ON_ADD_W+:ON_ADD_W] = int_x_s4 * int_w_s4;
      assign int_mom_add_s4[lane*MOM_ADD_W+:MOM_ADD_W] = int_xt_s4;
      assign int_off_add_s4[lane*HVF_SAMPLE_W+:HVF_SAMPLE_W] = int_off_s4[lane] ? int_x_s4 :
          {HVF_SAMPLE_W{1'b0}};
      assign int_sq_add_s4[lane*SQ_W+:SQ_W] = int_off_s4[lane] ? int_sq_s4 : {SQ_W{1'b0}};
    end
  endgenerate

  // state words, one per channel group of the subband
  // a first or token beat starts from zero and reads no state
  wire int_zero_s4 = int_ctl_s4[CTL_FIRST] | int_ctl_s4[CTL_TOKEN];
  wire int_ram_ren = int_valid_s4 & ~int_zero_s4;
  wire [HVF_WORD_W-1:0] int_ram_rdata;
  reg int_valid_s6;
  reg [CTL_W-1:0] int_ctl_s6;
  reg [TAG_W-1:0] int_tag_s6;
  reg [HVF_WORD_W-1:0] int_state_s6;
  reg [HVF_WORD_W-1:0] int_state_s7;
  wire [HVF_SBGRP_W-1:0] int_group_s6 = int_tag_s6[HVF_FLAGS_W+HVF_REASON_W+:HVF_SBGRP_W];
  wire int_wr_s5 = int_valid_s5 & ~int_ctl_s5[CTL_TOKEN] & ~int_ctl_s5[CTL_LAST];
  wire int_wr_s6 = int_valid_s6 & ~int_ctl_s6[CTL_TOKEN] & ~int_ctl_s6[CTL_LAST];

  hvf_ram_1r1w #(
      .WIDTH(HVF_WORD_W),
      .DEPTH(HVF_SBGRP_MAX)
  ) u_state_ram (
      .clk  (clk),
      .wen  (int_wr_s6),
      .waddr(int_group_s6),
      .wdata(int_state_s6),
      .ren  (int_ram_ren),
      .raddr(int_group_s4),
      .rdata(int_ram_rdata)
  );

  // the word read at stage 4 misses writes of the two beats ahead of it, so
  // the base is one of three one-hot selects, none for a first or token beat;
  // they have no reset, like the stage's other control bits, so synthesis may
  // copy them across the word
  wire int_hit1_s4 = int_valid_s4 & int_wr_s5 & (int_group_s4 == int_group_s5);
  wire int_hit2_s4 = int_valid_s4 & int_wr_s6 & (int_group_s4 == int_group_s6);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_valid_s5 <= 1'b0;
    end else begin
      int_valid_s5 <= int_valid_s4;
    end
  end

  always @(posedge clk) begin
    int_fwd1_s5 <= ~int_zero_s4 & int_hit1_s4;
    int_fwd2_s5 <= ~int_zero_s4 & ~int_hit1_s4 & int_hit2_s4;
    int_rd_s5   <= ~int_zero_s4 & ~int_hit1_s4 & ~int_hit2_s4;
  end

  always @(posedge clk) begin
    int_ctl_s5     <= int_ctl_s4;
    int_tag_s5     <= int_tag_s4;
    int_tail_s5    <= int_tail_s4;
    int_on_add_s5  <= int_on_add_s4;
    int_off_add_s5 <= int_off_add_s4;
    int_sq_add_s5  <= int_sq_add_s4;
    int_mom_add_s5 <= int_mom_add_s4;
    int_frac_s5    <= int_frac_s4;
  end

  // stage 5: read, update
  wire [HVF_WORD_W-1:0] int_base_s5 = ({HVF_WORD_W{int_fwd1_s5}} & int_state_s6) |
      ({HVF_WORD_W{int_fwd2_s5}} & int_state_s7) | ({HVF_WORD_W{int_rd_s5}} & int_ram_rdata);

  wire [HVF_WORD_W-1:0] int_state_s5;
  generate
    for (lane = 0; lane < HVF_LANES; lane = lane + 1) begin : g_update
      wire [HVF_STATE_W-1:0] int_old_s5 = int_base_s5[lane*HVF_STATE_W+:HVF_STATE_W];
      wire [HVF_ONS_W-1:0] int_ons_s5 = int_old_s5[ONS_LSB+:HVF_ONS_W] + {
        {(HVF_ONS_W - ON_ADD_W) {1'b0}}, int_on_add_s5[lane*ON_ADD_W+:ON_ADD_W]
      };
      wire [HVF_OFS_W-1:0] int_ofs_s5 = int_old_s5[OFS_LSB+:HVF_OFS_W] + {
        {(HVF_OFS_W - HVF_SAMPLE_W) {1'b0}}, int_off_add_s5[lane*HVF_SAMPLE_W+:HVF_SAMPLE_W]
      };
      wire [HVF_SQS_W-1:0] int_sqs_s5 = int_old_s5[SQS_LSB+:HVF_SQS_W] + {
        {(HVF_SQS_W - SQ_W) {1'b0}}, int_sq_add_s5[lane*SQ_W+:SQ_W]
      };
      // moment by carry select: the low part takes the product, the high part only its sign
      // and the carry, so the loop is no longer than the square sum's
      wire [MOM_ADD_W-1:0] int_xt_s5 = int_mom_add_s5[lane*MOM_ADD_W+:MOM_ADD_W];
      wire int_xt_neg_s5 = int_xt_s5[MOM_ADD_W-1];
      wire [MOM_ADD_W:0] int_mom_lo_s5 = {1'b0, int_old_s5[MOM_LSB+:MOM_ADD_W]} + {1'b0, int_xt_s5};
      wire [MOM_HI_W-1:0] int_mom_hi_old_s5 = int_old_s5[MOM_LSB+MOM_ADD_W+:MOM_HI_W];
      wire [MOM_HI_W-1:0] int_mom_hi_down_s5 = int_mom_hi_old_s5 - 1'b1;
      wire [MOM_HI_W-1:0] int_mom_hi_up_s5 = int_mom_hi_old_s5 + 1'b1;
      wire [MOM_HI_W-1:0] int_mom_hi_carry_s5 = int_xt_neg_s5 ? int_mom_hi_old_s5 : int_mom_hi_up_s5;
      wire [MOM_HI_W-1:0] int_mom_hi_plain_s5 = int_xt_neg_s5 ? int_mom_hi_down_s5 :
          int_mom_hi_old_s5;
      wire [HVF_MOM_W-1:0] int_mom_s5 = {
        int_mom_lo_s5[MOM_ADD_W] ? int_mom_hi_carry_s5 : int_mom_hi_plain_s5,
        int_mom_lo_s5[MOM_ADD_W-1:0]
      };
      assign int_state_s5[lane*HVF_STATE_W+:HVF_STATE_W] = {
        int_mom_s5, int_sqs_s5, int_ofs_s5, int_ons_s5
      };
    end
  endgenerate

  // edge term h = f (256 - f), at most 2^14, so the top bits of the product are zero
  wire [HVF_LANES*HVF_H_W-1:0] int_h_s5;
  generate
    for (lane = 0; lane < HVF_LANES; lane = lane + 1) begin : g_edge
      wire [HVF_DFRAC_W-1:0] int_f_s5 = int_frac_s5[lane*HVF_DFRAC_W+:HVF_DFRAC_W];
      wire [HVF_WEIGHT_W-1:0] int_rest_s5 = {1'b1, {HVF_DFRAC_W{1'b0}}} - {1'b0, int_f_s5};
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PROD_W-1:0] int_prod_s5 = int_f_s5 * int_rest_s5;
      /* verilator lint_on UNUSEDSIGNAL */
      assign int_h_s5[lane*HVF_H_W+:HVF_H_W] = int_prod_s5[HVF_H_W-1:0];
    end
  endgenerate

  // subband flags and job drop reason so far
  reg [HVF_FLAGS_W-1:0] int_flags_acc;
  reg [HVF_REASON_W-1:0] int_drop_acc;
  wire [HVF_FLAGS_W-1:0] int_flags_s5 = int_flags_acc | int_tag_s5[HVF_REASON_W+:HVF_FLAGS_W];
  wire [HVF_REASON_W-1:0] int_beat_drop_s5 = int_tag_s5[0+:HVF_REASON_W];
  wire [HVF_REASON_W-1:0] int_drop_s5 = (int_drop_acc != {HVF_REASON_W{1'b0}}) ? int_drop_acc :
      int_beat_drop_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_flags_acc <= {HVF_FLAGS_W{1'b0}};
      int_drop_acc  <= {HVF_REASON_W{1'b0}};
    end else if (int_valid_s5) begin
      int_flags_acc <= int_ctl_s5[CTL_SB_END] ? {HVF_FLAGS_W{1'b0}} : int_flags_s5;
      int_drop_acc  <= int_ctl_s5[CTL_JOB_END] ? {HVF_REASON_W{1'b0}} : int_drop_s5;
    end
  end

  // the slot descriptor holds until the job-end word has left
  wire [HVF_JOB_W-1:0] int_job_s5 = int_ctl_s5[CTL_SLOT] ? dly_slot_job[HVF_JOB_W+:HVF_JOB_W] :
      dly_slot_job[0+:HVF_JOB_W];

  // stage 6: write back or send
  reg [HVF_JOB_W-1:0] int_job_s6;
  reg [HVF_WIN_W-1:0] int_tail_s6;
  reg [HVF_LANES*HVF_H_W-1:0] int_h_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_valid_s6 <= 1'b0;
    end else begin
      int_valid_s6 <= int_valid_s5;
    end
  end

  always @(posedge clk) begin
    int_ctl_s6 <= int_ctl_s5;
    int_tag_s6 <= {
      int_tag_s5[HVF_FLAGS_W+HVF_REASON_W+:HVF_SB_W+HVF_SBGRP_W], int_flags_s5, int_drop_s5
    };
    int_state_s6 <= int_state_s5;
    int_state_s7 <= int_state_s6;
    int_job_s6 <= int_job_s5;
    int_tail_s6 <= int_tail_s5;
    int_h_s6 <= int_h_s5;
  end

  // each lane of a final word is {h, M, S_2, S_1, S_on}
  generate
    for (lane = 0; lane < HVF_LANES; lane = lane + 1) begin : g_final
      assign int_fw_data[lane*HVF_FW_LANE_W+:HVF_FW_LANE_W] = {
        int_h_s6[lane*HVF_H_W+:HVF_H_W], int_state_s6[lane*HVF_STATE_W+:HVF_STATE_W]
      };
    end
  endgenerate

  assign int_fw_valid     = int_valid_s6 & (int_ctl_s6[CTL_LAST] | int_ctl_s6[CTL_TOKEN]);
  assign int_fw_sb        = int_tag_s6[HVF_SBGRP_W+HVF_FLAGS_W+HVF_REASON_W+:HVF_SB_W];
  assign int_fw_group     = int_group_s6;
  assign int_fw_sb_end    = int_ctl_s6[CTL_SB_END];
  assign int_fw_token     = int_ctl_s6[CTL_TOKEN];
  assign int_fw_flags     = int_tag_s6[HVF_REASON_W+:HVF_FLAGS_W];
  assign int_fw_drop      = int_tag_s6[0+:HVF_REASON_W];
  assign int_fw_job_end   = int_ctl_s6[CTL_JOB_END];
  assign int_fw_job       = int_job_s6;
  assign int_fw_tail      = int_tail_s6;
  assign int_slot_free    = int_valid_s6 & int_ctl_s6[CTL_JOB_END];
  assign int_slot_free_id = int_ctl_s6[CTL_SLOT];

endmodule
