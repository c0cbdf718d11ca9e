module hvf_cand_dispatch #(
    parameter integer PAYLOAD_W = 69
) (
    clk,
    rst_n,
    cfg_margin,
    cfg_bank_param,
    cfg_bank_win,
    cfg_intake_hold,
    cfg_gen_bump,
    rv_started,
    rv_oldest,
    rv_gen_start,
    rv_gen,
    bc_valid,
    bc_beam,
    bc_gen,
    best_valid,
    best_idx,
    best_tag,
    q_valid,
    q_claim,
    q_tag,
    q_ready,
    q_gen_bad,
    q_expired,
    q_timed_out,
    rd_slot,
    rd_beam,
    rd_gen,
    rd_first,
    rd_last,
    rd_snr,
    rd_payload,
    claim_valid,
    claim_slot,
    unclaim_valid,
    unclaim_slot,
    unclaim_gen_bad,
    unclaim_expired,
    free_req,
    free_slot,
    free_grant,
    cnd_job_valid,
    cnd_job_ready,
    cnd_job,
    cnd_job_stale
);

  `include "hvf_params.vh"
  `include "hvf_defs.vh"

  localparam integer SEQ_LSB = 0;
  localparam integer DM_LSB = SEQ_LSB + HVF_SEQ_W;
  localparam integer WCODE_LSB = DM_LSB + HVF_DM_W;
  localparam integer TAG_LSB = WCODE_LSB + HVF_WCODE_W;
  localparam integer BANK_LSB = TAG_LSB + HVF_TAG_W;

  input wire clk;
  input wire rst_n;
  input wire [15:0] cfg_margin;
  input wire [2*HVF_BP_W-1:0] cfg_bank_param;
  input wire [2*HVF_WCODES*HVF_WENT_W-1:0] cfg_bank_win;
  input wire cfg_intake_hold;
  input wire cfg_gen_bump;

  // ring view
  input wire [HVF_BEAMS-1:0] rv_started;
  input wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_oldest;
  input wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_gen_start;
  input wire [HVF_BEAMS*HVF_GEN_W-1:0] rv_gen;

  // ring broadcast, one cycle ahead of the ring view
  input wire bc_valid;
  input wire [HVF_BEAM_W-1:0] bc_beam;
  input wire [HVF_GEN_W-1:0] bc_gen;

  // best ready entry, a few cycles old
  input wire best_valid;
  input wire [HVF_QUEUE_W-1:0] best_idx;
  input wire best_tag;

  // queue state and read port
  input wire [HVF_QUEUE-1:0] q_valid;
  input wire [HVF_QUEUE-1:0] q_claim;
  input wire [HVF_QUEUE-1:0] q_tag;
  input wire [HVF_QUEUE-1:0] q_ready;
  input wire [HVF_QUEUE-1:0] q_gen_bad;
  input wire [HVF_QUEUE-1:0] q_expired;
  input wire [HVF_QUEUE-1:0] q_timed_out;
  output wire [HVF_QUEUE_W-1:0] rd_slot;
  input wire [HVF_BEAM_W-1:0] rd_beam;
  input wire [HVF_GEN_W-1:0] rd_gen;
  input wire [HVF_SEQ_W-1:0] rd_first;
  input wire [HVF_SEQ_W-1:0] rd_last;
  input wire [HVF_SNR_W-1:0] rd_snr;
  input wire [PAYLOAD_W-1:0] rd_payload;

  // queue updates
  output wire claim_valid;
  output wire [HVF_QUEUE_W-1:0] claim_slot;
  output wire unclaim_valid;
  output wire [HVF_QUEUE_W-1:0] unclaim_slot;
  output wire unclaim_gen_bad;
  output wire unclaim_expired;
  output wire free_req;
  output wire [HVF_QUEUE_W-1:0] free_slot;
  input wire free_grant;

  // job stream
  output wire cnd_job_valid;
  input wire cnd_job_ready;
  output wire [HVF_JOB_W-1:0] cnd_job;
  output wire cnd_job_stale;

  reg disp_valid_s1;
  reg disp_valid_s2;
  reg disp_valid_s3;
  reg disp_valid_s4;
  reg disp_job_valid_q;
  reg [HVF_JOB_W-1:0] disp_job_q;

  // pick the tree winner when it is still eligible and the job path is free. nothing starts
  // during the intake hold, because a beam's view keeps its old generation until the beam is
  // announced, which can be late in the hold
  wire disp_idle = ~disp_valid_s1 & ~disp_valid_s2 & ~disp_valid_s3 & ~disp_valid_s4 & ~disp_job_valid_q;
  wire disp_eligible = q_valid[best_idx] & ~q_claim[best_idx] & (q_tag[best_idx] == best_tag) &
      q_ready[best_idx] & ~q_gen_bad[best_idx] & ~q_expired[best_idx] & ~q_timed_out[best_idx];
  wire disp_start = disp_idle & cnd_job_ready & best_valid & disp_eligible & ~cfg_intake_hold;

  assign claim_valid = disp_start;
  assign claim_slot  = best_idx;

  reg [HVF_QUEUE_W-1:0] disp_slot_s1;
  reg [HVF_QUEUE_W-1:0] disp_slot_s2;
  reg [HVF_QUEUE_W-1:0] disp_slot_s3;
  reg [HVF_QUEUE_W-1:0] disp_slot_s4;

  // stage 2: entry fields
  reg [ HVF_BEAM_W-1:0] disp_beam_s2;
  reg [  HVF_GEN_W-1:0] disp_gen_s2;
  reg [  HVF_SEQ_W-1:0] disp_first_s2;
  reg [  HVF_SEQ_W-1:0] disp_last_s2;
  reg [  HVF_SNR_W-1:0] disp_snr_s2;
  reg [  PAYLOAD_W-1:0] disp_payload_s2;

  assign rd_slot = disp_slot_s1;

  // stage 3: beam pointers
  reg [HVF_BEAM_W-1:0] disp_beam_s3;
  reg [HVF_GEN_W-1:0] disp_gen_s3;
  reg [HVF_SEQ_W-1:0] disp_first_s3;
  reg [HVF_SEQ_W-1:0] disp_last_s3;
  reg [HVF_SNR_W-1:0] disp_snr_s3;
  reg [PAYLOAD_W-1:0] disp_payload_s3;
  reg disp_stale_s2;
  reg disp_stale_s3;
  reg disp_started_s3;
  reg [HVF_GEN_W-1:0] disp_ring_gen_s3;
  reg [HVF_SEQ_W-1:0] disp_gen_start_s3;
  reg [HVF_SEQ_W-1:0] disp_oldest_s3;

  // stage 4: generation and expiry checks
  reg [HVF_BEAM_W-1:0] disp_beam_s4;
  reg [HVF_GEN_W-1:0] disp_gen_s4;
  reg [HVF_SEQ_W-1:0] disp_first_s4;
  reg [HVF_SEQ_W-1:0] disp_last_s4;
  reg [HVF_SNR_W-1:0] disp_snr_s4;
  reg [PAYLOAD_W-1:0] disp_payload_s4;
  reg disp_gen_fail_s4;
  reg disp_stale_s4;
  reg [HVF_SEQ_W-1:0] disp_oldest_margin_s4;

  wire [HVF_SEQ_W-1:0] disp_first_gen_s3 = disp_first_s3 - disp_gen_start_s3;

  // the ring view sampled at s3 holds the broadcasts up to the cycle before; every later
  // broadcast of another generation of the beam marks the job, because enough changes
  // bring the generation back to the job's own. a bump marks the job at every stage, because
  // it moves every beam long before the beam is announced
  wire disp_moved_s2 = bc_valid & (bc_beam == disp_beam_s2) & (bc_gen != disp_gen_s2);
  wire disp_moved_s3 = bc_valid & (bc_beam == disp_beam_s3) & (bc_gen != disp_gen_s3);
  wire disp_moved_s4 = bc_valid & (bc_beam == disp_beam_s4) & (bc_gen != disp_gen_s4);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_valid_s1 <= 1'b0;
      disp_valid_s2 <= 1'b0;
      disp_valid_s3 <= 1'b0;
    end else begin
      disp_valid_s1 <= disp_start;
      disp_valid_s2 <= disp_valid_s1;
      disp_valid_s3 <= disp_valid_s2;
    end
  end

  always @(posedge clk) begin
    disp_slot_s1 <= best_idx;
    disp_slot_s2 <= disp_slot_s1;
    disp_beam_s2 <= rd_beam;
    disp_gen_s2 <= rd_gen;
    disp_first_s2 <= rd_first;
    disp_last_s2 <= rd_last;
    disp_snr_s2 <= rd_snr;
    disp_payload_s2 <= rd_payload;
    disp_slot_s3 <= disp_slot_s2;
    disp_beam_s3 <= disp_beam_s2;
    disp_gen_s3 <= disp_gen_s2;
    disp_first_s3 <= disp_first_s2;
    disp_last_s3 <= disp_last_s2;
    disp_snr_s3 <= disp_snr_s2;
    disp_payload_s3 <= disp_payload_s2;
    disp_started_s3 <= rv_started[disp_beam_s2];
    disp_ring_gen_s3 <= rv_gen[disp_beam_s2*HVF_GEN_W+:HVF_GEN_W];
    disp_gen_start_s3 <= rv_gen_start[disp_beam_s2*HVF_SEQ_W+:HVF_SEQ_W];
    disp_oldest_s3 <= rv_oldest[disp_beam_s2*HVF_SEQ_W+:HVF_SEQ_W];
    disp_stale_s2 <= cfg_gen_bump;
    disp_stale_s3 <= disp_stale_s2 | disp_moved_s2 | cfg_gen_bump;
    if (!disp_valid_s4) begin
      disp_slot_s4 <= disp_slot_s3;
      disp_beam_s4 <= disp_beam_s3;
      disp_gen_s4 <= disp_gen_s3;
      disp_first_s4 <= disp_first_s3;
      disp_last_s4 <= disp_last_s3;
      disp_snr_s4 <= disp_snr_s3;
      disp_payload_s4 <= disp_payload_s3;
      disp_gen_fail_s4 <= ~disp_started_s3 | (disp_ring_gen_s3 != disp_gen_s3) |
          disp_first_gen_s3[HVF_SEQ_W-1];
      disp_oldest_margin_s4 <= disp_oldest_s3 + {{(HVF_SEQ_W - 16) {1'b0}}, cfg_margin};
      disp_stale_s4 <= disp_stale_s3 | disp_moved_s3 | cfg_gen_bump;
    end else begin
      disp_stale_s4 <= disp_stale_s4 | disp_moved_s4 | cfg_gen_bump;
    end
  end

  // stage 4 waits for the queue to free the entry, unless a check drops it
  wire [HVF_SEQ_W-1:0] disp_first_oldest_s4 = disp_first_s4 - disp_oldest_margin_s4;
  wire disp_drop_gen_s4 = disp_gen_fail_s4 | disp_stale_s4 | q_gen_bad[disp_slot_s4];
  wire disp_drop_expired_s4 = disp_first_oldest_s4[HVF_SEQ_W-1] | q_expired[disp_slot_s4];
  wire disp_drop_s4 = disp_valid_s4 & (disp_drop_gen_s4 | disp_drop_expired_s4);
  wire disp_send_s4 = disp_valid_s4 & ~disp_drop_gen_s4 & ~disp_drop_expired_s4;

  assign unclaim_valid   = disp_drop_s4;
  assign unclaim_slot    = disp_slot_s4;
  assign unclaim_gen_bad = disp_drop_gen_s4;
  assign unclaim_expired = ~disp_drop_gen_s4;
  assign free_req        = disp_send_s4;
  assign free_slot       = disp_slot_s4;

  wire disp_free_go = disp_send_s4 & free_grant;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_valid_s4 <= 1'b0;
    end else if (disp_valid_s3) begin
      disp_valid_s4 <= 1'b1;
    end else if (disp_drop_s4 || disp_free_go) begin
      disp_valid_s4 <= 1'b0;
    end
  end

  // job register
  wire [HVF_JOB_W-1:0] disp_job_s4;

  hvf_cand_pack u_pack (
      .cfg_bank_param(cfg_bank_param),
      .cfg_bank_win  (cfg_bank_win),
      .pack_beam     ({1'b0, disp_beam_s4}),
      .pack_seq      (disp_payload_s4[SEQ_LSB+:HVF_SEQ_W]),
      .pack_dm       (disp_payload_s4[DM_LSB+:HVF_DM_W]),
      .pack_wcode    (disp_payload_s4[WCODE_LSB+:HVF_WCODE_W]),
      .pack_tag      (disp_payload_s4[TAG_LSB+:HVF_TAG_W]),
      .pack_snr      (disp_snr_s4),
      .pack_bank     (disp_payload_s4[BANK_LSB]),
      .pack_active   (1'b1),
      .pack_gen      (disp_gen_s4),
      .pack_first    (disp_first_s4),
      .pack_last     (disp_last_s4),
      .pack_drop     (HVF_DROP_NONE),
      .pack_job      (disp_job_s4)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_job_valid_q <= 1'b0;
    end else if (disp_free_go) begin
      disp_job_valid_q <= 1'b1;
    end else if (cnd_job_ready) begin
      disp_job_valid_q <= 1'b0;
    end
  end

  // a change in the cycle of the hand-over travels with the job; later ones are watched by
  // the delay unit from the cycle the job is offered
  reg disp_job_stale_q;

  always @(posedge clk) begin
    if (disp_free_go) begin
      disp_job_q       <= disp_job_s4;
      disp_job_stale_q <= disp_moved_s4 | cfg_gen_bump;
    end
  end

  assign cnd_job_valid = disp_job_valid_q;
  assign cnd_job       = disp_job_q;
  assign cnd_job_stale = disp_job_stale_q;

endmodule
