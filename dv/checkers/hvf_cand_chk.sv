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
    parameter int JOB_GEN_LSB = 0
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s_axis_cand_tvalid,
    input logic                     s_axis_cand_tready,
    input logic                     cfg_active_valid,
    input logic                     cfg_intake_hold,
    input logic                     cfg_gen_bump,
    input logic [       2*BP_W-1:0] cfg_bank_param,
    input logic                     cnd_ref_take,
    input logic                     cnd_job_valid,
    input logic                     cnd_job_ready,
    input logic [        JOB_W-1:0] cnd_job,
    input logic                     cnd_job_stale,
    input logic                     cnd_drop_valid,
    input logic                     cnd_drop_ready,
    input logic [        JOB_W-1:0] cnd_drop_job,
    input logic                     drop_full,
    input logic [        QUEUE-1:0] q_valid,
    input logic [        QUEUE-1:0] q_claim,
    input logic [QUEUE*QUEUE_W-1:0] q_rank,
    input logic [        QUEUE_W:0] q_count,
    input logic                     q_ins_valid,
    input logic [      QUEUE_W-1:0] q_ins_slot,
    input logic                     q_free_valid,
    input logic [      QUEUE_W-1:0] q_free_slot,
    input logic                     q_claim_disp_valid,
    input logic [      QUEUE_W-1:0] q_claim_disp_slot,
    input logic                     q_claim_drop_valid,
    input logic [      QUEUE_W-1:0] q_claim_drop_slot,
    input logic                     adm_evict,
    input logic                     ing_bc_valid,
    input logic [       BEAM_W-1:0] ing_bc_beam,
    input logic                     ing_bc_started,
    input logic [        GEN_W-1:0] ing_bc_gen,
    input logic                     cand_load6,
    input logic                     cand_valid5,
    input logic [  CAND_BEAM_W-1:0] cand_beam_s5,
    input logic                     cand_started_s6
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

  a_no_intake_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) drop_full |-> !s_axis_cand_tready)
  else $error("%m: tready high with the drop record buffer full");

  a_no_intake_on_hold :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_intake_hold |-> !s_axis_cand_tready)
  else $error("%m: tready high during the intake hold");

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

  // started beams: a candidate's pointer snapshot, taken at the fifth edge after intake or later,
  // sees every broadcast up to the edge before it
  localparam int INTAKE_SLOTS = 8;

  longint now;
  longint intake_at[INTAKE_SLOTS];
  int intake_head;
  int intake_count;
  bit view_started[BEAMS];
  bit snap_check;
  bit snap_expect;
  bit snap_soon;
  logic [CAND_BEAM_W-1:0] snap_beam;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= 0;
      intake_head <= 0;
      intake_count <= 0;
      snap_check <= 1'b0;
      snap_soon <= 1'b0;
      for (int b = 0; b < BEAMS; b++) view_started[b] <= 1'b0;
    end else begin
      automatic int head = intake_head;
      automatic int count = intake_count;
      now <= now + 1;
      if (cand_fire) begin
        intake_at[(head+count)%INTAKE_SLOTS] = now;
        count++;
      end
      snap_check <= 1'b0;
      snap_soon  <= 1'b0;
      if (cand_load6 && cand_valid5 && count > 0) begin
        snap_soon <= now < intake_at[head] + 5;
        snap_check <= int'(cand_beam_s5) < BEAMS;
        snap_expect <= view_started[cand_beam_s5[BEAM_W-1:0]];
        snap_beam <= cand_beam_s5;
        head = (head + 1) % INTAKE_SLOTS;
        count--;
      end
      if (ing_bc_valid) view_started[ing_bc_beam] <= ing_bc_started;
      intake_head  <= head;
      intake_count <= count;
    end
  end

  a_snapshot_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n) !snap_soon)
  else $error("%m: pointer snapshot before the fifth edge after intake");

  a_snapshot_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_check |-> cand_started_s6 == snap_expect)
  else
    $error(
        "%m: beam %0d snapshot started %b, broadcasts up to the edge before say %b",
        snap_beam,
        cand_started_s6,
        snap_expect
    );

  // generations: a bump moves every beam at once, and its broadcast can come up to the end of
  // the hold, so a beam counts as moved from the bump until its own announcement
  logic [GEN_W-1:0] view_gen[BEAMS];
  bit bump_unseen[BEAMS];
  bit job_waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_waiting <= 1'b0;
      for (int b = 0; b < BEAMS; b++) begin
        view_gen[b] <= '0;
        bump_unseen[b] <= 1'b0;
      end
    end else begin
      job_waiting <= cnd_job_valid && !cnd_job_ready;
      for (int b = 0; b < BEAMS; b++) begin
        if (ing_bc_valid && int'(ing_bc_beam) == b) begin
          view_gen[b] <= ing_bc_gen;
          bump_unseen[b] <= 1'b0;
        end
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

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(q_count) == QUEUE);

  c_evict :
  cover property (@(posedge clk) disable iff (!rst_n) adm_evict);

  c_drop_full :
  cover property (@(posedge clk) disable iff (!rst_n) drop_full);

endmodule
