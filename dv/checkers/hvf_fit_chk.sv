module hvf_fit_chk (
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

  `include "hvf_params.vh"
  `include "hvf_defs.vh"

  localparam int IN_W = HVF_Y_W + HVF_WM_W + HVF_WE_W + HVF_F_W + HVF_Q_W + HVF_P_W + HVF_T_W +
      HVF_TAU_W + HVF_WM_W + HVF_WE_W + HVF_RES_W + HVF_WIN_W + HVF_LF_W + HVF_SBCH_W +
      HVF_FLAGS_W + HVF_REASON_W + HVF_SB_W + 1 + HVF_JOB_W;
  localparam int RES_W = HVF_JOB_W + 9 * HVF_RES_W + HVF_DMCHI_W + 7 + 7 + 1 + HVF_FLAGS_W +
      HVF_REASON_W + 1;
  localparam int T_EXT_LSB = HVF_VEC_THI_LSB + ((HVF_T_W > 64) ? HVF_T_W - 65 : 0);
  localparam int BUFFERS = 2;

  input logic clk;
  input logic rst_n;
  input logic log_sb_valid;
  input logic log_sb_ready;
  input logic [HVF_Y_W-1:0] log_sb_y;
  input logic [HVF_WM_W-1:0] log_sb_wm;
  input logic [HVF_WE_W-1:0] log_sb_we;
  input logic [HVF_F_W-1:0] log_sb_f;
  input logic [HVF_Q_W-1:0] log_sb_q;
  input logic [HVF_P_W-1:0] log_sb_p;
  input logic [HVF_T_W-1:0] log_sb_t;
  input logic [HVF_TAU_W-1:0] log_sb_tau;
  input logic [HVF_WM_W-1:0] log_sb_twm;
  input logic [HVF_WE_W-1:0] log_sb_twe;
  input logic [HVF_RES_W-1:0] log_sb_terr;
  input logic [HVF_WIN_W-1:0] log_sb_tail;
  input logic [HVF_LF_W-1:0] log_sb_x;
  input logic [HVF_SBCH_W-1:0] log_sb_count;
  input logic [HVF_FLAGS_W-1:0] log_sb_flags;
  input logic [HVF_REASON_W-1:0] log_sb_drop;
  input logic [HVF_SB_W-1:0] log_sb_idx;
  input logic log_sb_last;
  input logic [HVF_JOB_W-1:0] log_sb_job;
  input logic fit_res_valid;
  input logic fit_res_ready;
  input logic [HVF_JOB_W-1:0] fit_res_job;
  input logic [HVF_RES_W-1:0] fit_res_index;
  input logic [HVF_RES_W-1:0] fit_res_err;
  input logic [HVF_RES_W-1:0] fit_res_curv;
  input logic [HVF_RES_W-1:0] fit_res_amp;
  input logic [HVF_RES_W-1:0] fit_res_chi2;
  input logic [6:0] fit_res_count;
  input logic [HVF_FLAGS_W-1:0] fit_res_flags;
  input logic [HVF_REASON_W-1:0] fit_res_drop;
  input logic fit_res_vec;
  input logic [HVF_RES_W-1:0] fit_res_dm;
  input logic [HVF_RES_W-1:0] fit_res_dm_err;
  input logic [HVF_RES_W-1:0] fit_res_arr;
  input logic [HVF_RES_W-1:0] fit_res_arr_err;
  input logic [HVF_DMCHI_W-1:0] fit_res_dm_chi2;
  input logic [6:0] fit_res_dm_count;
  input logic fit_res_dm_singular;
  input logic fit_vec_valid;
  input logic fit_vec_ready;
  input logic [HVF_REC_W-1:0] fit_vec_data;
  input logic fit_vec_last;

  // handshakes
  hvf_hs_chk #(
      .WIDTH(IN_W)
  ) u_in_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(log_sb_valid),
      .ready(log_sb_ready),
      .data({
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
        log_sb_job
      })
  );

  hvf_hs_chk #(
      .WIDTH(RES_W)
  ) u_res_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(fit_res_valid),
      .ready(fit_res_ready),
      .data({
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
        fit_res_dm_singular
      })
  );

  hvf_hs_chk #(
      .WIDTH(HVF_REC_W + 1)
  ) u_vec_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(fit_vec_valid),
      .ready(fit_vec_ready),
      .data ({fit_vec_data, fit_vec_last})
  );

  // a reset held from time zero clears the flops only at the first edge, so skip it
  bit chk_after_first_edge = 1'b0;
  always @(posedge clk) chk_after_first_edge <= 1'b1;

  a_idle_in_reset :
  assert property (@(posedge clk) chk_after_first_edge && !rst_n |-> !log_sb_ready && !fit_res_valid && !fit_vec_valid)
  else $error("%m: handshake active in reset");

  // subbands of a job arrive in index order, within the build's count
  int arrived;
  int held_jobs;
  int vector_words;
  int job_subbands[$];
  int vector_subbands;
  bit vector_open;

  wire sb_take = log_sb_valid && log_sb_ready;
  wire res_take = fit_res_valid && fit_res_ready;
  wire vec_take = fit_vec_valid && fit_vec_ready;
  wire job_retired = (res_take && !fit_res_vec) || (vec_take && fit_vec_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived <= 0;
      held_jobs <= 0;
      vector_open <= 1'b0;
      vector_words <= 0;
      vector_subbands <= 0;
      job_subbands.delete();
    end else begin
      if (sb_take) begin
        arrived <= log_sb_last ? 0 : arrived + 1;
        if (log_sb_last) job_subbands.push_back(arrived + 1);
      end
      held_jobs <= held_jobs + int'(sb_take && log_sb_last) - int'(job_retired);
      if (res_take) begin
        vector_open <= fit_res_vec;
        vector_words <= 0;
        vector_subbands <= (job_subbands.size() != 0) ? job_subbands[0] : 0;
        if (job_subbands.size() != 0) void'(job_subbands.pop_front());
      end else if (vec_take) begin
        vector_words <= vector_words + 1;
        if (fit_vec_last) vector_open <= 1'b0;
      end
    end
  end

  a_index_order :
  assert property (@(posedge clk) disable iff (!rst_n) sb_take |-> int'(log_sb_idx) == arrived)
  else $error("%m: subband index %0d where %0d was expected", log_sb_idx, arrived);

  a_subband_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sb_take |-> arrived < HVF_SB_MAX)
  else $error("%m: more subbands than the build holds");

  // SCALE is at most 1.0, so no subband's tail is longer than its job's
  wire [HVF_WIN_W-1:0] chk_job_tail = log_sb_job[HVF_JOB_WIN_LSB+HVF_WENT_TAIL_LSB+:HVF_WIN_W];
  a_tail_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sb_take |-> log_sb_tail <= chk_job_tail)
  else $error("%m: subband tail %0d above the job's %0d", log_sb_tail, chk_job_tail);

  a_two_buffers :
  assert property (@(posedge clk) disable iff (!rst_n) held_jobs >= 0 && held_jobs <= BUFFERS)
  else $error("%m: %0d jobs held", held_jobs);

  a_result_needs_job :
  assert property (@(posedge clk) disable iff (!rst_n) fit_res_valid |-> held_jobs > 0)
  else $error("%m: result with no job collected");

  // results
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fit_res_valid |-> fit_res_count <= HVF_SB_MAX)
  else $error("%m: subband count %0d", fit_res_count);

  a_singular_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      fit_res_valid && fit_res_flags[HVF_FLAG_SINGULAR] |->
      fit_res_index == 0 && fit_res_err == 0 && fit_res_curv == 0 && fit_res_amp == 0 && fit_res_chi2 == 0)
  else $error("%m: singular result with values");

  a_too_few_singular :
  assert property (@(posedge clk) disable iff (!rst_n) fit_res_valid && fit_res_count < 2 |->
      fit_res_flags[HVF_FLAG_SINGULAR])
  else $error("%m: fewer than two subbands without SINGULAR");

  // DM fit: zeros when DM_SINGULAR or in nearest mode, and its subbands are
  // among those of the spectral fit
  wire chk_res_linear = fit_res_job[HVF_JOB_DMODE_LSB];
  wire chk_dm_zero = fit_res_dm == 0 && fit_res_dm_err == 0 && fit_res_arr == 0 &&
      fit_res_arr_err == 0 && fit_res_dm_chi2 == 0;

  a_dm_singular_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      fit_res_valid && fit_res_dm_singular |-> chk_dm_zero)
  else $error("%m: DM_SINGULAR result with values");

  a_dm_nearest_zero :
  assert property (@(posedge clk) disable iff (!rst_n) fit_res_valid && !chk_res_linear |->
      chk_dm_zero && fit_res_dm_count == 0 && !fit_res_dm_singular)
  else $error("%m: DM fields set in nearest mode");

  a_dm_too_few_singular :
  assert property (@(posedge clk) disable iff (!rst_n)
      fit_res_valid && chk_res_linear && fit_res_dm_count < 2 |-> fit_res_dm_singular)
  else $error("%m: fewer than two DM subbands without DM_SINGULAR");

  a_dm_count_subset :
  assert property (@(posedge clk) disable iff (!rst_n)
      fit_res_valid |-> fit_res_dm_count <= fit_res_count)
  else $error("%m: DM count %0d above the fit's %0d", fit_res_dm_count, fit_res_count);

  // a vector follows its result at once and carries its words per subband
  a_vector_after_result :
  assert property (@(posedge clk) disable iff (!rst_n) fit_vec_valid |-> vector_open)
  else $error("%m: vector word outside a vector");

  a_no_result_in_vector :
  assert property (@(posedge clk) disable iff (!rst_n) vector_open |-> !fit_res_valid)
  else $error("%m: result inside a vector");

  a_vector_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_take |-> fit_vec_last == (vector_words + 1 == HVF_VEC_SB_WORDS * vector_subbands))
  else
    $error(
        "%m: vector word %0d of %0d with last %b",
        vector_words,
        HVF_VEC_SB_WORDS * vector_subbands,
        fit_vec_last
    );

  // unused bits of the subband words are 0, and F and T are sign-extended
  int vector_slot;
  assign vector_slot = vector_words % HVF_VEC_SB_WORDS;

  a_vector_f_extended :
  assert property (@(posedge clk) disable iff (!rst_n) fit_vec_valid && vector_slot == 0 |->
      fit_vec_data[HVF_REC_W-1:HVF_F_W-1] == '0 || &fit_vec_data[HVF_REC_W-1:HVF_F_W-1])
  else $error("%m: F not sign-extended in the vector");

  a_vector_unused_zero :
  assert property (@(posedge clk) disable iff (!rst_n) fit_vec_valid |->
      (vector_slot != 2 || fit_vec_data[HVF_VEC_FLAGS_LSB-1:HVF_VEC_COUNT_LSB+HVF_SBCH_W] == '0) &&
      (vector_slot != 4 || fit_vec_data[HVF_VEC_THI_LSB-1:94-HVF_REC_W] == '0))
  else $error("%m: vector word %0d has bits set outside its fields", vector_slot);

  a_vector_t_extended :
  assert property (@(posedge clk) disable iff (!rst_n) fit_vec_valid && vector_slot == 4 |->
      fit_vec_data[HVF_REC_W-1:T_EXT_LSB] == '0 || &fit_vec_data[HVF_REC_W-1:T_EXT_LSB])
  else $error("%m: T not sign-extended in the vector");

  c_both_buffers :
  cover property (@(posedge clk) disable iff (!rst_n) held_jobs == BUFFERS);

  c_vector_stall :
  cover property (@(posedge clk) disable iff (!rst_n) fit_vec_valid && !fit_vec_ready);

endmodule
