module hvf_log_chk (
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

  `include "hvf_params.vh"
  `include "hvf_defs.vh"

  localparam int QUEUE_DEPTH = 32;
  localparam int SIDE_W = HVF_F_W + HVF_Q_W + HVF_P_W + HVF_T_W + HVF_LF_W + HVF_SBCH_W +
      HVF_FLAGS_W + HVF_REASON_W + HVF_SB_W + 1 + HVF_JOB_W + HVF_WIN_W;
  localparam int ARRIVAL_W = HVF_TAU_W + HVF_WM_W + HVF_WE_W + HVF_RES_W;

  input logic clk;
  input logic rst_n;
  input logic msk_sb_valid;
  input logic msk_sb_ready;
  input logic [HVF_F_W-1:0] msk_sb_f;
  input logic [HVF_Q_W-1:0] msk_sb_q;
  input logic [HVF_P_W-1:0] msk_sb_p;
  input logic [HVF_T_W-1:0] msk_sb_t;
  input logic [HVF_LF_W-1:0] msk_sb_x;
  input logic [HVF_SBCH_W-1:0] msk_sb_count;
  input logic [HVF_FLAGS_W-1:0] msk_sb_flags;
  input logic [HVF_REASON_W-1:0] msk_sb_drop;
  input logic [HVF_SB_W-1:0] msk_sb_idx;
  input logic msk_sb_last;
  input logic [HVF_JOB_W-1:0] msk_sb_job;
  input logic [HVF_WIN_W-1:0] msk_sb_tail;
  input logic log_sb_valid;
  input logic log_sb_ready;
  input logic [HVF_Y_W-1:0] log_sb_y;
  input logic [HVF_WM_W-1:0] log_sb_wm;
  input logic [HVF_WE_W-1:0] log_sb_we;
  input logic [HVF_TAU_W-1:0] log_sb_tau;
  input logic [HVF_WM_W-1:0] log_sb_twm;
  input logic [HVF_WE_W-1:0] log_sb_twe;
  input logic [HVF_RES_W-1:0] log_sb_terr;
  input logic [HVF_F_W-1:0] log_sb_f;
  input logic [HVF_Q_W-1:0] log_sb_q;
  input logic [HVF_P_W-1:0] log_sb_p;
  input logic [HVF_T_W-1:0] log_sb_t;
  input logic [HVF_LF_W-1:0] log_sb_x;
  input logic [HVF_SBCH_W-1:0] log_sb_count;
  input logic [HVF_FLAGS_W-1:0] log_sb_flags;
  input logic [HVF_REASON_W-1:0] log_sb_drop;
  input logic [HVF_SB_W-1:0] log_sb_idx;
  input logic log_sb_last;
  input logic [HVF_JOB_W-1:0] log_sb_job;
  input logic [HVF_WIN_W-1:0] log_sb_tail;

  // handshakes
  hvf_hs_chk #(
      .WIDTH(SIDE_W)
  ) u_in_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(msk_sb_valid),
      .ready(msk_sb_ready),
      .data({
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
        msk_sb_tail
      })
  );

  hvf_hs_chk #(
      .WIDTH(SIDE_W + HVF_Y_W + HVF_WM_W + HVF_WE_W + ARRIVAL_W)
  ) u_out_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(log_sb_valid),
      .ready(log_sb_ready),
      .data({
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
        log_sb_tail,
        log_sb_y,
        log_sb_wm,
        log_sb_we,
        log_sb_tau,
        log_sb_twm,
        log_sb_twe,
        log_sb_terr
      })
  );

  // subbands inside the unit
  int held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 0;
    end else begin
      held <= held + int'(msk_sb_valid && msk_sb_ready) - int'(log_sb_valid && log_sb_ready);
    end
  end

  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held >= 0 && held <= QUEUE_DEPTH)
  else $error("%m: %0d subbands held", held);

  a_no_output_from_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) log_sb_valid |-> held > 0)
  else $error("%m: output with no subband held");

  // a reset held from time zero clears the flops only at the first edge, so skip it
  bit chk_after_first_edge = 1'b0;
  always @(posedge clk) chk_after_first_edge <= 1'b1;

  a_idle_in_reset :
  assert property (@(posedge clk) chk_after_first_edge && !rst_n |-> !msk_sb_ready && !log_sb_valid)
  else $error("%m: handshake active in reset");

  // flag rules
  a_neg_flag :
  assert property (@(posedge clk) disable iff (!rst_n) log_sb_valid && ($signed(
      log_sb_f
  ) <= 0 || log_sb_q == 0) &&
      (log_sb_flags & ~(8'd1 << HVF_FLAG_NEG)) == 0 |-> log_sb_flags[HVF_FLAG_NEG])
  else $error("%m: nonpositive fluence or zero variance without NEG");

  logic [HVF_FLAGS_W-1:0] spectral_mask;
  logic [HVF_FLAGS_W-1:0] unmeasured_mask;
  assign spectral_mask = ~(HVF_FLAGS_W'(1) << HVF_FLAG_ARRIVAL);
  assign unmeasured_mask = HVF_FLAGS_W'((1 << HVF_FLAG_GAP) | (1 << HVF_FLAG_RACE) |
      (1 << HVF_FLAG_RDERR) | (1 << HVF_FLAG_MASKED) | (1 << HVF_FLAG_NEG) | (1 << HVF_FLAG_TABLE));

  a_flagged_no_weight :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_sb_valid && (log_sb_flags & spectral_mask) != 0 |->
      log_sb_y == 0 && log_sb_wm == 0 && log_sb_we == 0)
  else $error("%m: flagged subband carries a weight");

  a_weight_normal :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_sb_valid && (log_sb_flags & spectral_mask) == 0 |-> log_sb_wm[HVF_WM_W-1])
  else $error("%m: weight mantissa not normalized");

  // arrival rules
  logic in_measured;
  logic out_measured;
  logic out_timed;
  assign in_measured = $signed(
      msk_sb_f
  ) > 0 && msk_sb_q != 0 && (msk_sb_flags & unmeasured_mask) == 0;
  assign out_measured = $signed(
      log_sb_f
  ) > 0 && log_sb_q != 0 && (log_sb_flags & unmeasured_mask) == 0;
  assign out_timed = out_measured &&
      int'(log_sb_job[HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W]) + int'(log_sb_tail) >= 2;

  a_tail_bound :
  assert property (@(posedge clk) disable iff (!rst_n) msk_sb_valid |->
      int'(msk_sb_job[HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W]) + int'(msk_sb_tail) <=
      HVF_WIN_MAX)
  else $error("%m: on and tail %0d exceed the window", msk_sb_tail);

  a_arrival_measured_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      msk_sb_valid && msk_sb_flags[HVF_FLAG_ARRIVAL] |-> in_measured)
  else $error("%m: ARRIVAL on a subband that is not measured");

  a_arrival_not_neg :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_sb_valid |-> !(log_sb_flags[HVF_FLAG_ARRIVAL] && log_sb_flags[HVF_FLAG_NEG]))
  else $error("%m: ARRIVAL and NEG together");

  a_arrival_zero :
  assert property (@(posedge clk) disable iff (!rst_n) log_sb_valid && !out_timed |->
      log_sb_tau == 0 && log_sb_twm == 0 && log_sb_twe == 0 && log_sb_terr == 0)
  else $error("%m: arrival on a subband of one row or not measured");

  a_arrival_weight_normal :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_sb_valid && out_timed |-> log_sb_twm[HVF_WM_W-1])
  else $error("%m: arrival weight mantissa not normalized");

  a_arrival_sign :
  assert property (@(posedge clk) disable iff (!rst_n) log_sb_valid && out_timed |-> ($signed(
      log_sb_tau
  ) > 0 -> $signed(
      log_sb_t
  ) > 0) && ($signed(
      log_sb_tau
  ) < 0 -> $signed(
      log_sb_t
  ) < 0) && (log_sb_t == 0 -> log_sb_tau == 0))
  else $error("%m: arrival of the wrong sign");

  // P is at most 2^14 Q because every edge term is, and is 0 in nearest mode
  a_p_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      msk_sb_valid |-> {14'd0, msk_sb_p} <= {msk_sb_q, 14'd0})
  else $error("%m: P above 2^14 Q");

  a_p_nearest_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      msk_sb_valid && msk_sb_job[HVF_JOB_DMODE_LSB] == HVF_DELAY_NEAREST |-> msk_sb_p == 0)
  else $error("%m: P set in nearest mode");

  // fields other than the results leave unchanged and in order, NEG aside
  logic [SIDE_W-1:0] passing[$];
  logic [SIDE_W-1:0] in_fields;
  logic [SIDE_W-1:0] out_fields;
  logic [HVF_FLAGS_W-1:0] neg_mask;
  assign neg_mask = ~(HVF_FLAGS_W'(1) << HVF_FLAG_NEG);
  assign in_fields = {
    msk_sb_f,
    msk_sb_q,
    msk_sb_p,
    msk_sb_t,
    msk_sb_x,
    msk_sb_count,
    msk_sb_flags & neg_mask,
    msk_sb_drop,
    msk_sb_idx,
    msk_sb_last,
    msk_sb_job,
    msk_sb_tail
  };
  assign out_fields = {
    log_sb_f,
    log_sb_q,
    log_sb_p,
    log_sb_t,
    log_sb_x,
    log_sb_count,
    log_sb_flags & neg_mask,
    log_sb_drop,
    log_sb_idx,
    log_sb_last,
    log_sb_job,
    log_sb_tail
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passing.delete();
    end else begin
      if (log_sb_valid && log_sb_ready) begin
        a_fields_pass :
        assert (passing.size() != 0 && passing[0] == out_fields)
        else $error("%m: side fields changed or out of order");
        if (passing.size() != 0) void'(passing.pop_front());
      end
      if (msk_sb_valid && msk_sb_ready) passing.push_back(in_fields);
    end
  end

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) held == QUEUE_DEPTH);

  c_linear_p :
  cover property (@(posedge clk) disable iff (!rst_n)
      log_sb_valid && log_sb_flags == 0 && log_sb_p != 0);

  c_neg :
  cover property (@(posedge clk) disable iff (!rst_n) log_sb_valid && log_sb_flags[HVF_FLAG_NEG]);

  c_arrival_negative :
  cover property (@(posedge clk) disable iff (!rst_n) log_sb_valid && out_timed && $signed(
      log_sb_tau
  ) < 0);

  c_arrival_tail :
  cover property (@(posedge clk) disable iff (!rst_n)
      log_sb_valid && out_timed && log_sb_tail != 0 &&
      log_sb_job[HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W] == 1);

  c_arrival_flag :
  cover property (@(posedge clk) disable iff (!rst_n)
      log_sb_valid && log_sb_flags[HVF_FLAG_ARRIVAL] && log_sb_wm != 0);

endmodule
