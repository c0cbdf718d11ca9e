module hvf_log (
    clk,
    rst_n,
    msk_sb_valid,
    msk_sb_ready,
    msk_sb_f,
    msk_sb_q,
    msk_sb_p,
    msk_sb_t,
    msk_sb_x,
    msk_sb_count,
    msk_sb_flags,
    msk_sb_drop,
    msk_sb_idx,
    msk_sb_last,
    msk_sb_job,
    msk_sb_tail,
    log_sb_valid,
    log_sb_ready,
    log_sb_y,
    log_sb_wm,
    log_sb_we,
    log_sb_tau,
    log_sb_twm,
    log_sb_twe,
    log_sb_terr,
    log_sb_f,
    log_sb_q,
    log_sb_p,
    log_sb_t,
    log_sb_x,
    log_sb_count,
    log_sb_flags,
    log_sb_drop,
    log_sb_idx,
    log_sb_last,
    log_sb_job,
    log_sb_tail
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
  input wire [HVF_P_W-1:0] msk_sb_p;
  input wire [HVF_T_W-1:0] msk_sb_t;
  input wire [HVF_LF_W-1:0] msk_sb_x;
  input wire [HVF_SBCH_W-1:0] msk_sb_count;
  input wire [HVF_FLAGS_W-1:0] msk_sb_flags;
  input wire [HVF_REASON_W-1:0] msk_sb_drop;
  input wire [HVF_SB_W-1:0] msk_sb_idx;
  input wire msk_sb_last;
  input wire [HVF_JOB_W-1:0] msk_sb_job;
  input wire [HVF_WIN_W-1:0] msk_sb_tail;

  // log-domain subbands out
  output wire log_sb_valid;
  input wire log_sb_ready;
  output wire [HVF_Y_W-1:0] log_sb_y;
  output wire [HVF_WM_W-1:0] log_sb_wm;
  output wire [HVF_WE_W-1:0] log_sb_we;
  output wire [HVF_TAU_W-1:0] log_sb_tau;
  output wire [HVF_WM_W-1:0] log_sb_twm;
  output wire [HVF_WE_W-1:0] log_sb_twe;
  output wire [HVF_RES_W-1:0] log_sb_terr;
  output wire [HVF_F_W-1:0] log_sb_f;
  output wire [HVF_Q_W-1:0] log_sb_q;
  output wire [HVF_P_W-1:0] log_sb_p;
  output wire [HVF_T_W-1:0] log_sb_t;
  output wire [HVF_LF_W-1:0] log_sb_x;
  output wire [HVF_SBCH_W-1:0] log_sb_count;
  output wire [HVF_FLAGS_W-1:0] log_sb_flags;
  output wire [HVF_REASON_W-1:0] log_sb_drop;
  output wire [HVF_SB_W-1:0] log_sb_idx;
  output wire log_sb_last;
  output wire [HVF_JOB_W-1:0] log_sb_job;
  output wire [HVF_WIN_W-1:0] log_sb_tail;

  localparam integer MAG_W = HVF_F_W - 1;
  localparam integer NW_W = $clog2(3 * HVF_WIN_MAX + 1);
  localparam integer ARG_W = HVF_LOG_W + 2;
  // at least the arrival path's latency, so a ready sink takes one per cycle
  localparam integer QUEUE_DEPTH = 32;
  // -1 + 2 log2(ln 2) in units of 2^-16
  localparam signed [ARG_W-1:0] WEIGHT_OFFSET = -134842;
  // 8 fraction bits of F in units of 2^-20
  localparam [HVF_Y_W-1:0] Y_OFFSET = 8 << HVF_Y_FRAC;

  // U = 2^15 W (N + W) Q - N P from 16-bit slices of Q and P
  localparam integer A_W = HVF_WIN_W + NW_W;
  localparam integer SLICE_W = 16;
  localparam integer Q_SLICES = (HVF_Q_W + SLICE_W - 1) / SLICE_W;
  localparam integer P_SLICES = (HVF_P_W + SLICE_W - 1) / SLICE_W;
  localparam integer SLICES = (Q_SLICES > P_SLICES) ? Q_SLICES : P_SLICES;
  localparam integer PAD_W = SLICES * SLICE_W;
  localparam integer NP_W = HVF_N_W + SLICE_W;
  localparam integer TERM_W = A_W + SLICE_W + 15 + 1;

  // stages from the input register to the weight exponent
  localparam integer U_STAGES = 4;
  localparam integer LOG2_STAGES = 5;
  localparam integer EXP2_STAGES = 3;
  localparam integer ARG_DELAY = U_STAGES;
  localparam integer Y_DELAY = U_STAGES + EXP2_STAGES + 1;
  localparam integer FLAG_DELAY = U_STAGES + LOG2_STAGES + EXP2_STAGES + 1;

  // side fields and results, queued in arrival order
  localparam integer SIDE_W = HVF_F_W + HVF_Q_W + HVF_P_W + HVF_T_W + HVF_LF_W + HVF_SBCH_W +
      HVF_FLAGS_W + HVF_REASON_W + HVF_SB_W + 1 + HVF_JOB_W + HVF_WIN_W;
  localparam integer RES_W = HVF_Y_W + HVF_WM_W + HVF_WE_W;
  localparam integer ARR_W = HVF_TAU_W + HVF_WM_W + HVF_WE_W + HVF_RES_W;
  localparam [HVF_FLAGS_W-1:0] UNMEASURED = (1 << HVF_FLAG_GAP) | (1 << HVF_FLAG_RACE) |
      (1 << HVF_FLAG_RDERR) | (1 << HVF_FLAG_MASKED) | (1 << HVF_FLAG_NEG) | (1 << HVF_FLAG_TABLE);
  localparam [HVF_FLAGS_W-1:0] SPECTRAL = ~(1 << HVF_FLAG_ARRIVAL);

  wire log_accept = msk_sb_valid & msk_sb_ready;
  wire log_release = log_sb_valid & log_sb_ready;

  // window of the subband, whose on + tail fits HVF_WIN_W bits in every valid entry
  wire [HVF_WIN_W-1:0] log_on = msk_sb_job[HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W];
  wire [HVF_WIN_W-1:0] log_pre = msk_sb_job[HVF_JOB_WIN_LSB+HVF_WENT_PRE_LSB+:HVF_WIN_W];
  wire [HVF_WIN_W-1:0] log_post = msk_sb_job[HVF_JOB_WIN_LSB+HVF_WENT_POST_LSB+:HVF_WIN_W];
  wire [HVF_WIN_W-1:0] log_w = log_on + msk_sb_tail;
  wire [HVF_N_W-1:0] log_flank = {1'b0, log_pre} + {1'b0, log_post};
  wire [NW_W-1:0] log_flank_on = {{(NW_W - HVF_N_W) {1'b0}}, log_flank} +
      {{(NW_W - HVF_WIN_W) {1'b0}}, log_w};
  wire [HVF_N_W-1:0] log_flank_less = log_flank - {{(HVF_N_W - 1) {1'b0}}, 1'b1};

  // nonpositive fluence or zero variance, on a subband with no other flag
  wire log_neg = ~|msk_sb_flags & (msk_sb_f[HVF_F_W-1] | ~|msk_sb_f | ~|msk_sb_q);
  wire [HVF_FLAGS_W-1:0] log_flags_in = msk_sb_flags |
      ({{(HVF_FLAGS_W - 1) {1'b0}}, log_neg} << HVF_FLAG_NEG);

  // measured subbands of a window of two rows or more carry an arrival
  wire log_measured = ~msk_sb_f[HVF_F_W-1] & |msk_sb_f & |msk_sb_q & ~|(msk_sb_flags & UNMEASURED);
  wire log_timed = log_measured & |log_w[HVF_WIN_W-1:1];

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
  reg log_timed_a;
  reg [HVF_T_W-1:0] log_t_a;
  reg [MAG_W-1:0] log_f_a;
  reg [HVF_Q_W-1:0] log_q_a;
  reg [HVF_P_W-1:0] log_p_a;
  reg [HVF_SBCH_W-1:0] log_count_a;
  reg [HVF_WIN_W-1:0] log_w_a;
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
      log_p_a          <= msk_sb_p;
      log_count_a      <= msk_sb_count;
      log_w_a          <= log_w;
      log_flank_a      <= log_flank;
      log_flank_on_a   <= log_flank_on;
      log_flank_less_a <= log_flank_less;
      log_flagged_a    <= |(log_flags_in & SPECTRAL);
      log_timed_a      <= log_timed;
      log_t_a          <= msk_sb_t;
    end
  end

  // variance term U, valid U_STAGES cycles after the input register
  wire [PAD_W-1:0] log_q_pad = {{(PAD_W - HVF_Q_W) {1'b0}}, log_q_a};
  wire [PAD_W-1:0] log_p_pad = {{(PAD_W - HVF_P_W) {1'b0}}, log_p_a};

  reg log_valid_ub;
  reg log_valid_uc;
  reg log_valid_ud;
  reg log_valid_u;
  reg [A_W-1:0] log_area_b;
  reg [PAD_W-1:0] log_q_b;
  reg [SLICES*NP_W-1:0] log_np_b;
  reg [SLICES*TERM_W-1:0] log_term_c;
  wire [HVF_U_W-1:0] log_u;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_ub <= 1'b0;
      log_valid_uc <= 1'b0;
      log_valid_ud <= 1'b0;
      log_valid_u  <= 1'b0;
    end else begin
      log_valid_ub <= log_valid_a;
      log_valid_uc <= log_valid_ub;
      log_valid_ud <= log_valid_uc;
      log_valid_u  <= log_valid_ud;
    end
  end

  // each slice term is 2^15 W (N + W) Q_i - N P_i, signed
  reg [A_W+SLICE_W-1:0] log_area_q;
  reg [SLICES*TERM_W-1:0] log_term;
  integer term_slice;

  always @(*) begin
    log_term = {(SLICES * TERM_W) {1'b0}};
    for (term_slice = 0; term_slice < SLICES; term_slice = term_slice + 1) begin
      log_area_q = log_area_b * log_q_b[term_slice*SLICE_W+:SLICE_W];
      log_term[term_slice*TERM_W+:TERM_W] =
          ({{(TERM_W - A_W - SLICE_W) {1'b0}}, log_area_q} << 15) -
          {{(TERM_W - NP_W) {1'b0}}, log_np_b[term_slice*NP_W+:NP_W]};
    end
  end

  reg [SLICES*NP_W-1:0] log_np;
  integer np_slice;

  always @(*) begin
    for (np_slice = 0; np_slice < SLICES; np_slice = np_slice + 1) begin
      log_np[np_slice*NP_W+:NP_W] = log_flank_a * log_p_pad[np_slice*SLICE_W+:SLICE_W];
    end
  end

  always @(posedge clk) begin
    log_area_b <= log_w_a * log_flank_on_a;
    log_q_b    <= log_q_pad;
    log_np_b   <= log_np;
    log_term_c <= log_term;
  end

  hvf_log_slice_sum #(
      .SLICES (SLICES),
      .SLICE_W(SLICE_W),
      .TERM_W (TERM_W),
      .SUM_W  (HVF_U_W)
  ) u_u_sum (
      .clk     (clk),
      .in_terms(log_term_c),
      .out_sum (log_u)
  );

  // logarithms
  wire log_valid_lu;
  wire [HVF_LOG_W-1:0] log_lf_core;
  wire [HVF_LOG_W-1:0] log_lu_core;
  wire [HVF_LOG_W-1:0] log_lflank_less_core;
  wire [HVF_Y_W-1:0] log_lf_fine;
  wire [HVF_Y_W-1:0] log_ln_fine;
  wire [HVF_Y_W-1:0] log_lflank_fine;
  wire [HVF_Y_W-1:0] log_lflank_less_fine;
  wire [HVF_Y_W-1:0] log_lu_fine;

  // the cores on the input register run in lock step with the one on U
  /* verilator lint_off PINCONNECTEMPTY */
  hvf_log2 #(
      .IN_W(MAG_W)
  ) u_log2_f (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (log_valid_a),
      .in_data  (log_f_a),
      .out_valid(),
      .out_data (log_lf_core),
      .out_fine (log_lf_fine)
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
      .IN_W(HVF_N_W)
  ) u_log2_flank_less (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (log_valid_a),
      .in_data  (log_flank_less_a),
      .out_valid(),
      .out_data (log_lflank_less_core),
      .out_fine (log_lflank_less_fine)
  );

  hvf_log2 #(
      .IN_W(HVF_U_W)
  ) u_log2_u (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (log_valid_u),
      .in_data  (log_u),
      .out_valid(log_valid_lu),
      .out_data (log_lu_core),
      .out_fine (log_lu_fine)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ordinate, and the weight exponent without log2 U
  wire signed [ARG_W-1:0] log_lf = {2'b00, log_lf_core};
  wire signed [ARG_W-1:0] log_lu = {2'b00, log_lu_core};
  wire signed [ARG_W-1:0] log_lflank_less = {2'b00, log_lflank_less_core};
  wire [HVF_Y_W-1:0] log_y_sum = log_lf_fine - log_lflank_fine - log_ln_fine - Y_OFFSET;
  wire signed [ARG_W-1:0] log_part_sum = (log_lf <<< 1) + log_lflank_less + WEIGHT_OFFSET;

  // both wait for log2 U, and y also for the exponential
  reg [ARG_DELAY*ARG_W-1:0] log_part_d;
  reg [Y_DELAY*HVF_Y_W-1:0] log_y_d;
  reg [FLAG_DELAY-1:0] log_flagged_d;
  wire [ARG_W-1:0] log_part = log_part_d[(ARG_DELAY-1)*ARG_W+:ARG_W];
  wire [HVF_Y_W-1:0] log_y = log_y_d[(Y_DELAY-1)*HVF_Y_W+:HVF_Y_W];

  always @(posedge clk) begin
    log_part_d <= {log_part_d[(ARG_DELAY-1)*ARG_W-1:0], log_part_sum};
    log_y_d <= {log_y_d[(Y_DELAY-1)*HVF_Y_W-1:0], log_y_sum};
    log_flagged_d <= {log_flagged_d[FLAG_DELAY-2:0], log_flagged_a};
  end

  reg log_valid_b;
  reg [ARG_W-1:0] log_arg_b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_b <= 1'b0;
    end else begin
      log_valid_b <= log_valid_lu;
    end
  end

  always @(posedge clk) begin
    log_arg_b <= $signed(log_part) - log_lu;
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

  // arrival, its weight and its error
  wire log_arr_valid;
  wire [HVF_TAU_W-1:0] log_tau;
  wire [HVF_WM_W-1:0] log_twm;
  wire [HVF_WE_W-1:0] log_twe;
  wire [HVF_RES_W-1:0] log_terr;

  hvf_log_arrival #(
      .MAG_W(MAG_W)
  ) u_arrival (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (log_valid_a),
      .in_timed  (log_timed_a),
      .in_f      (log_f_a),
      .in_t      (log_t_a),
      .in_q      (log_q_a),
      .in_p      (log_p_a),
      .in_w      (log_w_a),
      .in_lf     (log_lf_fine),
      .in_ln     (log_lflank_fine),
      .in_ln_less(log_lflank_less_fine),
      .in_lu     (log_lu_fine),
      .out_valid (log_arr_valid),
      .out_tau   (log_tau),
      .out_twm   (log_twm),
      .out_twe   (log_twe),
      .out_terr  (log_terr)
  );

  // queues; every accepted subband owns a place in each, and the side fields
  // are too wide for flops at this depth
  wire [SIDE_W-1:0] log_side_in = {
    msk_sb_f,
    msk_sb_q,
    msk_sb_p,
    msk_sb_t,
    msk_sb_x,
    msk_sb_count,
    log_flags_in,
    msk_sb_drop,
    msk_sb_idx,
    msk_sb_last,
    msk_sb_job,
    msk_sb_tail
  };
  wire [SIDE_W-1:0] log_side_out;
  wire log_side_full;
  wire [RES_W-1:0] log_res_out;
  wire [ARR_W-1:0] log_arr_out;
  wire log_arr_empty;

  /* verilator lint_off PINCONNECTEMPTY */
  hvf_fifo_ram #(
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
      .WIDTH(RES_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_res_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (log_valid_exp),
      .push_data  (log_flagged_d[FLAG_DELAY-1] ? {RES_W{1'b0}} : {log_y, log_wm_exp, log_we_exp}),
      .pop        (log_release),
      .pop_data   (log_res_out),
      .full       (),
      .empty      (),
      .almost_full(),
      .count      ()
  );

  // the arrival of a subband is always ready after its weight
  hvf_fifo #(
      .WIDTH(ARR_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_arr_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (log_arr_valid),
      .push_data  ({log_tau, log_twm, log_twe, log_terr}),
      .pop        (log_release),
      .pop_data   (log_arr_out),
      .full       (),
      .empty      (log_arr_empty),
      .almost_full(),
      .count      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // outputs
  assign msk_sb_ready = log_run_q & ~log_side_full;
  assign log_sb_valid = ~log_arr_empty;
  assign {log_sb_f, log_sb_q, log_sb_p, log_sb_t, log_sb_x, log_sb_count, log_sb_flags, log_sb_drop,
          log_sb_idx, log_sb_last, log_sb_job, log_sb_tail} = log_side_out;
  assign log_sb_y = log_res_out[RES_W-1-:HVF_Y_W];
  assign log_sb_wm = log_res_out[HVF_WE_W+:HVF_WM_W];
  assign log_sb_we = log_res_out[HVF_WE_W-1:0];
  assign {log_sb_tau, log_sb_twm, log_sb_twe, log_sb_terr} = log_arr_out;

endmodule
