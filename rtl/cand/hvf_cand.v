module hvf_cand (
    clk,
    rst_n,
    s_axis_cand_tvalid,
    s_axis_cand_tready,
    s_axis_cand_tdata,
    cfg_enable,
    cfg_active_valid,
    cfg_active_bank,
    cfg_bank_param,
    cfg_bank_win,
    cfg_ring_depth,
    cfg_margin,
    cfg_age_tick,
    cfg_timeout,
    cfg_intake_hold,
    cfg_gen_bump,
    ing_bc_valid,
    ing_bc_beam,
    ing_bc_started,
    ing_bc_issued,
    ing_bc_committed,
    ing_bc_oldest,
    ing_bc_gen_start,
    ing_bc_issued_slot,
    ing_bc_gen,
    ing_bc_range_op,
    ing_bc_range_idx,
    ing_bc_range_first,
    ing_bc_range_last,
    ing_bc_range_clear,
    cnd_ref_take,
    cnd_evt,
    cnd_job_valid,
    cnd_job_ready,
    cnd_job,
    cnd_job_stale,
    cnd_drop_valid,
    cnd_drop_ready,
    cnd_drop_job
);

  `include "hvf_params.vh"
  `include "hvf_defs.vh"

  input wire clk;
  input wire rst_n;

  // candidate stream
  input wire s_axis_cand_tvalid;
  output wire s_axis_cand_tready;
  input wire [HVF_CAND_W-1:0] s_axis_cand_tdata;

  // configuration
  input wire cfg_enable;
  input wire cfg_active_valid;
  input wire cfg_active_bank;
  input wire [2*HVF_BP_W-1:0] cfg_bank_param;
  input wire [2*HVF_WCODES*HVF_WENT_W-1:0] cfg_bank_win;
  input wire [HVF_DEPTH_W-1:0] cfg_ring_depth;
  input wire [15:0] cfg_margin;
  input wire [31:0] cfg_age_tick;
  input wire [31:0] cfg_timeout;
  input wire cfg_intake_hold;
  input wire cfg_gen_bump;

  // ring broadcast
  input wire ing_bc_valid;
  input wire [HVF_BEAM_W-1:0] ing_bc_beam;
  input wire ing_bc_started;
  input wire [HVF_SEQ_W-1:0] ing_bc_issued;
  input wire [HVF_SEQ_W-1:0] ing_bc_committed;
  input wire [HVF_SEQ_W-1:0] ing_bc_oldest;
  input wire [HVF_SEQ_W-1:0] ing_bc_gen_start;
  input wire [HVF_DEPTH_W-1:0] ing_bc_issued_slot;
  input wire [HVF_GEN_W-1:0] ing_bc_gen;
  input wire [HVF_RANGE_OP_W-1:0] ing_bc_range_op;
  input wire [HVF_RANGE_W-1:0] ing_bc_range_idx;
  input wire [HVF_SEQ_W-1:0] ing_bc_range_first;
  input wire [HVF_SEQ_W-1:0] ing_bc_range_last;
  input wire ing_bc_range_clear;

  // references and events
  output wire cnd_ref_take;
  output wire [HVF_EVT_W-1:0] cnd_evt;

  // jobs and drop records
  output wire cnd_job_valid;
  input wire cnd_job_ready;
  output wire [HVF_JOB_W-1:0] cnd_job;
  output wire cnd_job_stale;
  output wire cnd_drop_valid;
  input wire cnd_drop_ready;
  output wire [HVF_JOB_W-1:0] cnd_drop_job;

  // queue payload: bank, tag, width code, DM code and sequence
  localparam integer SEQ_LSB = 0;
  localparam integer DM_LSB = SEQ_LSB + HVF_SEQ_W;
  localparam integer WCODE_LSB = DM_LSB + HVF_DM_W;
  localparam integer TAG_LSB = WCODE_LSB + HVF_WCODE_W;
  localparam integer BANK_LSB = TAG_LSB + HVF_TAG_W;
  localparam integer PAYLOAD_W = BANK_LSB + 1;
  localparam integer KEY_W = HVF_PRIO_W + HVF_QUEUE_W;
  localparam integer COUNT_W = HVF_QUEUE_W + 1;
  localparam integer DROP_DEPTH = 8;
  localparam [COUNT_W-1:0] QUEUE_FULL_COUNT = HVF_QUEUE[COUNT_W-1:0];
  localparam [1:0] INSERT_GAP = 2'd3;

  // ring view
  wire [HVF_BEAMS-1:0] rv_started;
  wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_committed;
  wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_oldest;
  wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_gen_start;
  wire [HVF_BEAMS*HVF_GEN_W-1:0] rv_gen;
  /* verilator lint_off UNUSEDSIGNAL */
  // the issued pointers and invalid ranges are for the fetch, not for admission
  wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_issued;
  wire [HVF_BEAMS*HVF_DEPTH_W-1:0] rv_issued_slot;
  wire [HVF_INVALID_RANGES-1:0] rv_range_valid;
  wire [HVF_INVALID_RANGES*HVF_BEAM_W-1:0] rv_range_beam;
  wire [HVF_INVALID_RANGES*HVF_SEQ_W-1:0] rv_range_first;
  wire [HVF_INVALID_RANGES*HVF_SEQ_W-1:0] rv_range_last;
  /* verilator lint_on UNUSEDSIGNAL */

  hvf_ring_view u_ring_view (
      .clk               (clk),
      .rst_n             (rst_n),
      .ing_bc_valid      (ing_bc_valid),
      .ing_bc_beam       (ing_bc_beam),
      .ing_bc_started    (ing_bc_started),
      .ing_bc_issued     (ing_bc_issued),
      .ing_bc_committed  (ing_bc_committed),
      .ing_bc_oldest     (ing_bc_oldest),
      .ing_bc_gen_start  (ing_bc_gen_start),
      .ing_bc_issued_slot(ing_bc_issued_slot),
      .ing_bc_gen        (ing_bc_gen),
      .ing_bc_range_op   (ing_bc_range_op),
      .ing_bc_range_idx  (ing_bc_range_idx),
      .ing_bc_range_first(ing_bc_range_first),
      .ing_bc_range_last (ing_bc_range_last),
      .ing_bc_range_clear(ing_bc_range_clear),
      .rv_started        (rv_started),
      .rv_issued         (rv_issued),
      .rv_committed      (rv_committed),
      .rv_oldest         (rv_oldest),
      .rv_gen_start      (rv_gen_start),
      .rv_issued_slot    (rv_issued_slot),
      .rv_gen            (rv_gen),
      .rv_range_valid    (rv_range_valid),
      .rv_range_beam     (rv_range_beam),
      .rv_range_first    (rv_range_first),
      .rv_range_last     (rv_range_last)
  );

  // ring event, one cycle behind the ring view
  reg ev_valid_s1;
  reg [HVF_BEAM_W-1:0] ev_beam_s1;
  reg ev_started_s1;
  reg [HVF_GEN_W-1:0] ev_gen_s1;
  reg [HVF_SEQ_W-1:0] ev_gen_start_s1;
  reg [HVF_SEQ_W-1:0] ev_committed_s1;
  reg [HVF_SEQ_W-1:0] ev_oldest_margin_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_s1 <= 1'b0;
    end else begin
      ev_valid_s1 <= ing_bc_valid;
    end
  end

  always @(posedge clk) begin
    ev_beam_s1          <= ing_bc_beam;
    ev_started_s1       <= ing_bc_started;
    ev_gen_s1           <= ing_bc_gen;
    ev_gen_start_s1     <= ing_bc_gen_start;
    ev_committed_s1     <= ing_bc_committed;
    ev_oldest_margin_s1 <= ing_bc_oldest + {{(HVF_SEQ_W - 16) {1'b0}}, cfg_margin};
  end

  // intake and the admission checks
  wire drop_full;
  wire cand_fire;
  wire cand_valid;
  wire cand_ready;
  wire [HVF_CAND_BEAM_W-1:0] cand_beam;
  wire [HVF_SEQ_W-1:0] cand_seq;
  wire [HVF_DM_W-1:0] cand_dm;
  wire [HVF_WCODE_W-1:0] cand_wcode;
  wire [HVF_TAG_W-1:0] cand_tag;
  wire [HVF_SNR_W-1:0] cand_snr;
  wire cand_bank;
  wire cand_active;
  wire [HVF_GEN_W-1:0] cand_gen;
  wire [HVF_SEQ_W-1:0] cand_first;
  wire [HVF_SEQ_W-1:0] cand_last;
  wire [HVF_REASON_W-1:0] cand_reason;
  wire cand_gen_fail;
  wire cand_expired;
  wire cand_future;
  wire cand_ready_now;

  hvf_cand_intake u_intake (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_cand_tvalid(s_axis_cand_tvalid),
      .s_axis_cand_tready(s_axis_cand_tready),
      .s_axis_cand_tdata (s_axis_cand_tdata),
      .cfg_enable        (cfg_enable),
      .cfg_active_valid  (cfg_active_valid),
      .cfg_active_bank   (cfg_active_bank),
      .cfg_bank_param    (cfg_bank_param),
      .cfg_bank_win      (cfg_bank_win),
      .cfg_ring_depth    (cfg_ring_depth),
      .cfg_margin        (cfg_margin),
      .cfg_intake_hold   (cfg_intake_hold),
      .drop_full         (drop_full),
      .ev_valid          (ev_valid_s1),
      .ev_beam           (ev_beam_s1),
      .ev_started        (ev_started_s1),
      .ev_gen            (ev_gen_s1),
      .ev_gen_start      (ev_gen_start_s1),
      .ev_committed      (ev_committed_s1),
      .ev_oldest_margin  (ev_oldest_margin_s1),
      .rv_started        (rv_started),
      .rv_committed      (rv_committed),
      .rv_oldest         (rv_oldest),
      .rv_gen_start      (rv_gen_start),
      .rv_gen            (rv_gen),
      .cnd_ref_take      (cnd_ref_take),
      .cand_fire         (cand_fire),
      .out_valid         (cand_valid),
      .out_ready         (cand_ready),
      .out_beam          (cand_beam),
      .out_seq           (cand_seq),
      .out_dm            (cand_dm),
      .out_wcode         (cand_wcode),
      .out_tag           (cand_tag),
      .out_snr           (cand_snr),
      .out_bank          (cand_bank),
      .out_active        (cand_active),
      .out_gen           (cand_gen),
      .out_first         (cand_first),
      .out_last          (cand_last),
      .out_reason        (cand_reason),
      .out_gen_fail      (cand_gen_fail),
      .out_expired       (cand_expired),
      .out_future        (cand_future),
      .out_ready_now     (cand_ready_now)
  );

  // queue
  wire q_ins_valid;
  wire [HVF_QUEUE_W-1:0] q_ins_slot;
  wire q_free_valid;
  wire [HVF_QUEUE_W-1:0] q_free_slot;
  wire q_claim_disp_valid;
  wire [HVF_QUEUE_W-1:0] q_claim_disp_slot;
  wire q_claim_drop_valid;
  wire [HVF_QUEUE_W-1:0] q_claim_drop_slot;
  wire q_unclaim_valid;
  wire [HVF_QUEUE_W-1:0] q_unclaim_slot;
  wire q_unclaim_gen_bad;
  wire q_unclaim_expired;
  wire [HVF_QUEUE-1:0] q_valid;
  wire [HVF_QUEUE-1:0] q_claim;
  wire [HVF_QUEUE-1:0] q_ready;
  wire [HVF_QUEUE-1:0] q_gen_bad;
  wire [HVF_QUEUE-1:0] q_expired;
  wire [HVF_QUEUE-1:0] q_timed_out;
  wire [HVF_QUEUE-1:0] q_tag;
  wire [HVF_QUEUE*HVF_PRIO_W-1:0] q_prio;
  wire [HVF_QUEUE*HVF_QUEUE_W-1:0] q_rank;
  wire [COUNT_W-1:0] q_count;
  wire [HVF_QUEUE_W-1:0] q_rd_disp_slot;
  wire [HVF_BEAM_W-1:0] q_rd_disp_beam;
  wire [HVF_GEN_W-1:0] q_rd_disp_gen;
  wire [HVF_SEQ_W-1:0] q_rd_disp_first;
  wire [HVF_SEQ_W-1:0] q_rd_disp_last;
  wire [HVF_SNR_W-1:0] q_rd_disp_snr;
  wire [PAYLOAD_W-1:0] q_rd_disp_payload;
  wire [HVF_QUEUE_W-1:0] q_rd_drop_slot;
  wire [HVF_BEAM_W-1:0] q_rd_drop_beam;
  wire [HVF_GEN_W-1:0] q_rd_drop_gen;
  wire [HVF_SEQ_W-1:0] q_rd_drop_first;
  wire [HVF_SEQ_W-1:0] q_rd_drop_last;
  wire [HVF_SNR_W-1:0] q_rd_drop_snr;
  wire [PAYLOAD_W-1:0] q_rd_drop_payload;

  // admission register
  reg adm_valid_q;
  reg [HVF_CAND_BEAM_W-1:0] adm_beam_q;
  reg [HVF_SEQ_W-1:0] adm_seq_q;
  reg [HVF_DM_W-1:0] adm_dm_q;
  reg [HVF_WCODE_W-1:0] adm_wcode_q;
  reg [HVF_TAG_W-1:0] adm_tag_q;
  reg [HVF_SNR_W-1:0] adm_snr_q;
  reg adm_bank_q;
  reg adm_active_q;
  reg [HVF_GEN_W-1:0] adm_gen_q;
  reg [HVF_SEQ_W-1:0] adm_first_q;
  reg [HVF_SEQ_W-1:0] adm_last_q;
  reg [HVF_REASON_W-1:0] adm_reason_q;
  reg adm_gen_fail_q;
  reg adm_expired_q;
  reg adm_future_q;
  reg adm_ready_q;
  reg adm_failed_q;
  reg [1:0] adm_gap_q;

  wire adm_hit_gen_bad;
  wire adm_hit_expired;
  wire adm_hit_ready;

  hvf_cand_hit u_adm_hit (
      .ev_valid        (ev_valid_s1),
      .ev_beam         (ev_beam_s1),
      .ev_started      (ev_started_s1),
      .ev_gen          (ev_gen_s1),
      .ev_gen_start    (ev_gen_start_s1),
      .ev_committed    (ev_committed_s1),
      .ev_oldest_margin(ev_oldest_margin_s1),
      .hit_beam        (adm_beam_q[HVF_BEAM_W-1:0]),
      .hit_gen         (adm_gen_q),
      .hit_first       (adm_first_q),
      .hit_last        (adm_last_q),
      .hit_gen_bad     (adm_hit_gen_bad),
      .hit_expired     (adm_hit_expired),
      .hit_ready       (adm_hit_ready)
  );

  // first failing check in the specified order
  reg [HVF_REASON_W-1:0] adm_reason;
  always @(*) begin
    if (adm_reason_q != HVF_DROP_NONE) begin
      adm_reason = adm_reason_q;
    end else if (adm_gen_fail_q) begin
      adm_reason = HVF_DROP_GENERATION;
    end else if (adm_expired_q) begin
      adm_reason = HVF_DROP_EXPIRED;
    end else if (adm_future_q) begin
      adm_reason = HVF_DROP_FUTURE;
    end else begin
      adm_reason = HVF_DROP_NONE;
    end
  end

  // free slot, lowest index first
  reg [HVF_QUEUE_W-1:0] adm_free_slot;
  integer slot;
  always @(*) begin
    adm_free_slot = {HVF_QUEUE_W{1'b0}};
    for (slot = HVF_QUEUE - 1; slot >= 0; slot = slot - 1) begin
      if (!q_valid[slot]) begin
        adm_free_slot = slot[HVF_QUEUE_W-1:0];
      end
    end
  end

  // eviction victim from the minimum tree
  wire vict_valid;
  wire [HVF_QUEUE_W-1:0] vict_idx;
  wire vict_tag;
  wire [HVF_QUEUE-1:0] q_doomed = q_gen_bad | q_expired | q_timed_out;
  wire q_pending = |(q_valid & (q_claim | q_doomed));
  wire vict_ok = vict_valid & q_valid[vict_idx] & (q_tag[vict_idx] == vict_tag) & ~q_claim[vict_idx] &
      ~q_doomed[vict_idx] & ~(q_claim_disp_valid & (q_claim_disp_slot == vict_idx));
  wire vict_lower = q_prio[vict_idx*HVF_PRIO_W+:HVF_PRIO_W] < adm_snr_q;

  // a full queue waits for leaving entries, then evicts or refuses
  wire adm_pass = adm_valid_q & (adm_reason == HVF_DROP_NONE);
  wire adm_room = (q_count != QUEUE_FULL_COUNT);
  wire adm_gap_ok = (adm_gap_q == 2'd0);
  wire adm_decide_full = adm_pass & ~adm_room & adm_gap_ok & ~q_pending & vict_ok & ~drop_full;
  wire adm_insert_free = adm_pass & adm_room & adm_gap_ok;
  wire adm_evict = adm_decide_full & vict_lower;
  wire adm_refuse = adm_decide_full & ~vict_lower;
  wire adm_drop = adm_valid_q & (adm_reason != HVF_DROP_NONE) & ~drop_full;
  wire adm_push = adm_evict | adm_refuse | adm_drop;
  wire adm_done = adm_insert_free | adm_evict | adm_refuse | adm_drop;

  assign cand_ready  = ~adm_valid_q | adm_done;
  assign q_ins_valid = adm_insert_free | adm_evict;
  assign q_ins_slot  = adm_evict ? vict_idx : adm_free_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_valid_q <= 1'b0;
      adm_gap_q   <= 2'd0;
    end else begin
      if (cand_ready) begin
        adm_valid_q <= cand_valid;
      end
      if (q_ins_valid) begin
        adm_gap_q <= INSERT_GAP;
      end else if (adm_gap_q != 2'd0) begin
        adm_gap_q <= adm_gap_q - 2'd1;
      end
    end
  end

  // a candidate that failed a check keeps that reason while its record waits for room, and
  // only one that passed follows the ring events until it enters the queue
  always @(posedge clk) begin
    if (cand_ready) begin
      adm_beam_q     <= cand_beam;
      adm_seq_q      <= cand_seq;
      adm_dm_q       <= cand_dm;
      adm_wcode_q    <= cand_wcode;
      adm_tag_q      <= cand_tag;
      adm_snr_q      <= cand_snr;
      adm_bank_q     <= cand_bank;
      adm_active_q   <= cand_active;
      adm_gen_q      <= cand_gen;
      adm_first_q    <= cand_first;
      adm_last_q     <= cand_last;
      adm_reason_q   <= cand_reason;
      adm_gen_fail_q <= cand_gen_fail;
      adm_expired_q  <= cand_expired;
      adm_future_q   <= cand_future;
      adm_ready_q    <= cand_ready_now;
      adm_failed_q   <= (cand_reason != HVF_DROP_NONE) | cand_gen_fail | cand_expired | cand_future;
    end else if (!adm_failed_q) begin
      adm_gen_fail_q <= adm_gen_fail_q | adm_hit_gen_bad;
      adm_expired_q  <= adm_expired_q | adm_hit_expired;
      adm_ready_q    <= adm_ready_q | adm_hit_ready;
    end
  end

  // drop path: pick a doomed entry, read it, retire it into the record buffer
  reg drp_valid_s2;
  reg [HVF_QUEUE_W-1:0] drp_slot_s2;

  // the drop read port serves the victim only when no entry is claimed
  wire [HVF_REASON_W-1:0] drp_reason_s2 =
      q_gen_bad[q_rd_drop_slot] ? HVF_DROP_GENERATION :
      q_expired[q_rd_drop_slot] ? HVF_DROP_EXPIRED :
      q_timed_out[q_rd_drop_slot] ? HVF_DROP_TIMEOUT : HVF_DROP_EVICTED;
  assign q_rd_drop_slot = drp_valid_s2 ? drp_slot_s2 : vict_idx;

  // record of a refused candidate, or of the evicted entry
  wire [HVF_JOB_W-1:0] adm_cand_record;
  wire [HVF_JOB_W-1:0] adm_vict_record;
  wire [HVF_REASON_W-1:0] adm_cand_reason = adm_drop ? adm_reason : HVF_DROP_QUEUE_FULL;

  hvf_cand_pack u_cand_pack (
      .cfg_bank_param(cfg_bank_param),
      .cfg_bank_win  (cfg_bank_win),
      .pack_beam     (adm_beam_q),
      .pack_seq      (adm_seq_q),
      .pack_dm       (adm_dm_q),
      .pack_wcode    (adm_wcode_q),
      .pack_tag      (adm_tag_q),
      .pack_snr      (adm_snr_q),
      .pack_bank     (adm_bank_q),
      .pack_active   (adm_active_q),
      .pack_gen      (adm_gen_q),
      .pack_first    (adm_first_q),
      .pack_last     (adm_last_q),
      .pack_drop     (adm_cand_reason),
      .pack_job      (adm_cand_record)
  );

  hvf_cand_pack u_vict_pack (
      .cfg_bank_param(cfg_bank_param),
      .cfg_bank_win  (cfg_bank_win),
      .pack_beam     ({1'b0, q_rd_drop_beam}),
      .pack_seq      (q_rd_drop_payload[SEQ_LSB+:HVF_SEQ_W]),
      .pack_dm       (q_rd_drop_payload[DM_LSB+:HVF_DM_W]),
      .pack_wcode    (q_rd_drop_payload[WCODE_LSB+:HVF_WCODE_W]),
      .pack_tag      (q_rd_drop_payload[TAG_LSB+:HVF_TAG_W]),
      .pack_snr      (q_rd_drop_snr),
      .pack_bank     (q_rd_drop_payload[BANK_LSB]),
      .pack_active   (1'b1),
      .pack_gen      (q_rd_drop_gen),
      .pack_first    (q_rd_drop_first),
      .pack_last     (q_rd_drop_last),
      .pack_drop     (drp_reason_s2),
      .pack_job      (adm_vict_record)
  );

  reg drp_valid_s3;
  reg [HVF_QUEUE_W-1:0] drp_slot_s3;
  reg [HVF_JOB_W-1:0] drp_record_s3;
  wire [HVF_QUEUE-1:0] drp_candidates = q_valid & ~q_claim & q_doomed;
  reg [HVF_QUEUE_W-1:0] drp_pick;
  always @(*) begin
    drp_pick = {HVF_QUEUE_W{1'b0}};
    for (slot = HVF_QUEUE - 1; slot >= 0; slot = slot - 1) begin
      if (drp_candidates[slot]) begin
        drp_pick = slot[HVF_QUEUE_W-1:0];
      end
    end
  end


  wire disp_free_req;
  wire [HVF_QUEUE_W-1:0] disp_free_slot;
  wire disp_free_grant = disp_free_req & ~q_ins_valid;
  wire drp_go_s3 = drp_valid_s3 & ~drop_full & ~adm_push & ~q_ins_valid & ~disp_free_req;
  wire drp_load_s3 = ~drp_valid_s3 | drp_go_s3;
  wire drp_load_s2 = ~drp_valid_s2 | drp_load_s3;
  wire drp_pick_valid = |drp_candidates;

  assign q_claim_drop_valid = drp_pick_valid & drp_load_s2;
  assign q_claim_drop_slot  = drp_pick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drp_valid_s2 <= 1'b0;
      drp_valid_s3 <= 1'b0;
    end else begin
      if (drp_load_s2) begin
        drp_valid_s2 <= drp_pick_valid;
      end
      if (drp_load_s3) begin
        drp_valid_s3 <= drp_valid_s2;
      end
    end
  end

  always @(posedge clk) begin
    if (drp_load_s2) begin
      drp_slot_s2 <= drp_pick;
    end
    if (drp_load_s3) begin
      drp_slot_s3   <= drp_slot_s2;
      drp_record_s3 <= adm_vict_record;
    end
  end

  // one structural queue change per cycle: admission, then dispatch, then drops
  assign q_free_valid = disp_free_grant | drp_go_s3;
  assign q_free_slot  = disp_free_grant ? disp_free_slot : drp_slot_s3;

  hvf_cand_queue #(
      .PAYLOAD_W(PAYLOAD_W)
  ) u_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_age_tick    (cfg_age_tick),
      .cfg_timeout     (cfg_timeout),
      .cfg_margin      (cfg_margin),
      .rv_started      (rv_started),
      .rv_oldest       (rv_oldest),
      .rv_gen_start    (rv_gen_start),
      .rv_gen          (rv_gen),
      .ev_valid        (ev_valid_s1),
      .ev_beam         (ev_beam_s1),
      .ev_started      (ev_started_s1),
      .ev_gen          (ev_gen_s1),
      .ev_gen_start    (ev_gen_start_s1),
      .ev_committed    (ev_committed_s1),
      .ev_oldest_margin(ev_oldest_margin_s1),
      .ins_valid       (q_ins_valid),
      .ins_slot        (q_ins_slot),
      .ins_beam        (adm_beam_q[HVF_BEAM_W-1:0]),
      .ins_gen         (adm_gen_q),
      .ins_first       (adm_first_q),
      .ins_last        (adm_last_q),
      .ins_snr         (adm_snr_q),
      .ins_payload     ({adm_bank_q, adm_tag_q, adm_wcode_q, adm_dm_q, adm_seq_q}),
      .ins_ready       (adm_ready_q | adm_hit_ready),
      .ins_gen_bad     (adm_hit_gen_bad),
      .ins_expired     (adm_hit_expired),
      .free_valid      (q_free_valid),
      .free_slot       (q_free_slot),
      .claim_disp_valid(q_claim_disp_valid),
      .claim_disp_slot (q_claim_disp_slot),
      .claim_drop_valid(q_claim_drop_valid),
      .claim_drop_slot (q_claim_drop_slot),
      .unclaim_valid   (q_unclaim_valid),
      .unclaim_slot    (q_unclaim_slot),
      .unclaim_gen_bad (q_unclaim_gen_bad),
      .unclaim_expired (q_unclaim_expired),
      .q_valid         (q_valid),
      .q_claim         (q_claim),
      .q_ready         (q_ready),
      .q_gen_bad       (q_gen_bad),
      .q_expired       (q_expired),
      .q_timed_out     (q_timed_out),
      .q_tag           (q_tag),
      .q_prio          (q_prio),
      .q_rank          (q_rank),
      .q_count         (q_count),
      .rd_disp_slot    (q_rd_disp_slot),
      .rd_disp_beam    (q_rd_disp_beam),
      .rd_disp_gen     (q_rd_disp_gen),
      .rd_disp_first   (q_rd_disp_first),
      .rd_disp_last    (q_rd_disp_last),
      .rd_disp_snr     (q_rd_disp_snr),
      .rd_disp_payload (q_rd_disp_payload),
      .rd_drop_slot    (q_rd_drop_slot),
      .rd_drop_beam    (q_rd_drop_beam),
      .rd_drop_gen     (q_rd_drop_gen),
      .rd_drop_first   (q_rd_drop_first),
      .rd_drop_last    (q_rd_drop_last),
      .rd_drop_snr     (q_rd_drop_snr),
      .rd_drop_payload (q_rd_drop_payload)
  );

  // tree keys: priority, then age order (a low rank is old)
  wire [HVF_QUEUE*KEY_W-1:0] tree_disp_key;
  wire [HVF_QUEUE*KEY_W-1:0] tree_vict_key;
  genvar entry;
  generate
    for (entry = 0; entry < HVF_QUEUE; entry = entry + 1) begin : g_key
      wire [ HVF_PRIO_W-1:0] key_prio = q_prio[entry*HVF_PRIO_W+:HVF_PRIO_W];
      wire [HVF_QUEUE_W-1:0] key_rank = q_rank[entry*HVF_QUEUE_W+:HVF_QUEUE_W];
      assign tree_disp_key[entry*KEY_W+:KEY_W] = {key_prio, ~key_rank};
      assign tree_vict_key[entry*KEY_W+:KEY_W] = {~key_prio, key_rank};
    end
  endgenerate

  wire disp_best_valid;
  wire [HVF_QUEUE_W-1:0] disp_best_idx;
  wire disp_best_tag;

  hvf_cand_tree u_disp_tree (
      .clk       (clk),
      .rst_n     (rst_n),
      .leaf_valid(q_valid & ~q_claim & q_ready & ~q_doomed),
      .leaf_key  (tree_disp_key),
      .leaf_tag  (q_tag),
      .best_valid(disp_best_valid),
      .best_idx  (disp_best_idx),
      .best_tag  (disp_best_tag)
  );

  hvf_cand_tree u_vict_tree (
      .clk       (clk),
      .rst_n     (rst_n),
      .leaf_valid(q_valid & ~q_claim & ~q_doomed),
      .leaf_key  (tree_vict_key),
      .leaf_tag  (q_tag),
      .best_valid(vict_valid),
      .best_idx  (vict_idx),
      .best_tag  (vict_tag)
  );

  // dispatch
  hvf_cand_dispatch #(
      .PAYLOAD_W(PAYLOAD_W)
  ) u_dispatch (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_margin     (cfg_margin),
      .cfg_bank_param (cfg_bank_param),
      .cfg_bank_win   (cfg_bank_win),
      .cfg_intake_hold(cfg_intake_hold),
      .cfg_gen_bump   (cfg_gen_bump),
      .rv_started     (rv_started),
      .rv_oldest      (rv_oldest),
      .rv_gen_start   (rv_gen_start),
      .rv_gen         (rv_gen),
      .bc_valid       (ing_bc_valid),
      .bc_beam        (ing_bc_beam),
      .bc_gen         (ing_bc_gen),
      .best_valid     (disp_best_valid),
      .best_idx       (disp_best_idx),
      .best_tag       (disp_best_tag),
      .q_valid        (q_valid),
      .q_claim        (q_claim),
      .q_tag          (q_tag),
      .q_ready        (q_ready),
      .q_gen_bad      (q_gen_bad),
      .q_expired      (q_expired),
      .q_timed_out    (q_timed_out),
      .rd_slot        (q_rd_disp_slot),
      .rd_beam        (q_rd_disp_beam),
      .rd_gen         (q_rd_disp_gen),
      .rd_first       (q_rd_disp_first),
      .rd_last        (q_rd_disp_last),
      .rd_snr         (q_rd_disp_snr),
      .rd_payload     (q_rd_disp_payload),
      .claim_valid    (q_claim_disp_valid),
      .claim_slot     (q_claim_disp_slot),
      .unclaim_valid  (q_unclaim_valid),
      .unclaim_slot   (q_unclaim_slot),
      .unclaim_gen_bad(q_unclaim_gen_bad),
      .unclaim_expired(q_unclaim_expired),
      .free_req       (disp_free_req),
      .free_slot      (disp_free_slot),
      .free_grant     (disp_free_grant),
      .cnd_job_valid  (cnd_job_valid),
      .cnd_job_ready  (cnd_job_ready),
      .cnd_job        (cnd_job),
      .cnd_job_stale  (cnd_job_stale)
  );

  // drop record buffer
  wire drop_push = adm_push | drp_go_s3;
  wire [HVF_JOB_W-1:0] drop_push_data = adm_evict ? adm_vict_record :
      adm_push ? adm_cand_record : drp_record_s3;
  wire drop_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // occupancy is only looked at by the checker
  wire drop_almost_full;
  wire [$clog2(DROP_DEPTH+1)-1:0] drop_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hvf_fifo #(
      .WIDTH(HVF_JOB_W),
      .DEPTH(DROP_DEPTH)
  ) u_drop_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (drop_push),
      .push_data  (drop_push_data),
      .pop        (cnd_drop_valid & cnd_drop_ready),
      .pop_data   (cnd_drop_job),
      .full       (drop_full),
      .empty      (drop_empty),
      .almost_full(drop_almost_full),
      .count      (drop_count)
  );

  assign cnd_drop_valid = ~drop_empty;

  // counter events
  reg [HVF_EVT_W-1:0] cnd_evt_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnd_evt_q <= {HVF_EVT_W{1'b0}};
    end else begin
      cnd_evt_q                     <= {HVF_EVT_W{1'b0}};
      cnd_evt_q[HVF_EVT_CAND_IN]    <= cand_fire;
      cnd_evt_q[HVF_EVT_CAND_ADMIT] <= q_ins_valid;
      cnd_evt_q[HVF_EVT_DISPATCH]   <= cnd_job_valid & cnd_job_ready;
    end
  end

  assign cnd_evt = cnd_evt_q;

endmodule
