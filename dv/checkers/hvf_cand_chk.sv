module hvf_cand_chk #(
    parameter int JOB_W = 8,
    parameter int QUEUE = 64,
    parameter int QUEUE_W = 6,
    parameter int DROP_LSB = 0,
    parameter int REASON_W = 4,
    parameter int REF_LSB = 0,
    parameter int BANK_LSB = 0,
    parameter int DMODE_LSB = 0,
    parameter int BP_W = 8,
    parameter int BP_DMODE_LSB = 0,
    parameter int BEAMS = 32,
    parameter int BEAM_W = 5,
    parameter int CAND_BEAM_W = 6,
    parameter int GEN_W = 8,
    parameter int JOB_BEAM_LSB = 0,
    parameter int JOB_GEN_LSB = 0,
    parameter int SEQ_W = 32,
    parameter int CAND_W = 128,
    parameter int CAND_BEAM_LSB = 52,
    parameter int BP_CMAX_LSB = 0,
    parameter int BP_SMAX_LSB = 0,
    parameter int CONST_W = 24,
    parameter int CONST_FRAC = 20,
    parameter int SCALE_W = 17,
    parameter int SCALE_FRAC = 16,
    parameter int DM_W = 16,
    parameter int WCODES = 16,
    parameter int WCODE_W = 4,
    parameter int WENT_W = 8,
    parameter int WIN_W = 11,
    parameter int GUARD_W = 10,
    parameter int WENT_ON_LSB = 0,
    parameter int WENT_PRE_LSB = 0,
    parameter int WENT_POST_LSB = 0,
    parameter int WENT_GUARD_LSB = 0,
    parameter int WENT_TAIL_LSB = 0
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_axis_cand_tvalid,
    input logic                       s_axis_cand_tready,
    input logic [         CAND_W-1:0] s_axis_cand_tdata,
    input logic                       cfg_active_valid,
    input logic                       cfg_intake_hold,
    input logic                       cfg_gen_bump,
    input logic [         2*BP_W-1:0] cfg_bank_param,
    input logic                       cnd_ref_take,
    input logic                       cnd_job_valid,
    input logic                       cnd_job_ready,
    input logic [          JOB_W-1:0] cnd_job,
    input logic                       cnd_job_stale,
    input logic                       cnd_drop_valid,
    input logic                       cnd_drop_ready,
    input logic [          JOB_W-1:0] cnd_drop_job,
    input logic                       drop_full,
    input logic [          QUEUE-1:0] q_valid,
    input logic [          QUEUE-1:0] q_claim,
    input logic [  QUEUE*QUEUE_W-1:0] q_rank,
    input logic [          QUEUE_W:0] q_count,
    input logic                       q_ins_valid,
    input logic [        QUEUE_W-1:0] q_ins_slot,
    input logic                       q_free_valid,
    input logic [        QUEUE_W-1:0] q_free_slot,
    input logic                       q_claim_disp_valid,
    input logic [        QUEUE_W-1:0] q_claim_disp_slot,
    input logic                       q_claim_drop_valid,
    input logic [        QUEUE_W-1:0] q_claim_drop_slot,
    input logic                       adm_evict,
    input logic                       ing_bc_valid,
    input logic [         BEAM_W-1:0] ing_bc_beam,
    input logic                       ing_bc_started,
    input logic [          GEN_W-1:0] ing_bc_gen,
    input logic [          SEQ_W-1:0] ing_bc_gen_start,
    input logic [          SEQ_W-1:0] ing_bc_oldest,
    input logic [          SEQ_W-1:0] ing_bc_committed,
    input logic                       cand_out_ready,
    input logic                       cand_load6,
    input logic                       cand_valid5,
    input logic [    CAND_BEAM_W-1:0] cand_beam_s5,
    input logic                       cand_started_s6,
    input logic [          GEN_W-1:0] cand_gen_s6,
    input logic [          SEQ_W-1:0] cand_gen_start_s6,
    input logic [          SEQ_W-1:0] cand_oldest_s6,
    input logic [          SEQ_W-1:0] cand_committed_s6,
    input logic [2*WCODES*WENT_W-1:0] cfg_bank_win,
    input logic                       cand_out_valid,
    input logic [          SEQ_W-1:0] cand_seq,
    input logic [           DM_W-1:0] cand_dm,
    input logic [        WCODE_W-1:0] cand_wcode,
    input logic                       cand_bank,
    input logic [       REASON_W-1:0] cand_reason,
    input logic [          SEQ_W-1:0] cand_first,
    input logic [          SEQ_W-1:0] cand_last
);

  wire cand_fire = s_axis_cand_tvalid && s_axis_cand_tready;
  wire [1:0] bank_dmode = {cfg_bank_param[BP_W+BP_DMODE_LSB], cfg_bank_param[BP_DMODE_LSB]};

  hvf_hs_chk #(
      .WIDTH(JOB_W)
  ) u_job_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cnd_job_valid),
      .ready(cnd_job_ready),
      .data (cnd_job)
  );

  hvf_hs_chk #(
      .WIDTH(JOB_W)
  ) u_drop_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cnd_drop_valid),
      .ready(cnd_drop_ready),
      .data (cnd_drop_job)
  );

  // ranks are a permutation of 0 to count-1 over the valid entries
  function automatic bit ranks_ok();
    bit [QUEUE-1:0] seen;
    int count;
    seen  = '0;
    count = 0;
    for (int e = 0; e < QUEUE; e++) begin
      if (q_valid[e]) begin
        int rank;
        rank = int'(q_rank[e*QUEUE_W+:QUEUE_W]);
        if (seen[rank]) return 0;
        seen[rank] = 1'b1;
        count++;
      end
    end
    for (int r = 0; r < count; r++) if (!seen[r]) return 0;
    return 1;
  endfunction

  // intake
  // a reset held from time zero clears the flops only at the first edge, so skip it
  bit chk_after_first_edge = 1'b0;
  always @(posedge clk) chk_after_first_edge <= 1'b1;

  a_no_intake_in_reset :
  assert property (@(posedge clk) chk_after_first_edge && !rst_n |-> !s_axis_cand_tready)
  else $error("%m: tready high in reset");

  a_no_intake_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> !s_axis_cand_tready)
  else $error("%m: tready high in the first cycle after reset");

  a_no_intake_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) drop_full |=> !s_axis_cand_tready)
  else $error("%m: tready high in the cycle after the drop record buffer was full");

  a_no_intake_on_hold :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_intake_hold |=> !s_axis_cand_tready)
  else $error("%m: tready high in the cycle after the intake hold");

  a_ref_take :
  assert property (@(posedge clk) disable iff (!rst_n) cnd_ref_take == (cand_fire && cfg_active_valid))
  else $error("%m: cnd_ref_take does not follow the intake");

  a_intake_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) cand_fire |=> !cand_fire [* 3])
  else $error("%m: two candidates within four cycles");

  // queue
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(q_count) == $countones(q_valid))
  else $error("%m: count %0d with %0d valid entries", q_count, $countones(q_valid));

  a_ranks :
  assert property (@(posedge clk) disable iff (!rst_n) ranks_ok())
  else $error("%m: entry ranks are not a permutation");

  a_one_change :
  assert property (@(posedge clk) disable iff (!rst_n) !(q_ins_valid && q_free_valid))
  else $error("%m: insert and free in one cycle");

  a_insert_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      q_ins_valid |-> (!q_valid[q_ins_slot] || (adm_evict && !q_claim[q_ins_slot])))
  else $error("%m: insert into slot %0d, which is in use", q_ins_slot);

  a_insert_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) q_ins_valid |=> !q_ins_valid [* 3])
  else $error("%m: inserts closer than the victim tree latency");

  a_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      q_free_valid |-> q_valid[q_free_slot] && q_claim[q_free_slot])
  else $error("%m: free of slot %0d, which is not a claimed entry", q_free_slot);

  a_claim_disp :
  assert property (@(posedge clk) disable iff (!rst_n)
      q_claim_disp_valid |-> q_valid[q_claim_disp_slot] && !q_claim[q_claim_disp_slot])
  else $error("%m: dispatch claims slot %0d twice or empty", q_claim_disp_slot);

  a_claim_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      q_claim_drop_valid |-> q_valid[q_claim_drop_slot] && !q_claim[q_claim_drop_slot])
  else $error("%m: drop path claims slot %0d twice or empty", q_claim_drop_slot);

  a_claims_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      q_claim_disp_valid && q_claim_drop_valid |-> q_claim_disp_slot != q_claim_drop_slot)
  else $error("%m: dispatch and drop claim one slot");

  // streams
  a_job_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnd_job_valid |-> cnd_job[REF_LSB] && cnd_job[DROP_LSB+:REASON_W] == '0)
  else $error("%m: job without a reference or with a drop reason");

  a_drop_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnd_drop_valid |-> cnd_drop_job[DROP_LSB+:REASON_W] != '0)
  else $error("%m: drop record without a reason");

  // the delay mode is that of the referenced bank, and 0 without a reference
  a_job_dmode :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnd_job_valid |-> cnd_job[DMODE_LSB] == bank_dmode[cnd_job[BANK_LSB]])
  else $error("%m: job delay mode differs from its bank's");

  a_drop_dmode :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnd_drop_valid |-> cnd_drop_job[DMODE_LSB] ==
      (cnd_drop_job[REF_LSB] && bank_dmode[cnd_drop_job[BANK_LSB]]))
  else $error("%m: drop record delay mode differs from its bank's");

  // pointer snapshot: a candidate moves one stage per edge from its intake and waits only in the
  // skid register (during the hold, or while stage 1 is stuck) or behind a stage that cannot move,
  // so it samples the ring view as stage 6 loads, at the fifth edge after intake when it never waits
  localparam int STAGES = 7;
  localparam int SNAP_STAGE = 6;

  bit [STAGES:0] model_busy;
  logic [CAND_BEAM_W-1:0] model_beam[STAGES+1];
  bit model_tready;
  int model_gap;
  bit [STAGES:1] model_load;
  bit model_enter;
  bit model_skid_next;
  wire [CAND_BEAM_W-1:0] port_beam = s_axis_cand_tdata[CAND_BEAM_LSB+:CAND_BEAM_W];

  always_comb begin
    model_load[STAGES] = !model_busy[STAGES] || cand_out_ready;
    for (int s = STAGES - 1; s >= 1; s--) model_load[s] = !model_busy[s] || model_load[s+1];
    model_enter = (model_busy[0] || cand_fire) && model_load[1] && !cfg_intake_hold;
    model_skid_next = (model_busy[0] || cand_fire) && !model_enter;
  end

  wire model_snap = model_load[SNAP_STAGE] && model_busy[SNAP_STAGE-1];
  wire design_snap = cand_load6 && cand_valid5;

  // ring view as every unit holds it, one edge after each broadcast
  bit view_started[BEAMS];
  logic [GEN_W-1:0] view_gen[BEAMS];
  logic [SEQ_W-1:0] view_gen_start[BEAMS];
  logic [SEQ_W-1:0] view_oldest[BEAMS];
  logic [SEQ_W-1:0] view_committed[BEAMS];

  bit snap_check;
  logic [CAND_BEAM_W-1:0] snap_beam;
  bit snap_started;
  logic [GEN_W-1:0] snap_gen;
  logic [SEQ_W-1:0] snap_gen_start;
  logic [SEQ_W-1:0] snap_oldest;
  logic [SEQ_W-1:0] snap_committed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_busy <= '0;
      model_tready <= 1'b0;
      model_gap <= 0;
      snap_check <= 1'b0;
      for (int b = 0; b < BEAMS; b++) begin
        view_started[b] <= 1'b0;
        view_gen[b] <= '0;
        view_gen_start[b] <= '0;
        view_oldest[b] <= '0;
        view_committed[b] <= '0;
      end
    end else begin
      automatic int gap = cand_fire ? 3 : (model_gap > 0 ? model_gap - 1 : 0);
      for (int s = STAGES; s >= 2; s--) begin
        if (model_load[s]) begin
          model_busy[s] <= model_busy[s-1];
          model_beam[s] <= model_beam[s-1];
        end
      end
      if (model_load[1]) begin
        model_busy[1] <= model_enter;
        model_beam[1] <= model_busy[0] ? model_beam[0] : port_beam;
      end
      model_busy[0] <= model_skid_next;
      if (cand_fire) model_beam[0] <= port_beam;
      model_gap <= gap;
      model_tready <= gap == 0 && !model_skid_next && !drop_full && !cfg_intake_hold;

      snap_check <= model_snap && int'(model_beam[SNAP_STAGE-1]) < BEAMS;
      if (model_snap) begin
        automatic int b = int'(model_beam[SNAP_STAGE-1][BEAM_W-1:0]);
        snap_beam <= model_beam[SNAP_STAGE-1];
        snap_started <= view_started[b];
        snap_gen <= view_gen[b];
        snap_gen_start <= view_gen_start[b];
        snap_oldest <= view_oldest[b];
        snap_committed <= view_committed[b];
      end
      if (ing_bc_valid) begin
        view_started[ing_bc_beam] <= ing_bc_started;
        view_gen[ing_bc_beam] <= ing_bc_gen;
        view_gen_start[ing_bc_beam] <= ing_bc_gen_start;
        view_oldest[ing_bc_beam] <= ing_bc_oldest;
        view_committed[ing_bc_beam] <= ing_bc_committed;
      end
    end
  end

  a_tready_exact :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_cand_tready == model_tready)
  else
    $error(
        "%m: tready %b where the cycle before gives %b",
        $sampled(s_axis_cand_tready),
        $sampled(model_tready)
    );

  a_snapshot_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      design_snap == model_snap && (model_snap -> cand_beam_s5 == model_beam[SNAP_STAGE-1]))
  else
    $error(
        "%m: pointer snapshot %b where the intake and the waits give %b (beam %0d)",
        $sampled(design_snap),
        $sampled(model_snap),
        $sampled(model_beam[SNAP_STAGE-1])
    );

  a_snapshot_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_check |-> cand_started_s6 == snap_started && cand_gen_s6 == snap_gen &&
      cand_gen_start_s6 == snap_gen_start && cand_oldest_s6 == snap_oldest &&
      cand_committed_s6 == snap_committed)
  else
    $error(
        "%m: beam %0d sampled started %b gen %0d committed %0d, the view at its edge holds %b %0d %0d",
        $sampled(snap_beam),
        $sampled(cand_started_s6),
        $sampled(cand_gen_s6),
        $sampled(cand_committed_s6),
        $sampled(snap_started),
        $sampled(snap_gen),
        $sampled(snap_committed)
    );

  // generations: a bump moves every beam at once, and its broadcast can come up to the end of
  // the hold, so a beam counts as moved from the bump until its own announcement
  bit bump_unseen[BEAMS];
  bit job_waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_waiting <= 1'b0;
      for (int b = 0; b < BEAMS; b++) bump_unseen[b] <= 1'b0;
    end else begin
      job_waiting <= cnd_job_valid && !cnd_job_ready;
      for (int b = 0; b < BEAMS; b++) begin
        if (ing_bc_valid && int'(ing_bc_beam) == b) bump_unseen[b] <= 1'b0;
        if (cfg_gen_bump) bump_unseen[b] <= 1'b1;
      end
    end
  end

  wire [BEAM_W-1:0] job_beam = cnd_job[JOB_BEAM_LSB+:BEAM_W];
  wire [GEN_W-1:0] job_gen = cnd_job[JOB_GEN_LSB+:GEN_W];

  // a job offered without its stale mark holds its beam's generation as of the cycle before
  a_job_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnd_job_valid && !job_waiting && !cnd_job_stale |->
      !bump_unseen[job_beam] && view_gen[job_beam] == job_gen)
  else
    $error(
        "%m: job of beam %0d generation %0d offered unmarked, beam at %0d%s",
        job_beam,
        job_gen,
        view_gen[job_beam],
        bump_unseen[job_beam] ? " before the announcement of a bump" : ""
    );

  // row range of an admitted candidate from its bank as it stands, which cannot change while the
  // candidate holds its reference: last = s + D + on + X_max + L + guard + post - 1
  logic [WENT_W-1:0] range_win;
  logic [SEQ_W-1:0] range_first;
  logic [SEQ_W-1:0] range_last;
  longint unsigned range_product;
  longint unsigned range_delay;
  longint unsigned range_tail;
  bit range_linear;

  always_comb begin
    range_win = cfg_bank_win[(int'(cand_bank)*WCODES+int'(cand_wcode))*WENT_W+:WENT_W];
    range_linear = cfg_bank_param[int'(cand_bank)*BP_W+BP_DMODE_LSB];
    range_product = longint'(cand_dm) *
        longint'(cfg_bank_param[int'(cand_bank)*BP_W+BP_CMAX_LSB+:CONST_W]);
    if (range_linear) range_delay = (range_product + (64'd1 << 11)) >> CONST_FRAC;
    else range_delay = (range_product + (64'd1 << (CONST_FRAC - 1))) >> CONST_FRAC;
    range_tail = (longint'(range_win[WENT_TAIL_LSB+:WIN_W]) *
                  longint'(cfg_bank_param[int'(cand_bank)*BP_W+BP_SMAX_LSB+:SCALE_W]) +
                  (64'd1 << SCALE_FRAC) - 1) >> SCALE_FRAC;
    range_first = cand_seq - SEQ_W'(range_win[WENT_PRE_LSB+:WIN_W]) -
        SEQ_W'(range_win[WENT_GUARD_LSB+:GUARD_W]);
    range_last = cand_seq + SEQ_W'(range_delay) + SEQ_W'(range_win[WENT_ON_LSB+:WIN_W]) +
        SEQ_W'(range_tail) + SEQ_W'(range_linear) + SEQ_W'(range_win[WENT_GUARD_LSB+:GUARD_W]) +
        SEQ_W'(range_win[WENT_POST_LSB+:WIN_W]) - SEQ_W'(1);
  end

  a_row_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_out_valid && cand_reason == '0 |-> cand_first == range_first && cand_last == range_last)
  else
    $error(
        "%m: rows %0d..%0d, the window entry and bank give %0d..%0d",
        $sampled(cand_first),
        $sampled(cand_last),
        $sampled(range_first),
        $sampled(range_last)
    );

  c_tail_admitted :
  cover property (@(posedge clk) disable iff (!rst_n)
      cand_out_valid && cand_reason == '0 && range_tail != 0);

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(q_count) == QUEUE);

  c_evict :
  cover property (@(posedge clk) disable iff (!rst_n) adm_evict);

  c_drop_full :
  cover property (@(posedge clk) disable iff (!rst_n) drop_full);

endmodule
