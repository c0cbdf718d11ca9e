module hvf_fit (
    clk,
    rst_n,
    log_sb_valid,
    log_sb_ready,
    log_sb_y,
    log_sb_wm,
    log_sb_we,
    log_sb_f,
    log_sb_q,
    log_sb_p,
    log_sb_t,
    log_sb_tau,
    log_sb_twm,
    log_sb_twe,
    log_sb_terr,
    log_sb_tail,
    log_sb_x,
    log_sb_count,
    log_sb_flags,
    log_sb_drop,
    log_sb_idx,
    log_sb_last,
    log_sb_job,
    cfg_bank_param,
    cfg_bank_ref,
    cfg_vector_en,
    fit_res_valid,
    fit_res_ready,
    fit_res_job,
    fit_res_index,
    fit_res_err,
    fit_res_curv,
    fit_res_amp,
    fit_res_chi2,
    fit_res_count,
    fit_res_flags,
    fit_res_drop,
    fit_res_vec,
    fit_res_dm,
    fit_res_dm_err,
    fit_res_arr,
    fit_res_arr_err,
    fit_res_dm_chi2,
    fit_res_dm_count,
    fit_res_dm_singular,
    fit_vec_valid,
    fit_vec_ready,
    fit_vec_data,
    fit_vec_last
);

  // shared include files, not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // log-domain subbands
  input wire log_sb_valid;
  output wire log_sb_ready;
  input wire [HVF_Y_W-1:0] log_sb_y;
  input wire [HVF_WM_W-1:0] log_sb_wm;
  input wire [HVF_WE_W-1:0] log_sb_we;
  input wire [HVF_F_W-1:0] log_sb_f;
  input wire [HVF_Q_W-1:0] log_sb_q;
  input wire [HVF_P_W-1:0] log_sb_p;
  input wire [HVF_T_W-1:0] log_sb_t;
  input wire [HVF_TAU_W-1:0] log_sb_tau;
  input wire [HVF_WM_W-1:0] log_sb_twm;
  input wire [HVF_WE_W-1:0] log_sb_twe;
  input wire [HVF_RES_W-1:0] log_sb_terr;
  input wire [HVF_WIN_W-1:0] log_sb_tail;
  input wire [HVF_LF_W-1:0] log_sb_x;
  input wire [HVF_SBCH_W-1:0] log_sb_count;
  input wire [HVF_FLAGS_W-1:0] log_sb_flags;
  input wire [HVF_REASON_W-1:0] log_sb_drop;
  // the store is filled in arrival order; the checker holds the index to it
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HVF_SB_W-1:0] log_sb_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire log_sb_last;
  input wire [HVF_JOB_W-1:0] log_sb_job;

  // configuration
  input wire [2*HVF_BP_W-1:0] cfg_bank_param;
  input wire [2*HVF_SB_MAX*HVF_CONST_W-1:0] cfg_bank_ref;
  input wire cfg_vector_en;

  // results
  output wire fit_res_valid;
  input wire fit_res_ready;
  output wire [HVF_JOB_W-1:0] fit_res_job;
  output wire [HVF_RES_W-1:0] fit_res_index;
  output wire [HVF_RES_W-1:0] fit_res_err;
  output wire [HVF_RES_W-1:0] fit_res_curv;
  output wire [HVF_RES_W-1:0] fit_res_amp;
  output wire [HVF_RES_W-1:0] fit_res_chi2;
  output wire [6:0] fit_res_count;
  output wire [HVF_FLAGS_W-1:0] fit_res_flags;
  output wire [HVF_REASON_W-1:0] fit_res_drop;
  output wire fit_res_vec;
  output wire [HVF_RES_W-1:0] fit_res_dm;
  output wire [HVF_RES_W-1:0] fit_res_dm_err;
  output wire [HVF_RES_W-1:0] fit_res_arr;
  output wire [HVF_RES_W-1:0] fit_res_arr_err;
  output wire [HVF_DMCHI_W-1:0] fit_res_dm_chi2;
  output wire [6:0] fit_res_dm_count;
  output wire fit_res_dm_singular;

  // fluence vector words
  output wire fit_vec_valid;
  input wire fit_vec_ready;
  output wire [HVF_REC_W-1:0] fit_vec_data;
  output wire fit_vec_last;

  localparam integer COUNT_W = 7;
  localparam integer SLOT_W = HVF_SB_W + 1;
  localparam integer STORE_DEPTH = 2 << HVF_SB_W;
  localparam integer Q_WORD_W = 80;
  localparam integer T_WORD_W = 80;
  localparam integer P_WORD_W = 94;
  localparam integer VEC_LAST_INT = HVF_VEC_SB_WORDS - 1;
  localparam [2:0] VEC_LAST_WORD = VEC_LAST_INT[2:0];
  localparam integer DY_W = 30;
  localparam integer DX_W = 18;
  localparam integer SUM_W = 96;
  localparam integer FIX_W = 32;
  localparam integer DM_SUM_W = 104;
  localparam integer DM_FIX_W = 48;
  localparam integer DR_W = HVF_CONST_W + 1;
  localparam integer DT_W = HVF_TAU_W + 1;
  localparam integer ALPHA_W = 40;

  // store entry, most significant field first
  localparam integer E_WE_LSB = 0;
  localparam integer E_WM_LSB = E_WE_LSB + HVF_WE_W;
  localparam integer E_Y_LSB = E_WM_LSB + HVF_WM_W;
  localparam integer E_FLAGS_LSB = E_Y_LSB + HVF_Y_W;
  localparam integer E_COUNT_LSB = E_FLAGS_LSB + HVF_FLAGS_W;
  localparam integer E_X_LSB = E_COUNT_LSB + HVF_SBCH_W;
  localparam integer E_Q_LSB = E_X_LSB + HVF_LF_W;
  localparam integer E_F_LSB = E_Q_LSB + HVF_Q_W;
  localparam integer E_P_LSB = E_F_LSB + HVF_F_W;
  localparam integer E_T_LSB = E_P_LSB + HVF_P_W;
  localparam integer E_TAU_LSB = E_T_LSB + HVF_T_W;
  localparam integer E_TERR_LSB = E_TAU_LSB + HVF_TAU_W;
  localparam integer E_TWM_LSB = E_TERR_LSB + HVF_RES_W;
  localparam integer E_TWE_LSB = E_TWM_LSB + HVF_WM_W;
  localparam integer E_TAIL_LSB = E_TWE_LSB + HVF_WE_W;
  localparam integer ENTRY_W = E_TAIL_LSB + HVF_WIN_W;

  // control states
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_START = 4'd1;
  localparam [3:0] ST_PASS = 4'd2;
  localparam [3:0] ST_DRAIN = 4'd3;
  localparam [3:0] ST_SOLVE = 4'd4;
  localparam [3:0] ST_RESULT = 4'd5;
  localparam [3:0] ST_VEC_READ = 4'd6;
  localparam [3:0] ST_VEC_SEND = 4'd7;

  localparam [1:0] PASS_MEANS = 2'd1;
  localparam [1:0] PASS_MOMENTS = 2'd2;
  localparam [1:0] PASS_RESIDUAL = 2'd3;

  localparam [1:0] PROG_MEANS = 2'd0;
  localparam [1:0] PROG_SOLVE2 = 2'd1;
  localparam [1:0] PROG_SOLVE3 = 2'd2;
  localparam [1:0] PROG_CHI = 2'd3;

  localparam signed [HVF_WE_W-1:0] WEIGHT_EXP_MIN = {1'b1, {(HVF_WE_W - 1) {1'b0}}};
  localparam [HVF_FLAGS_W-1:0] ARRIVAL_ONLY = {{(HVF_FLAGS_W - 1) {1'b0}}, 1'b1} << HVF_FLAG_ARRIVAL;

  reg fit_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_run_q <= 1'b0;
    end else begin
      fit_run_q <= 1'b1;
    end
  end

  // collection into the store, one buffer per job
  reg [1:0] fit_full_q;
  reg fit_wr_sel_q;
  reg [HVF_SB_W-1:0] fit_wr_count_q;
  reg [HVF_JOB_W-1:0] fit_buf_job_q[0:1];
  reg [HVF_REASON_W-1:0] fit_buf_drop_q[0:1];
  reg [HVF_FLAGS_W-1:0] fit_buf_flags_q[0:1];
  reg [COUNT_W-1:0] fit_buf_used_q[0:1];
  reg [COUNT_W-1:0] fit_buf_total_q[0:1];
  reg [HVF_WE_W-1:0] fit_buf_emax_q[0:1];
  reg [HVF_LF_W-1:0] fit_buf_xmin_q[0:1];
  reg [HVF_LF_W-1:0] fit_buf_xmax_q[0:1];
  reg [COUNT_W-1:0] fit_buf_dm_used_q[0:1];
  reg [HVF_WE_W-1:0] fit_buf_dm_emax_q[0:1];

  wire fit_accept = log_sb_valid & log_sb_ready;
  wire fit_first = (fit_wr_count_q == {HVF_SB_W{1'b0}});
  // ARRIVAL keeps a subband in the spectral fit and out of the DM fit
  wire fit_sb_used = ~|(log_sb_flags & ~ARRIVAL_ONLY);
  wire fit_sb_dm_used = ~|log_sb_flags & log_sb_job[HVF_JOB_DMODE_LSB];
  wire fit_wr_buf = fit_wr_sel_q;

  // running values of the buffer being filled, the first subband starts them
  wire [HVF_REASON_W-1:0] fit_drop_run = fit_first ? {HVF_REASON_W{1'b0}} : fit_buf_drop_q[fit_wr_buf];
  wire [HVF_FLAGS_W-1:0] fit_flags_run = fit_first ? {HVF_FLAGS_W{1'b0}} : fit_buf_flags_q[fit_wr_buf];
  wire [COUNT_W-1:0] fit_used_run = fit_first ? {COUNT_W{1'b0}} : fit_buf_used_q[fit_wr_buf];
  wire [COUNT_W-1:0] fit_total_run = fit_first ? {COUNT_W{1'b0}} : fit_buf_total_q[fit_wr_buf];
  wire [HVF_WE_W-1:0] fit_emax_run = fit_first ? WEIGHT_EXP_MIN : fit_buf_emax_q[fit_wr_buf];
  wire fit_emax_raise = fit_sb_used & ($signed(log_sb_we) > $signed(fit_emax_run));
  wire [COUNT_W-1:0] fit_dm_used_run = fit_first ? {COUNT_W{1'b0}} : fit_buf_dm_used_q[fit_wr_buf];
  wire [HVF_WE_W-1:0] fit_dm_emax_run = fit_first ? WEIGHT_EXP_MIN : fit_buf_dm_emax_q[fit_wr_buf];
  wire fit_dm_emax_raise = fit_sb_dm_used & ($signed(log_sb_twe) > $signed(fit_dm_emax_run));
  wire fit_first_used = fit_sb_used & (fit_used_run == {COUNT_W{1'b0}});
  wire fit_xmin_lower = fit_first_used | ($signed(log_sb_x) < $signed(fit_buf_xmin_q[fit_wr_buf]));
  wire fit_xmax_raise = fit_first_used | ($signed(log_sb_x) > $signed(fit_buf_xmax_q[fit_wr_buf]));

  wire [ENTRY_W-1:0] fit_wr_entry = {
    log_sb_tail,
    log_sb_twe,
    log_sb_twm,
    log_sb_terr,
    log_sb_tau,
    log_sb_t,
    log_sb_p,
    log_sb_f,
    log_sb_q,
    log_sb_x,
    log_sb_count,
    log_sb_flags,
    log_sb_y,
    log_sb_wm,
    log_sb_we
  };

  assign log_sb_ready = fit_run_q & ~fit_full_q[fit_wr_sel_q];

  // solve control
  reg [3:0] fit_state_q;
  reg [1:0] fit_pass_q;
  reg fit_rd_sel_q;
  reg [COUNT_W-1:0] fit_rd_count_q;
  reg fit_rd_valid_q;
  reg [2:0] fit_vec_word_q;
  reg [HVF_JOB_W-1:0] fit_job_q;
  reg [HVF_REASON_W-1:0] fit_drop_q;
  reg [HVF_FLAGS_W-1:0] fit_flags_q;
  reg [COUNT_W-1:0] fit_used_q;
  reg [COUNT_W-1:0] fit_total_q;
  reg [HVF_WE_W-1:0] fit_emax_q;
  reg fit_mode_q;
  reg [HVF_DET_W-1:0] fit_det_q;
  reg fit_vec_q;
  reg fit_few_q;
  reg [3:0] fit_shift_q;
  reg fit_spec_few_q;
  reg fit_spec_run_q;
  reg fit_spec_done_q;
  reg fit_dm_on_q;
  reg fit_dm_few_q;
  reg fit_dm_run_q;
  reg fit_dm_done_q;
  reg [COUNT_W-1:0] fit_dm_used_q;
  reg [HVF_WE_W-1:0] fit_dm_emax_q;
  reg [HVF_WIN_W-1:0] fit_window_q;

  wire fit_rd_buf = fit_rd_sel_q;
  wire fit_bank = fit_buf_job_q[fit_rd_buf][HVF_JOB_BANK_LSB];
  wire [HVF_BP_W-1:0] fit_param = cfg_bank_param[fit_bank*HVF_BP_W+:HVF_BP_W];
  wire fit_mode = fit_param[HVF_BP_MODE_LSB];
  wire [COUNT_W-1:0] fit_needed = fit_mode ? 7'd3 : 7'd2;
  wire fit_start_spec_few = (fit_buf_used_q[fit_rd_buf] < fit_needed);
  wire fit_start_dm_on = fit_buf_job_q[fit_rd_buf][HVF_JOB_DMODE_LSB];
  wire fit_start_dm_few = (fit_buf_dm_used_q[fit_rd_buf] < 7'd2);

  wire fit_moments_busy;
  wire fit_solve_done;
  wire fit_solve_singular;
  wire fit_dm_moments_busy;
  wire fit_dm_solve_done;
  wire fit_dm_solve_singular;
  wire fit_pass_last = (fit_rd_count_q == fit_total_q - 1'b1);
  wire fit_vec_take = fit_vec_valid & fit_vec_ready;
  wire fit_vec_end = fit_vec_take & (fit_vec_word_q == VEC_LAST_WORD) & fit_pass_last;
  wire fit_release = ((fit_state_q == ST_RESULT) & fit_res_ready & ~fit_vec_q) | fit_vec_end;

  // store reads: the passes, then the vector
  wire fit_pass_read = (fit_state_q == ST_PASS);
  wire fit_vec_next = fit_vec_take & (fit_vec_word_q == VEC_LAST_WORD) & ~fit_pass_last;
  wire fit_rd_en = fit_pass_read | (fit_state_q == ST_VEC_READ) | fit_vec_next;
  // an index stays below the build's subband count
  /* verilator lint_off UNUSEDSIGNAL */
  wire [COUNT_W-1:0] fit_rd_index = fit_vec_next ? fit_rd_count_q + 1'b1 :
      ((fit_state_q == ST_VEC_READ) ? {COUNT_W{1'b0}} : fit_rd_count_q);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOT_W-1:0] fit_rd_addr = {fit_rd_buf, fit_rd_index[HVF_SB_W-1:0]};
  wire [SLOT_W-1:0] fit_wr_addr = {fit_wr_buf, fit_wr_count_q};
  wire [ENTRY_W-1:0] fit_rd_entry;

  // scale of the centred abscissa, so that the span of x fills 16 bits
  wire [HVF_LF_W:0] fit_span = {fit_buf_xmax_q[fit_rd_buf][HVF_LF_W-1], fit_buf_xmax_q[fit_rd_buf]} -
      {fit_buf_xmin_q[fit_rd_buf][HVF_LF_W-1], fit_buf_xmin_q[fit_rd_buf]};
  reg [3:0] fit_span_shift;
  integer bit_index;
  always @(*) begin
    fit_span_shift = 4'd0;
    for (bit_index = 0; bit_index < HVF_LF_W; bit_index = bit_index + 1) begin
      if (fit_span[bit_index]) begin
        fit_span_shift = 4'd15 - bit_index[3:0];
      end
    end
  end
  wire [3:0] fit_dx_shift = (fit_pass_q == PASS_MEANS) ? 4'd0 : fit_shift_q;

  reg  [1:0] fit_prog;
  always @(*) begin
    case (fit_pass_q)
      PASS_MEANS: fit_prog = PROG_MEANS;
      PASS_MOMENTS: fit_prog = fit_mode_q ? PROG_SOLVE3 : PROG_SOLVE2;
      default: fit_prog = PROG_CHI;
    endcase
  end

  // either fit can run alone; a solve that ends early leaves the passes to the other
  wire fit_job_start = (fit_state_q == ST_IDLE) & fit_full_q[fit_rd_sel_q];
  wire fit_solve_start = (fit_state_q == ST_DRAIN) & ~fit_moments_busy & ~fit_dm_moments_busy &
      ~fit_rd_valid_q;
  wire fit_spec_end = fit_spec_done_q | fit_solve_done | ~fit_spec_run_q;
  wire fit_dm_end = fit_dm_done_q | fit_dm_solve_done | ~fit_dm_run_q;
  wire fit_solve_end = (fit_state_q == ST_SOLVE) & fit_spec_end & fit_dm_end;
  wire fit_spec_next = fit_spec_run_q & ~fit_solve_singular;
  wire fit_dm_next = fit_dm_run_q & ~fit_dm_solve_singular;
  wire fit_clear = (fit_state_q == ST_START) | fit_solve_end;

  reg [1:0] fit_dm_prog;
  always @(*) begin
    case (fit_pass_q)
      PASS_MEANS: fit_dm_prog = PROG_MEANS;
      PASS_MOMENTS: fit_dm_prog = PROG_SOLVE2;
      default: fit_dm_prog = PROG_CHI;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_state_q     <= ST_IDLE;
      fit_pass_q      <= PASS_MEANS;
      fit_rd_sel_q    <= 1'b0;
      fit_rd_count_q  <= {COUNT_W{1'b0}};
      fit_rd_valid_q  <= 1'b0;
      fit_vec_word_q  <= 3'd0;
      fit_full_q      <= 2'b00;
      fit_wr_sel_q    <= 1'b0;
      fit_wr_count_q  <= {HVF_SB_W{1'b0}};
      fit_vec_q       <= 1'b0;
      fit_few_q       <= 1'b0;
      fit_spec_run_q  <= 1'b0;
      fit_spec_done_q <= 1'b0;
      fit_dm_run_q    <= 1'b0;
      fit_dm_done_q   <= 1'b0;
      fit_spec_few_q  <= 1'b0;
      fit_dm_on_q     <= 1'b0;
      fit_dm_few_q    <= 1'b0;
    end else begin
      fit_rd_valid_q <= fit_pass_read;

      // collection
      if (fit_accept) begin
        if (log_sb_last) begin
          fit_wr_count_q <= {HVF_SB_W{1'b0}};
          fit_wr_sel_q   <= ~fit_wr_sel_q;
        end else begin
          fit_wr_count_q <= fit_wr_count_q + 1'b1;
        end
      end
      if (fit_accept & log_sb_last) begin
        fit_full_q[fit_wr_buf] <= 1'b1;
      end
      if (fit_release) begin
        fit_full_q[fit_rd_buf] <= 1'b0;
        fit_rd_sel_q <= ~fit_rd_sel_q;
      end

      // passes and solve
      case (fit_state_q)
        ST_IDLE: begin
          if (fit_job_start) begin
            fit_few_q <= fit_start_spec_few & (~fit_start_dm_on | fit_start_dm_few);
            fit_spec_few_q <= fit_start_spec_few;
            fit_dm_on_q <= fit_start_dm_on;
            fit_dm_few_q <= fit_start_dm_few;
            fit_spec_run_q <= ~fit_start_spec_few;
            fit_dm_run_q <= fit_start_dm_on & ~fit_start_dm_few;
            fit_pass_q <= PASS_MEANS;
            fit_state_q <= ST_START;
          end
        end
        ST_START: begin
          fit_rd_count_q <= {COUNT_W{1'b0}};
          fit_state_q    <= fit_few_q ? ST_RESULT : ST_PASS;
          if (fit_few_q) begin
            fit_vec_q <= cfg_vector_en;
          end
        end
        ST_PASS: begin
          if (fit_pass_last) begin
            fit_state_q <= ST_DRAIN;
          end else begin
            fit_rd_count_q <= fit_rd_count_q + 1'b1;
          end
        end
        ST_DRAIN: begin
          if (fit_solve_start) begin
            fit_spec_done_q <= 1'b0;
            fit_dm_done_q   <= 1'b0;
            fit_state_q     <= ST_SOLVE;
          end
        end
        ST_SOLVE: begin
          if (fit_solve_done) fit_spec_done_q <= 1'b1;
          if (fit_dm_solve_done) fit_dm_done_q <= 1'b1;
          if (fit_solve_end) begin
            fit_rd_count_q <= {COUNT_W{1'b0}};
            fit_spec_run_q <= fit_spec_next;
            fit_dm_run_q   <= fit_dm_next;
            if ((fit_pass_q == PASS_RESIDUAL) | ~(fit_spec_next | fit_dm_next)) begin
              fit_state_q <= ST_RESULT;
              fit_vec_q   <= cfg_vector_en;
            end else begin
              fit_pass_q  <= fit_pass_q + 1'b1;
              fit_state_q <= ST_PASS;
            end
          end
        end
        ST_RESULT: begin
          if (fit_res_ready) begin
            fit_state_q <= fit_vec_q ? ST_VEC_READ : ST_IDLE;
          end
        end
        ST_VEC_READ: begin
          fit_rd_count_q <= {COUNT_W{1'b0}};
          fit_vec_word_q <= 3'd0;
          fit_state_q    <= ST_VEC_SEND;
        end
        ST_VEC_SEND: begin
          if (fit_vec_take) begin
            if (fit_vec_word_q == VEC_LAST_WORD) begin
              fit_vec_word_q <= 3'd0;
              if (fit_pass_last) begin
                fit_state_q <= ST_IDLE;
              end else begin
                fit_rd_count_q <= fit_rd_count_q + 1'b1;
              end
            end else begin
              fit_vec_word_q <= fit_vec_word_q + 1'b1;
            end
          end
        end
        default: fit_state_q <= ST_IDLE;
      endcase
    end
  end

  // per-buffer and per-job values, none with a reset. fit_mode_q is read only
  // when a solve starts, after the job start that loads it, and the others
  // leave the unit only as the payload of a result or a vector word.
  always @(posedge clk) begin
    if (fit_accept) begin
      fit_buf_job_q[fit_wr_buf] <= log_sb_job;
      fit_buf_drop_q[fit_wr_buf]  <= (fit_drop_run != {HVF_REASON_W{1'b0}}) ? fit_drop_run : log_sb_drop;
      fit_buf_flags_q[fit_wr_buf] <= fit_flags_run | log_sb_flags;
      fit_buf_used_q[fit_wr_buf] <= fit_used_run + {{(COUNT_W - 1) {1'b0}}, fit_sb_used};
      fit_buf_total_q[fit_wr_buf] <= fit_total_run + 1'b1;
      fit_buf_emax_q[fit_wr_buf] <= fit_emax_raise ? log_sb_we : fit_emax_run;
      if (fit_sb_used & fit_xmin_lower) fit_buf_xmin_q[fit_wr_buf] <= log_sb_x;
      if (fit_sb_used & fit_xmax_raise) fit_buf_xmax_q[fit_wr_buf] <= log_sb_x;
      fit_buf_dm_used_q[fit_wr_buf] <= fit_dm_used_run + {{(COUNT_W - 1) {1'b0}}, fit_sb_dm_used};
      fit_buf_dm_emax_q[fit_wr_buf] <= fit_dm_emax_raise ? log_sb_twe : fit_dm_emax_run;
    end
    if (fit_job_start) begin
      fit_job_q <= fit_buf_job_q[fit_rd_buf];
      fit_drop_q <= fit_buf_drop_q[fit_rd_buf];
      fit_flags_q <= fit_buf_flags_q[fit_rd_buf];
      fit_used_q <= fit_buf_used_q[fit_rd_buf];
      fit_total_q <= fit_buf_total_q[fit_rd_buf];
      fit_emax_q <= fit_buf_emax_q[fit_rd_buf];
      fit_mode_q <= fit_mode;
      fit_det_q <= fit_param[HVF_BP_DET_LSB+:HVF_DET_W];
      fit_shift_q <= fit_span_shift;
      fit_dm_used_q <= fit_buf_dm_used_q[fit_rd_buf];
      fit_dm_emax_q <= fit_buf_dm_emax_q[fit_rd_buf];
      fit_window_q <= fit_buf_job_q[fit_rd_buf][HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W];
    end
  end

  hvf_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(STORE_DEPTH)
  ) u_store (
      .clk  (clk),
      .wen  (fit_accept),
      .waddr(fit_wr_addr),
      .wdata(fit_wr_entry),
      .ren  (fit_rd_en),
      .raddr(fit_rd_addr),
      .rdata(fit_rd_entry)
  );

  // delay constant of the subband being read, beside the store's latency
  localparam integer REF_BANK_W = HVF_SB_MAX * HVF_CONST_W;
  wire fit_job_bank = fit_job_q[HVF_JOB_BANK_LSB];
  wire [REF_BANK_W-1:0] fit_ref_bank = fit_job_bank ? cfg_bank_ref[2*REF_BANK_W-1:REF_BANK_W] :
      cfg_bank_ref[REF_BANK_W-1:0];
  reg [HVF_CONST_W-1:0] fit_rd_ref_q;
  always @(posedge clk) begin
    if (fit_pass_read)
      fit_rd_ref_q <= fit_ref_bank[fit_rd_index[HVF_SB_W-1:0]*HVF_CONST_W+:HVF_CONST_W];
  end

  // moments
  wire [SUM_W-1:0] fit_sum_w;
  wire [SUM_W-1:0] fit_sum_wx;
  wire [SUM_W-1:0] fit_sum_wx2;
  wire [SUM_W-1:0] fit_sum_wx3;
  wire [SUM_W-1:0] fit_sum_wx4;
  wire [SUM_W-1:0] fit_sum_wr;
  wire [SUM_W-1:0] fit_sum_wxr;
  wire [SUM_W-1:0] fit_sum_wx2r;
  wire [SUM_W-1:0] fit_sum_wr2;
  // the means lie within the ranges of x and y
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FIX_W-1:0] fit_centre_x;
  wire [FIX_W-1:0] fit_centre_y;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FIX_W-1:0] fit_alpha;
  wire [FIX_W-1:0] fit_beta;
  wire [FIX_W-1:0] fit_gamma;
  wire [FIX_W-1:0] fit_index;
  wire [FIX_W-1:0] fit_err;
  wire [FIX_W-1:0] fit_curv;
  wire [FIX_W-1:0] fit_amp;
  wire [FIX_W-1:0] fit_chi2;

  hvf_fit_moments u_moments (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (fit_clear),
      .in_valid  (fit_rd_valid_q),
      .in_used   (~|(fit_rd_entry[E_FLAGS_LSB+:HVF_FLAGS_W] & ~ARRIVAL_ONLY)),
      .in_wm     (fit_rd_entry[E_WM_LSB+:HVF_WM_W]),
      .in_we     (fit_rd_entry[E_WE_LSB+:HVF_WE_W]),
      .in_x      (fit_rd_entry[E_X_LSB+:HVF_LF_W]),
      .in_y      (fit_rd_entry[E_Y_LSB+:HVF_Y_W]),
      .weight_max(fit_emax_q),
      .dx_shift  (fit_dx_shift),
      .centre_x  (fit_centre_x[DX_W-1:0]),
      .centre_y  (fit_centre_y[DY_W-1:0]),
      .coef_alpha(fit_alpha),
      .coef_beta (fit_beta),
      .coef_gamma(fit_gamma),
      .busy      (fit_moments_busy),
      .sum_w     (fit_sum_w),
      .sum_wx    (fit_sum_wx),
      .sum_wx2   (fit_sum_wx2),
      .sum_wx3   (fit_sum_wx3),
      .sum_wx4   (fit_sum_wx4),
      .sum_wr    (fit_sum_wr),
      .sum_wxr   (fit_sum_wxr),
      .sum_wx2r  (fit_sum_wx2r),
      .sum_wr2   (fit_sum_wr2)
  );

  hvf_fit_solve u_solve (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_start  (fit_job_start),
      .start      (fit_solve_start & fit_spec_run_q),
      .prog_select(fit_prog),
      .sum_w      (fit_sum_w),
      .sum_wx     (fit_sum_wx),
      .sum_wx2    (fit_sum_wx2),
      .sum_wx3    (fit_sum_wx3),
      .sum_wx4    (fit_sum_wx4),
      .sum_wr     (fit_sum_wr),
      .sum_wxr    (fit_sum_wxr),
      .sum_wx2r   (fit_sum_wx2r),
      .sum_wr2    (fit_sum_wr2),
      .det_thresh (fit_det_q),
      .weight_max (fit_emax_q),
      .dx_shift   (fit_dx_shift),
      .done       (fit_solve_done),
      .singular   (fit_solve_singular),
      .centre_x   (fit_centre_x),
      .centre_y   (fit_centre_y),
      .coef_alpha (fit_alpha),
      .coef_beta  (fit_beta),
      .coef_gamma (fit_gamma),
      .res_index  (fit_index),
      .res_err    (fit_err),
      .res_curv   (fit_curv),
      .res_amp    (fit_amp),
      .res_chi2   (fit_chi2)
  );

  // DM moments and solve
  wire [DM_SUM_W-1:0] fit_dm_sum_w;
  wire [DM_SUM_W-1:0] fit_dm_sum_wr;
  wire [DM_SUM_W-1:0] fit_dm_sum_wr2;
  wire [DM_SUM_W-1:0] fit_dm_sum_wt;
  wire [DM_SUM_W-1:0] fit_dm_sum_wrt;
  wire [DM_SUM_W-1:0] fit_dm_sum_wt2;
  wire [DR_W-1:0] fit_dm_centre_ref;
  wire [DT_W-1:0] fit_dm_centre_tau;
  wire [ALPHA_W-1:0] fit_dm_alpha;
  wire [DM_FIX_W-1:0] fit_dm_beta;
  wire [HVF_RES_W-1:0] fit_dm_offset;
  wire [HVF_RES_W-1:0] fit_dm_offset_err;
  wire [HVF_RES_W-1:0] fit_dm_arrival;
  wire [HVF_RES_W-1:0] fit_dm_arrival_err;
  wire [HVF_DMCHI_W-1:0] fit_dm_chi2;

  hvf_fit_dm_moments u_dm_moments (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (fit_clear),
      .in_valid  (fit_rd_valid_q),
      .in_used   (~|fit_rd_entry[E_FLAGS_LSB+:HVF_FLAGS_W] & fit_dm_on_q),
      .in_wm     (fit_rd_entry[E_TWM_LSB+:HVF_WM_W]),
      .in_we     (fit_rd_entry[E_TWE_LSB+:HVF_WE_W]),
      .in_ref    (fit_rd_ref_q),
      .in_tau    (fit_rd_entry[E_TAU_LSB+:HVF_TAU_W]),
      .in_tail   (fit_rd_entry[E_TAIL_LSB+:HVF_WIN_W]),
      .weight_max(fit_dm_emax_q),
      .centre_ref(fit_dm_centre_ref),
      .centre_tau(fit_dm_centre_tau),
      .coef_alpha(fit_dm_alpha),
      .coef_beta (fit_dm_beta),
      .busy      (fit_dm_moments_busy),
      .sum_w     (fit_dm_sum_w),
      .sum_wr    (fit_dm_sum_wr),
      .sum_wr2   (fit_dm_sum_wr2),
      .sum_wt    (fit_dm_sum_wt),
      .sum_wrt   (fit_dm_sum_wrt),
      .sum_wt2   (fit_dm_sum_wt2)
  );

  hvf_fit_dm_solve u_dm_solve (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_start  (fit_job_start),
      .start      (fit_solve_start & fit_dm_run_q),
      .prog_select(fit_dm_prog),
      .sum_w      (fit_dm_sum_w),
      .sum_wr     (fit_dm_sum_wr),
      .sum_wr2    (fit_dm_sum_wr2),
      .sum_wt     (fit_dm_sum_wt),
      .sum_wrt    (fit_dm_sum_wrt),
      .sum_wt2    (fit_dm_sum_wt2),
      .det_thresh (fit_det_q),
      .weight_max (fit_dm_emax_q),
      .window     (fit_window_q),
      .done       (fit_dm_solve_done),
      .singular   (fit_dm_solve_singular),
      .centre_ref (fit_dm_centre_ref),
      .centre_tau (fit_dm_centre_tau),
      .coef_alpha (fit_dm_alpha),
      .coef_beta  (fit_dm_beta),
      .res_dm     (fit_dm_offset),
      .res_dm_err (fit_dm_offset_err),
      .res_arr    (fit_dm_arrival),
      .res_arr_err(fit_dm_arrival_err),
      .res_chi2   (fit_dm_chi2)
  );

  // result; a singular fit reports zeros
  wire fit_singular = fit_spec_few_q | fit_solve_singular;
  wire [HVF_FLAGS_W-1:0] fit_singular_flag = {{(HVF_FLAGS_W - 1) {1'b0}}, fit_singular} <<
      HVF_FLAG_SINGULAR;

  assign fit_res_valid = (fit_state_q == ST_RESULT);
  assign fit_res_job   = fit_job_q;
  assign fit_res_index = fit_singular ? {HVF_RES_W{1'b0}} : fit_index;
  assign fit_res_err   = fit_singular ? {HVF_RES_W{1'b0}} : fit_err;
  assign fit_res_curv  = fit_singular ? {HVF_RES_W{1'b0}} : fit_curv;
  assign fit_res_amp   = fit_singular ? {HVF_RES_W{1'b0}} : fit_amp;
  assign fit_res_chi2  = fit_singular ? {HVF_RES_W{1'b0}} : fit_chi2;
  assign fit_res_count = fit_used_q;
  assign fit_res_flags = fit_flags_q | fit_singular_flag;
  assign fit_res_drop  = fit_drop_q;
  assign fit_res_vec   = fit_vec_q;

  // DM fields, all 0 in nearest mode
  wire fit_dm_singular = fit_dm_on_q & (fit_dm_few_q | fit_dm_solve_singular);
  wire fit_dm_zero = ~fit_dm_on_q | fit_dm_singular;

  assign fit_res_dm          = fit_dm_zero ? {HVF_RES_W{1'b0}} : fit_dm_offset;
  assign fit_res_dm_err      = fit_dm_zero ? {HVF_RES_W{1'b0}} : fit_dm_offset_err;
  assign fit_res_arr         = fit_dm_zero ? {HVF_RES_W{1'b0}} : fit_dm_arrival;
  assign fit_res_arr_err     = fit_dm_zero ? {HVF_RES_W{1'b0}} : fit_dm_arrival_err;
  assign fit_res_dm_chi2     = fit_dm_zero ? {HVF_DMCHI_W{1'b0}} : fit_dm_chi2;
  assign fit_res_dm_count    = fit_dm_used_q;
  assign fit_res_dm_singular = fit_dm_singular;

  // vector words of the subband on the store output
  wire [HVF_F_W-1:0] fit_vec_f = fit_rd_entry[E_F_LSB+:HVF_F_W];
  wire [Q_WORD_W-1:0] fit_vec_q_full = {
    {(Q_WORD_W - HVF_Q_W) {1'b0}}, fit_rd_entry[E_Q_LSB+:HVF_Q_W]
  };
  wire [P_WORD_W-1:0] fit_vec_p_full = {
    {(P_WORD_W - HVF_P_W) {1'b0}}, fit_rd_entry[E_P_LSB+:HVF_P_W]
  };
  wire [HVF_T_W-1:0] fit_vec_t = fit_rd_entry[E_T_LSB+:HVF_T_W];
  wire [T_WORD_W-1:0] fit_vec_t_full = {{(T_WORD_W - HVF_T_W) {fit_vec_t[HVF_T_W-1]}}, fit_vec_t};
  reg [HVF_REC_W-1:0] fit_vec_word;
  always @(*) begin
    case (fit_vec_word_q)
      3'd0: fit_vec_word = {{(HVF_REC_W - HVF_F_W) {fit_vec_f[HVF_F_W-1]}}, fit_vec_f};
      3'd1: fit_vec_word = fit_vec_q_full[HVF_REC_W-1:0];
      3'd2:
      fit_vec_word = {
        fit_vec_q_full[Q_WORD_W-1:HVF_REC_W],
        fit_rd_entry[E_FLAGS_LSB+:HVF_FLAGS_W],
        {(40 - HVF_LF_W - HVF_SBCH_W) {1'b0}},
        fit_rd_entry[E_COUNT_LSB+:HVF_SBCH_W],
        fit_rd_entry[E_X_LSB+:HVF_LF_W]
      };
      3'd3: fit_vec_word = fit_vec_p_full[HVF_REC_W-1:0];
      3'd4:
      fit_vec_word = {
        fit_vec_t_full[T_WORD_W-1:HVF_REC_W],
        {(HVF_VEC_THI_LSB - P_WORD_W + HVF_REC_W) {1'b0}},
        fit_vec_p_full[P_WORD_W-1:HVF_REC_W]
      };
      3'd5: fit_vec_word = fit_vec_t_full[HVF_REC_W-1:0];
      default:
      fit_vec_word = {fit_rd_entry[E_TAU_LSB+:HVF_TAU_W], fit_rd_entry[E_TERR_LSB+:HVF_RES_W]};
    endcase
  end

  assign fit_vec_valid = (fit_state_q == ST_VEC_SEND);
  assign fit_vec_data  = fit_vec_word;
  assign fit_vec_last  = (fit_vec_word_q == VEC_LAST_WORD) & fit_pass_last;

endmodule
