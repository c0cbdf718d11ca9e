module hvf_mask_chk #(
    parameter int POOL_WORDS = 64,
    parameter int POOL_W     = 6,
    parameter int POOLCNT_W  = 7,
    parameter int SBGRP_W    = 5,
    parameter int SBGRPCNT_W = 6,
    parameter int CNT_W      = 11,
    parameter int F_W        = 56,
    parameter int Q_W        = 80,
    parameter int P_W        = 94,
    parameter int T_W        = 75,
    parameter int FLAGS_W    = 8,
    parameter int LANES      = 32,
    parameter int LANE_W     = 87,
    parameter int H_LSB      = 72,
    parameter int H_W        = 15,
    parameter int JOB_W      = 256,
    parameter int DMODE_LSB  = 0,
    parameter int ON_LSB     = 0,
    parameter int WIN_W      = 11,
    parameter int OUT_W      = 400,
    parameter int MID_DEPTH  = 4,
    parameter int RES_DEPTH  = 4,
    parameter int ARR_IN_W   = 300,
    parameter int ARR_LAT    = 6
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    int_fw_valid,
    input logic                    int_fw_token,
    input logic                    int_fw_sb_end,
    input logic [     SBGRP_W-1:0] int_fw_group,
    input logic [LANES*LANE_W-1:0] int_fw_data,
    input logic [       JOB_W-1:0] int_fw_job,
    input logic [       WIN_W-1:0] int_fw_tail,
    input logic                    msk_credit_valid,
    input logic [   POOLCNT_W-1:0] msk_credit_words,
    input logic                    msk_sb_valid,
    input logic                    msk_sb_ready,
    input logic [       OUT_W-1:0] msk_sb_payload,
    input logic [       CNT_W-1:0] msk_sb_count,
    input logic [         F_W-1:0] msk_sb_f,
    input logic [         Q_W-1:0] msk_sb_q,
    input logic [         P_W-1:0] msk_sb_p,
    input logic [         T_W-1:0] msk_sb_t,
    input logic [     FLAGS_W-1:0] msk_sb_flags,
    input logic [       JOB_W-1:0] msk_sb_job,
    input logic [       WIN_W-1:0] msk_sb_tail,
    input logic                    pool_wen,
    input logic [      POOL_W-1:0] pool_waddr,
    input logic                    p1_ren,
    input logic [      POOL_W-1:0] p1_word,
    input logic [             1:0] p1_quarter,
    input logic                    p2_read,
    input logic [      POOL_W-1:0] p2_word,
    input logic [             1:0] p2_quarter,
    input logic [      POOL_W-1:0] p2_base,
    input logic [  SBGRPCNT_W-1:0] p2_words,
    input logic                    p2_token,
    input logic                    desc_push,
    input logic                    desc_full,
    input logic                    job_push,
    input logic                    job_full,
    input logic                    ctx2_empty,
    input logic                    job_empty,
    input int                      mid_cnt,
    input int                      res_cnt,
    input logic                    div_valid,
    input logic                    div_skip,
    input logic [    ARR_IN_W-1:0] arr_in
);

  `include "hvf_params.vh"
  `include "hvf_defs.vh"

  // a subband is measured when F > 0, Q > 0 and none of these flags is set
  localparam int UNMEASURED = (1 << HVF_FLAG_GAP) | (1 << HVF_FLAG_RACE) |
      (1 << HVF_FLAG_RDERR) | (1 << HVF_FLAG_MASKED) | (1 << HVF_FLAG_TABLE);

  hvf_hs_chk #(
      .WIDTH(OUT_W)
  ) u_out_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(msk_sb_valid),
      .ready(msk_sb_ready),
      .data (msk_sb_payload)
  );

  // words of a subband arrive in group order
  logic [SBGRP_W-1:0] next_group_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_group_q <= '0;
    else if (int_fw_valid) next_group_q <= int_fw_sb_end ? '0 : int_fw_group + 1'b1;
  end

  a_input_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(int_fw_valid))
  else $error("%m: int_fw_valid is unknown");

  a_group_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      int_fw_valid && !int_fw_token |-> int_fw_group == next_group_q)
  else $error("%m: word of group %0d, expected group %0d", int_fw_group, next_group_q);

  a_token_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      int_fw_valid && int_fw_token |-> int_fw_sb_end && next_group_q == '0)
  else $error("%m: token word inside a subband");

  // the tail holds over the words of a subband and keeps on + tail within the window
  logic [WIN_W-1:0] sb_tail_q;
  always_ff @(posedge clk) if (int_fw_valid) sb_tail_q <= int_fw_tail;

  a_tail_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      int_fw_valid && !int_fw_token && next_group_q != '0 |-> int_fw_tail == sb_tail_q)
  else $error("%m: tail %0d changed to %0d inside a subband", sb_tail_q, int_fw_tail);

  a_tail_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      int_fw_valid |-> int'(int_fw_job[ON_LSB+:WIN_W]) + int'(int_fw_tail) <= HVF_WIN_MAX)
  else $error("%m: on %0d and tail %0d exceed the window", int_fw_job[ON_LSB+:WIN_W], int_fw_tail);

  // each subband leaves with the tail it came with
  logic [WIN_W-1:0] tails_q[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tails_q.delete();
    end else begin
      if (msk_sb_valid && msk_sb_ready) begin
        a_tail_passes :
        assert (tails_q.size() != 0 && tails_q[0] == msk_sb_tail)
        else $error("%m: subband leaves with tail %0d, entered with %0d", msk_sb_tail,
                    (tails_q.size() != 0) ? tails_q[0] : '0);
        if (tails_q.size() != 0) void'(tails_q.pop_front());
      end
      if (int_fw_valid && int_fw_sb_end) tails_q.push_back(int_fw_tail);
    end
  end

  // pool words are live from their write until their credit returns; a token's credit frees none
  logic [POOL_WORDS-1:0] live_q;
  logic [POOL_WORDS-1:0] freed;
  int                    occupancy_q;

  always_comb begin
    freed = '0;
    if (msk_credit_valid && !p2_token) begin
      for (int word = 0; word < POOL_WORDS; word++) begin
        if (((word - int'(p2_base)) & (POOL_WORDS - 1)) < int'(p2_words)) freed[word] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q      <= '0;
      occupancy_q <= 0;
    end else begin
      live_q <= (live_q & ~freed) | (pool_wen ? (POOL_WORDS'(1) << pool_waddr) : '0);
      occupancy_q <= occupancy_q + int'(pool_wen) -
          ((msk_credit_valid && !p2_token) ? int'(msk_credit_words) : 0);
    end
  end

  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) pool_wen |-> !live_q[pool_waddr])
  else $error("%m: pool word %0d written while still live", pool_waddr);

  a_pass1_reads_live :
  assert property (@(posedge clk) disable iff (!rst_n) p1_ren |-> live_q[p1_word])
  else $error("%m: pass one read free pool word %0d", p1_word);

  a_pass2_reads_live :
  assert property (@(posedge clk) disable iff (!rst_n) p2_read |-> live_q[p2_word])
  else $error("%m: pass two read free pool word %0d", p2_word);

  a_credit_frees_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      msk_credit_valid && !p2_token |->
      (freed & ~live_q) == '0 && int'(msk_credit_words) == int'(p2_words))
  else $error("%m: credit of %0d words returns words that are not live", msk_credit_words);

  a_token_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      msk_credit_valid && p2_token |-> int'(msk_credit_words) == 1)
  else $error("%m: token subband returns %0d credits, expected 1", msk_credit_words);

  // every subband holds at least one credit from its entry until pass two ends
  int held_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= 0;
    else held_q <= held_q + int'(desc_push) - int'(msk_credit_valid);
  end

  a_subbands_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_q >= 0 && held_q <= POOL_WORDS)
  else $error("%m: %0d subbands between entry and credit return", held_q);

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
      occupancy_q >= 0 && occupancy_q <= POOL_WORDS && occupancy_q == $countones(
      live_q
  ))
  else $error("%m: pool occupancy %0d, %0d words live", occupancy_q, $countones(live_q));

  a_one_reader_per_quarter :
  assert property (@(posedge clk) disable iff (!rst_n)
      p1_ren && p2_read |-> p1_quarter != p2_quarter)
  else $error("%m: both passes read pool quarter %0d", p1_quarter);

  // queues
  a_desc_room :
  assert property (@(posedge clk) disable iff (!rst_n) desc_push |-> !desc_full)
  else $error("%m: subband queue overflow");

  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> !job_full)
  else $error("%m: job queue overflow");

  a_stage_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      mid_cnt >= 0 && mid_cnt <= MID_DEPTH && res_cnt >= 0 && res_cnt <= RES_DEPTH)
  else $error("%m: stage counts %0d, %0d out of range", mid_cnt, res_cnt);

  a_result_has_context :
  assert property (@(posedge clk) disable iff (!rst_n) msk_sb_valid |-> !ctx2_empty && !job_empty)
  else $error("%m: result without its subband context or job");

  a_empty_subband_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      msk_sb_valid && msk_sb_count == '0 |->
      msk_sb_f == '0 && msk_sb_q == '0 && msk_sb_p == '0 && msk_sb_t == '0)
  else $error("%m: subband without unmasked channels has F, Q, P or T");

  // ARRIVAL
  wire measured = !msk_sb_f[F_W-1] && msk_sb_f != '0 && msk_sb_q != '0 &&
      (msk_sb_flags & FLAGS_W'(UNMEASURED)) == '0;
  wire [WIN_W-1:0] sb_w = msk_sb_job[ON_LSB+:WIN_W] + msk_sb_tail;

  a_arrival_measured :
  assert property (@(posedge clk) disable iff (!rst_n)
      msk_sb_valid && msk_sb_flags[HVF_FLAG_ARRIVAL] |-> measured)
  else $error("%m: ARRIVAL on a subband that is not measured");

  a_arrival_narrow_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      msk_sb_valid && measured && (sb_w == 1 || (sb_w == 2 && msk_sb_job[DMODE_LSB])) |->
      msk_sb_flags[HVF_FLAG_ARRIVAL])
  else $error("%m: measured subband of window %0d without ARRIVAL", sb_w);

  // the compare is sampled with the divider's result, so its inputs must have held long enough
  logic [ARR_IN_W-1:0] arr_in_q;
  int                  arr_stable_q;
  int                  arr_stable;

  always_comb arr_stable = (arr_in == arr_in_q) ? arr_stable_q + 1 : 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_in_q     <= '0;
      arr_stable_q <= 0;
    end else begin
      arr_in_q     <= arr_in;
      arr_stable_q <= (arr_stable > ARR_LAT) ? ARR_LAT : arr_stable;
    end
  end

  a_arrival_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      div_valid && !div_skip |-> arr_stable >= ARR_LAT)
  else $error("%m: arrival compare sampled %0d cycles after its inputs changed", arr_stable);

  c_arrival_compare :
  cover property (@(posedge clk) disable iff (!rst_n)
      msk_sb_valid && measured && sb_w > 2 && msk_sb_flags[HVF_FLAG_ARRIVAL]);

  c_arrival_tail :
  cover property (@(posedge clk) disable iff (!rst_n)
      msk_sb_valid && measured && msk_sb_tail != '0 && msk_sb_flags[HVF_FLAG_ARRIVAL]);

  // a subband right behind one with another tail
  logic [WIN_W-1:0] ended_tail_q;
  logic             ended_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_tail_q <= '0;
      ended_q      <= 1'b0;
    end else begin
      ended_q <= int_fw_valid && int_fw_sb_end;
      if (int_fw_valid && int_fw_sb_end) ended_tail_q <= int_fw_tail;
    end
  end

  c_tail_change_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      int_fw_valid && ended_q && int_fw_tail != ended_tail_q);

  // edge terms: none in nearest mode, and h <= 2^14 bounds P by Q
  function automatic bit edge_terms_zero(input logic [LANES*LANE_W-1:0] data);
    for (int lane = 0; lane < LANES; lane++) begin
      if (data[lane*LANE_W+H_LSB+:H_W] != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_nearest_input_no_edge_term :
  assert property (@(posedge clk) disable iff (!rst_n)
      int_fw_valid && !int_fw_token && !int_fw_job[DMODE_LSB] |-> edge_terms_zero(
      int_fw_data
  ))
  else $error("%m: nearest-mode word carries an edge term");

  a_nearest_p_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      msk_sb_valid && !msk_sb_job[DMODE_LSB] |-> msk_sb_p == '0)
  else $error("%m: nearest-mode subband has P");

  a_p_within_q :
  assert property (@(posedge clk) disable iff (!rst_n)
      msk_sb_valid |-> msk_sb_p <= {msk_sb_q, 14'd0})
  else $error("%m: P above 2^14 Q");

  c_linear_p :
  cover property (@(posedge clk) disable iff (!rst_n) msk_sb_valid && msk_sb_p != '0);

  c_pool_full :
  cover property (@(posedge clk) disable iff (!rst_n) occupancy_q == POOL_WORDS);

  c_collision :
  cover property (@(posedge clk) disable iff (!rst_n) p1_ren && p2_read);

endmodule
