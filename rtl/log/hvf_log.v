module hvf_log (
    clk,
    rst_n,
    msk_sb_valid,
    msk_sb_ready,
    msk_sb_f,
    msk_sb_q,
    msk_sb_x,
    msk_sb_count,
    msk_sb_flags,
    msk_sb_drop,
    msk_sb_idx,
    msk_sb_last,
    msk_sb_job,
    log_sb_valid,
    log_sb_ready,
    log_sb_y,
    log_sb_wm,
    log_sb_we,
    log_sb_f,
    log_sb_q,
    log_sb_x,
    log_sb_count,
    log_sb_flags,
    log_sb_drop,
    log_sb_idx,
    log_sb_last,
    log_sb_job
);

  // shared include files, not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // subbands in
  input wire msk_sb_valid;
  output wire msk_sb_ready;
  input wire [HVF_F_W-1:0] msk_sb_f;
  input wire [HVF_Q_W-1:0] msk_sb_q;
  input wire [HVF_LF_W-1:0] msk_sb_x;
  input wire [HVF_SBCH_W-1:0] msk_sb_count;
  input wire [HVF_FLAGS_W-1:0] msk_sb_flags;
  input wire [HVF_REASON_W-1:0] msk_sb_drop;
  input wire [HVF_SB_W-1:0] msk_sb_idx;
  input wire msk_sb_last;
  input wire [HVF_JOB_W-1:0] msk_sb_job;

  // log-domain subbands out
  output wire log_sb_valid;
  input wire log_sb_ready;
  output wire [HVF_Y_W-1:0] log_sb_y;
  output wire [HVF_WM_W-1:0] log_sb_wm;
  output wire [HVF_WE_W-1:0] log_sb_we;
  output wire [HVF_F_W-1:0] log_sb_f;
  output wire [HVF_Q_W-1:0] log_sb_q;
  output wire [HVF_LF_W-1:0] log_sb_x;
  output wire [HVF_SBCH_W-1:0] log_sb_count;
  output wire [HVF_FLAGS_W-1:0] log_sb_flags;
  output wire [HVF_REASON_W-1:0] log_sb_drop;
  output wire [HVF_SB_W-1:0] log_sb_idx;
  output wire log_sb_last;
  output wire [HVF_JOB_W-1:0] log_sb_job;

  localparam integer MAG_W = HVF_F_W - 1;
  localparam integer NW_W = $clog2(3 * HVF_WIN_MAX + 1);
  localparam integer ARG_W = HVF_LOG_W + 2;
  localparam integer QUEUE_DEPTH = 16;
  // 2 log2(ln 2) in units of 2^-16
  localparam signed [ARG_W-1:0] LOG_LN2_TWICE = -69306;

  // side fields and results, queued in arrival order; the side fields take
  // two queues so that neither array exceeds 4,096 bits
  localparam integer SIDE_W = HVF_F_W + HVF_Q_W + HVF_LF_W + HVF_SBCH_W + HVF_FLAGS_W +
      HVF_REASON_W + HVF_SB_W + 1;
  localparam integer RES_W = HVF_Y_W + HVF_WM_W + HVF_WE_W;

  wire log_accept = msk_sb_valid & msk_sb_ready;
  wire log_release = log_sb_valid & log_sb_ready;

  // window of the job
  wire [HVF_WIN_W-1:0] log_on = msk_sb_job[HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W];
  wire [HVF_WIN_W-1:0] log_pre = msk_sb_job[HVF_JOB_WIN_LSB+HVF_WENT_PRE_LSB+:HVF_WIN_W];
  wire [HVF_WIN_W-1:0] log_post = msk_sb_job[HVF_JOB_WIN_LSB+HVF_WENT_POST_LSB+:HVF_WIN_W];
  wire [HVF_N_W-1:0] log_flank = {1'b0, log_pre} + {1'b0, log_post};
  wire [NW_W-1:0] log_flank_on = {{(NW_W - HVF_N_W) {1'b0}}, log_flank} +
      {{(NW_W - HVF_WIN_W) {1'b0}}, log_on};
  wire [HVF_N_W-1:0] log_flank_less = log_flank - {{(HVF_N_W - 1) {1'b0}}, 1'b1};

  // nonpositive fluence or zero variance, on a subband with no other flag
  wire log_neg = ~|msk_sb_flags & (msk_sb_f[HVF_F_W-1] | ~|msk_sb_f | ~|msk_sb_q);
  wire [HVF_FLAGS_W-1:0] log_flags_in = msk_sb_flags |
      ({{(HVF_FLAGS_W - 1) {1'b0}}, log_neg} << HVF_FLAG_NEG);

  // no subband is taken while in reset
  reg log_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_run_q <= 1'b0;
    end else begin
      log_run_q <= 1'b1;
    end
  end

  // input register
  reg log_valid_a;
  reg log_flagged_a;
  reg [MAG_W-1:0] log_f_a;
  reg [HVF_Q_W-1:0] log_q_a;
  reg [HVF_SBCH_W-1:0] log_count_a;
  reg [HVF_WIN_W-1:0] log_on_a;
  reg [HVF_N_W-1:0] log_flank_a;
  reg [NW_W-1:0] log_flank_on_a;
  reg [HVF_N_W-1:0] log_flank_less_a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_a <= 1'b0;
    end else begin
      log_valid_a <= log_accept;
    end
  end

  always @(posedge clk) begin
    if (log_accept) begin
      log_f_a          <= msk_sb_f[MAG_W-1:0];
      log_q_a          <= msk_sb_q;
      log_count_a      <= msk_sb_count;
      log_on_a         <= log_on;
      log_flank_a      <= log_flank;
      log_flank_on_a   <= log_flank_on;
      log_flank_less_a <= log_flank_less;
      log_flagged_a    <= |log_flags_in;
    end
  end

  // logarithms
  wire log_valid_core;
  wire [HVF_LOG_W-1:0] log_lf_core;
  wire [HVF_LOG_W-1:0] log_lq_core;
  wire [HVF_LOG_W-1:0] log_lon_core;
  wire [HVF_LOG_W-1:0] log_lflank_on_core;
  wire [HVF_LOG_W-1:0] log_lflank_less_core;
  wire [HVF_Y_W-1:0] log_lf_fine;
  wire [HVF_Y_W-1:0] log_ln_fine;
  wire [HVF_Y_W-1:0] log_lflank_fine;

  // the other cores run in lock step with this one
  /* verilator lint_off PINCONNECTEMPTY */
  hvf_log2 #(
      .IN_W(MAG_W)
  ) u_log2_f (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (log_valid_a),
      .in_data  (log_f_a),
      .out_valid(log_valid_core),
      .out_data (log_lf_core),
      .out_fine (log_lf_fine)
  );

  hvf_log2 #(
      .IN_W(HVF_Q_W)
  ) u_log2_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (log_valid_a),
      .in_data  (log_q_a),
      .out_valid(),
      .out_data (log_lq_core),
      .out_fine ()
  );

  hvf_log2 #(
      .IN_W(HVF_SBCH_W)
  ) u_log2_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (log_valid_a),
      .in_data  (log_count_a),
      .out_valid(),
      .out_data (),
      .out_fine (log_ln_fine)
  );

  hvf_log2 #(
      .IN_W(HVF_WIN_W)
  ) u_log2_on (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (log_valid_a),
      .in_data  (log_on_a),
      .out_valid(),
      .out_data (log_lon_core),
      .out_fine ()
  );

  hvf_log2 #(
      .IN_W(HVF_N_W)
  ) u_log2_flank (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (log_valid_a),
      .in_data  (log_flank_a),
      .out_valid(),
      .out_data (),
      .out_fine (log_lflank_fine)
  );

  hvf_log2 #(
      .IN_W(NW_W)
  ) u_log2_flank_on (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (log_valid_a),
      .in_data  (log_flank_on_a),
      .out_valid(),
      .out_data (log_lflank_on_core),
      .out_fine ()
  );

  hvf_log2 #(
      .IN_W(HVF_N_W)
  ) u_log2_flank_less (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (log_valid_a),
      .in_data  (log_flank_less_a),
      .out_valid(),
      .out_data (log_lflank_less_core),
      .out_fine ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ordinate and weight exponent
  wire signed [ARG_W-1:0] log_lf = {2'b00, log_lf_core};
  wire signed [ARG_W-1:0] log_lq = {2'b00, log_lq_core};
  wire signed [ARG_W-1:0] log_lon = {2'b00, log_lon_core};
  wire signed [ARG_W-1:0] log_lflank_on = {2'b00, log_lflank_on_core};
  wire signed [ARG_W-1:0] log_lflank_less = {2'b00, log_lflank_less_core};
  wire [HVF_Y_W-1:0] log_y_sum = log_lf_fine - log_lflank_fine - log_ln_fine;
  wire signed [ARG_W-1:0] log_arg_sum = (log_lf <<< 1) - log_lq - log_lon - log_lflank_on +
      log_lflank_less + LOG_LN2_TWICE;

  reg log_valid_b;
  reg [ARG_W-1:0] log_arg_b;
  reg [HVF_Y_W-1:0] log_y_b;
  reg [HVF_Y_W-1:0] log_y_c;
  reg [HVF_Y_W-1:0] log_y_d;
  reg [HVF_Y_W-1:0] log_y_e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_b <= 1'b0;
    end else begin
      log_valid_b <= log_valid_core;
    end
  end

  // y waits for the exponential; the flag of a subband follows its operands
  // so that a flagged result is zeroed before it is queued
  localparam integer FLAG_DELAY = 9;
  reg [FLAG_DELAY-1:0] log_flagged_d;

  always @(posedge clk) begin
    log_flagged_d <= {log_flagged_d[FLAG_DELAY-2:0], log_flagged_a};
    log_arg_b <= log_arg_sum;
    log_y_b <= log_y_sum;
    log_y_c <= log_y_b;
    log_y_d <= log_y_c;
    log_y_e <= log_y_d;
  end

  // weight
  wire log_valid_exp;
  wire [HVF_WM_W-1:0] log_wm_exp;
  wire [HVF_WE_W-1:0] log_we_exp;

  hvf_exp2 #(
      .IN_W (ARG_W),
      .EXP_W(HVF_WE_W)
  ) u_exp2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (log_valid_b),
      .in_data  (log_arg_b),
      .out_valid(log_valid_exp),
      .out_mant (log_wm_exp),
      .out_exp  (log_we_exp)
  );

  // queues; every accepted subband owns a place in both
  wire [SIDE_W-1:0] log_side_in = {
    msk_sb_f, msk_sb_q, msk_sb_x, msk_sb_count, log_flags_in, msk_sb_drop, msk_sb_idx, msk_sb_last
  };
  wire [SIDE_W-1:0] log_side_out;
  wire [HVF_JOB_W-1:0] log_job_out;
  wire log_side_full;
  wire [RES_W-1:0] log_res_out;
  wire log_res_empty;

  /* verilator lint_off PINCONNECTEMPTY */
  hvf_fifo #(
      .WIDTH(SIDE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_side_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (log_accept),
      .push_data  (log_side_in),
      .pop        (log_release),
      .pop_data   (log_side_out),
      .full       (log_side_full),
      .empty      (),
      .almost_full(),
      .count      ()
  );

  hvf_fifo #(
      .WIDTH(HVF_JOB_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_job_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (log_accept),
      .push_data  (msk_sb_job),
      .pop        (log_release),
      .pop_data   (log_job_out),
      .full       (),
      .empty      (),
      .almost_full(),
      .count      ()
  );

  hvf_fifo #(
      .WIDTH(RES_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_res_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (log_valid_exp),
      .push_data  (log_flagged_d[FLAG_DELAY-1] ? {RES_W{1'b0}} : {log_y_e, log_wm_exp, log_we_exp}),
      .pop        (log_release),
      .pop_data   (log_res_out),
      .full       (),
      .empty      (log_res_empty),
      .almost_full(),
      .count      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // outputs
  assign msk_sb_ready = log_run_q & ~log_side_full;
  assign log_sb_valid = ~log_res_empty;
  assign {log_sb_f, log_sb_q, log_sb_x, log_sb_count, log_sb_flags, log_sb_drop, log_sb_idx,
          log_sb_last} = log_side_out;
  assign log_sb_job = log_job_out;
  assign log_sb_y = log_res_out[RES_W-1-:HVF_Y_W];
  assign log_sb_wm = log_res_out[HVF_WE_W+:HVF_WM_W];
  assign log_sb_we = log_res_out[HVF_WE_W-1:0];

endmodule
