module hvf_cand_queue #(
    parameter integer PAYLOAD_W = 69
) (
    clk,
    rst_n,
    cfg_age_tick,
    cfg_timeout,
    cfg_margin,
    rv_started,
    rv_oldest,
    rv_gen_start,
    rv_gen,
    ev_valid,
    ev_beam,
    ev_started,
    ev_gen,
    ev_gen_start,
    ev_committed,
    ev_oldest_margin,
    ins_valid,
    ins_slot,
    ins_beam,
    ins_gen,
    ins_first,
    ins_last,
    ins_snr,
    ins_payload,
    ins_ready,
    ins_gen_bad,
    ins_expired,
    free_valid,
    free_slot,
    claim_disp_valid,
    claim_disp_slot,
    claim_drop_valid,
    claim_drop_slot,
    unclaim_valid,
    unclaim_slot,
    unclaim_gen_bad,
    unclaim_expired,
    q_valid,
    q_claim,
    q_ready,
    q_gen_bad,
    q_expired,
    q_timed_out,
    q_tag,
    q_prio,
    q_rank,
    q_count,
    rd_disp_slot,
    rd_disp_beam,
    rd_disp_gen,
    rd_disp_first,
    rd_disp_last,
    rd_disp_snr,
    rd_disp_payload,
    rd_drop_slot,
    rd_drop_beam,
    rd_drop_gen,
    rd_drop_first,
    rd_drop_last,
    rd_drop_snr,
    rd_drop_payload
);

  `include "hvf_params.vh"

  localparam integer STAMP_W = HVF_SEQ_W + 1;
  localparam integer COUNT_W = HVF_QUEUE_W + 1;

  input wire clk;
  input wire rst_n;
  input wire [31:0] cfg_age_tick;
  input wire [31:0] cfg_timeout;
  input wire [15:0] cfg_margin;

  // ring view, for the periodic re-check
  input wire [HVF_BEAMS-1:0] rv_started;
  input wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_oldest;
  input wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_gen_start;
  input wire [HVF_BEAMS*HVF_GEN_W-1:0] rv_gen;

  // registered ring event
  input wire ev_valid;
  input wire [HVF_BEAM_W-1:0] ev_beam;
  input wire ev_started;
  input wire [HVF_GEN_W-1:0] ev_gen;
  input wire [HVF_SEQ_W-1:0] ev_gen_start;
  input wire [HVF_SEQ_W-1:0] ev_committed;
  input wire [HVF_SEQ_W-1:0] ev_oldest_margin;

  // insert, replacing the entry in the slot when it is valid
  input wire ins_valid;
  input wire [HVF_QUEUE_W-1:0] ins_slot;
  input wire [HVF_BEAM_W-1:0] ins_beam;
  input wire [HVF_GEN_W-1:0] ins_gen;
  input wire [HVF_SEQ_W-1:0] ins_first;
  input wire [HVF_SEQ_W-1:0] ins_last;
  input wire [HVF_SNR_W-1:0] ins_snr;
  input wire [PAYLOAD_W-1:0] ins_payload;
  input wire ins_ready;
  input wire ins_gen_bad;
  input wire ins_expired;

  // remove
  input wire free_valid;
  input wire [HVF_QUEUE_W-1:0] free_slot;

  // claims by dispatch and by the drop path
  input wire claim_disp_valid;
  input wire [HVF_QUEUE_W-1:0] claim_disp_slot;
  input wire claim_drop_valid;
  input wire [HVF_QUEUE_W-1:0] claim_drop_slot;
  input wire unclaim_valid;
  input wire [HVF_QUEUE_W-1:0] unclaim_slot;
  input wire unclaim_gen_bad;
  input wire unclaim_expired;

  // entry state, entry e in slice e
  output wire [HVF_QUEUE-1:0] q_valid;
  output wire [HVF_QUEUE-1:0] q_claim;
  output wire [HVF_QUEUE-1:0] q_ready;
  output wire [HVF_QUEUE-1:0] q_gen_bad;
  output wire [HVF_QUEUE-1:0] q_expired;
  output wire [HVF_QUEUE-1:0] q_timed_out;
  output wire [HVF_QUEUE-1:0] q_tag;
  output wire [HVF_QUEUE*HVF_PRIO_W-1:0] q_prio;
  output wire [HVF_QUEUE*HVF_QUEUE_W-1:0] q_rank;
  output wire [COUNT_W-1:0] q_count;

  // read ports
  input wire [HVF_QUEUE_W-1:0] rd_disp_slot;
  output wire [HVF_BEAM_W-1:0] rd_disp_beam;
  output wire [HVF_GEN_W-1:0] rd_disp_gen;
  output wire [HVF_SEQ_W-1:0] rd_disp_first;
  output wire [HVF_SEQ_W-1:0] rd_disp_last;
  output wire [HVF_SNR_W-1:0] rd_disp_snr;
  output wire [PAYLOAD_W-1:0] rd_disp_payload;
  input wire [HVF_QUEUE_W-1:0] rd_drop_slot;
  output wire [HVF_BEAM_W-1:0] rd_drop_beam;
  output wire [HVF_GEN_W-1:0] rd_drop_gen;
  output wire [HVF_SEQ_W-1:0] rd_drop_first;
  output wire [HVF_SEQ_W-1:0] rd_drop_last;
  output wire [HVF_SNR_W-1:0] rd_drop_snr;
  output wire [PAYLOAD_W-1:0] rd_drop_payload;

  localparam [HVF_PRIO_W-1:0] PRIO_MAX = {HVF_PRIO_W{1'b1}};
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  // entry fields, entry e in slice e
  wire [HVF_QUEUE*HVF_BEAM_W-1:0] q_beam_flat;
  wire [HVF_QUEUE*HVF_GEN_W-1:0] q_gen_flat;
  wire [HVF_QUEUE*HVF_SEQ_W-1:0] q_first_flat;
  wire [HVF_QUEUE*HVF_SEQ_W-1:0] q_last_flat;
  wire [HVF_QUEUE*HVF_SNR_W-1:0] q_snr_flat;
  wire [HVF_QUEUE*PAYLOAD_W-1:0] q_payload_flat;
  wire [HVF_QUEUE*STAMP_W-1:0] q_stamp_flat;

  reg [COUNT_W-1:0] q_count_q;
  reg [STAMP_W-1:0] q_now_q;
  reg [31:0] q_tick_count_q;
  reg q_tick_q;

  // age tick, a down counter reloaded from AGE_TICK
  wire q_tick_off = (cfg_age_tick == 32'd0);
  wire q_tick_zero = (q_tick_count_q == 32'd0);
  wire q_tick_reload = q_tick_zero | (q_tick_count_q >= cfg_age_tick);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_tick_count_q <= 32'd0;
      q_tick_q       <= 1'b0;
      q_now_q        <= {STAMP_W{1'b0}};
    end else begin
      q_now_q  <= q_now_q + {{(STAMP_W - 1) {1'b0}}, 1'b1};
      q_tick_q <= ~q_tick_off & q_tick_zero;
      if (q_tick_off) begin
        q_tick_count_q <= 32'd0;
      end else if (q_tick_reload) begin
        q_tick_count_q <= cfg_age_tick - 32'd1;
      end else begin
        q_tick_count_q <= q_tick_count_q - 32'd1;
      end
    end
  end

  // removal and ranks
  wire q_rem_valid = free_valid | (ins_valid & q_valid[ins_slot]);
  wire [HVF_QUEUE_W-1:0] q_rem_slot = free_valid ? free_slot : ins_slot;
  wire [HVF_QUEUE_W-1:0] q_rem_rank = q_rank[q_rem_slot*HVF_QUEUE_W+:HVF_QUEUE_W];
  wire [COUNT_W-1:0] q_count_kept = q_count_q - (q_rem_valid ? COUNT_ONE : {COUNT_W{1'b0}});
  wire [HVF_QUEUE_W-1:0] q_new_rank = q_count_kept[HVF_QUEUE_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_count_q <= {COUNT_W{1'b0}};
    end else begin
      q_count_q <= q_count_kept + (ins_valid ? COUNT_ONE : {COUNT_W{1'b0}});
    end
  end

  // scan, one entry per cycle: time limit, and generation and expiry against the ring view,
  // which also catches a change of MARGIN that no ring event announces
  reg [HVF_QUEUE_W-1:0] q_scan_ptr_q;
  reg q_scan_live_s1;
  reg [HVF_QUEUE_W-1:0] q_scan_slot_s1;
  reg q_scan_tag_s1;
  reg [STAMP_W-1:0] q_scan_stamp_s1;
  reg [HVF_BEAM_W-1:0] q_scan_beam_s1;
  reg [HVF_GEN_W-1:0] q_scan_gen_s1;
  reg [HVF_SEQ_W-1:0] q_scan_first_s1;
  reg q_scan_live_s2;
  reg [HVF_QUEUE_W-1:0] q_scan_slot_s2;
  reg q_scan_tag_s2;
  reg [STAMP_W-1:0] q_scan_waited_s2;
  reg [HVF_GEN_W-1:0] q_scan_gen_s2;
  reg [HVF_SEQ_W-1:0] q_scan_first_s2;
  reg q_scan_started_s2;
  reg [HVF_GEN_W-1:0] q_scan_ring_gen_s2;
  reg [HVF_SEQ_W-1:0] q_scan_gen_start_s2;
  reg [HVF_SEQ_W-1:0] q_scan_oldest_margin_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_scan_ptr_q   <= {HVF_QUEUE_W{1'b0}};
      q_scan_live_s1 <= 1'b0;
      q_scan_live_s2 <= 1'b0;
    end else begin
      q_scan_ptr_q   <= q_scan_ptr_q + {{(HVF_QUEUE_W - 1) {1'b0}}, 1'b1};
      q_scan_live_s1 <= q_valid[q_scan_ptr_q];
      q_scan_live_s2 <= q_scan_live_s1;
    end
  end

  always @(posedge clk) begin
    q_scan_slot_s1 <= q_scan_ptr_q;
    q_scan_tag_s1 <= q_tag[q_scan_ptr_q];
    q_scan_stamp_s1 <= q_stamp_flat[q_scan_ptr_q*STAMP_W+:STAMP_W];
    q_scan_beam_s1 <= q_beam_flat[q_scan_ptr_q*HVF_BEAM_W+:HVF_BEAM_W];
    q_scan_gen_s1 <= q_gen_flat[q_scan_ptr_q*HVF_GEN_W+:HVF_GEN_W];
    q_scan_first_s1 <= q_first_flat[q_scan_ptr_q*HVF_SEQ_W+:HVF_SEQ_W];
    q_scan_slot_s2 <= q_scan_slot_s1;
    q_scan_tag_s2 <= q_scan_tag_s1;
    q_scan_waited_s2 <= q_now_q - q_scan_stamp_s1;
    q_scan_gen_s2 <= q_scan_gen_s1;
    q_scan_first_s2 <= q_scan_first_s1;
    q_scan_started_s2 <= rv_started[q_scan_beam_s1];
    q_scan_ring_gen_s2 <= rv_gen[q_scan_beam_s1*HVF_GEN_W+:HVF_GEN_W];
    q_scan_gen_start_s2 <= rv_gen_start[q_scan_beam_s1*HVF_SEQ_W+:HVF_SEQ_W];
    q_scan_oldest_margin_s2 <= rv_oldest[q_scan_beam_s1*HVF_SEQ_W+:HVF_SEQ_W] +
        {{(HVF_SEQ_W - 16) {1'b0}}, cfg_margin};
  end

  wire [HVF_SEQ_W-1:0] q_scan_first_gen = q_scan_first_s2 - q_scan_gen_start_s2;
  wire [HVF_SEQ_W-1:0] q_scan_first_oldest = q_scan_first_s2 - q_scan_oldest_margin_s2;
  wire q_scan_late = q_scan_live_s2 & (q_scan_waited_s2 >= {1'b0, cfg_timeout});
  wire q_scan_stale = q_scan_live_s2 & (~q_scan_started_s2 | (q_scan_ring_gen_s2 != q_scan_gen_s2) |
      q_scan_first_gen[HVF_SEQ_W-1]);
  wire q_scan_old = q_scan_live_s2 & q_scan_first_oldest[HVF_SEQ_W-1];

  // entries
  genvar entry;
  generate
    for (entry = 0; entry < HVF_QUEUE; entry = entry + 1) begin : g_entry
      localparam [HVF_QUEUE_W-1:0] ENTRY_ID = entry;

      reg entry_valid_q;
      reg entry_claim_q;
      reg entry_ready_q;
      reg entry_gen_bad_q;
      reg entry_expired_q;
      reg entry_timed_out_q;
      reg entry_tag_q;
      reg [HVF_PRIO_W-1:0] entry_prio_q;
      reg [HVF_QUEUE_W-1:0] entry_rank_q;
      reg [HVF_BEAM_W-1:0] entry_beam_q;
      reg [HVF_GEN_W-1:0] entry_gen_q;
      reg [HVF_SEQ_W-1:0] entry_first_q;
      reg [HVF_SEQ_W-1:0] entry_last_q;
      reg [HVF_SNR_W-1:0] entry_snr_q;
      reg [PAYLOAD_W-1:0] entry_payload_q;
      reg [STAMP_W-1:0] entry_stamp_q;

      wire entry_hit_gen_bad;
      wire entry_hit_expired;
      wire entry_hit_ready;

      wire entry_insert = ins_valid & (ins_slot == ENTRY_ID);
      wire entry_free = free_valid & (free_slot == ENTRY_ID);
      wire entry_unclaim = unclaim_valid & (unclaim_slot == ENTRY_ID);
      wire entry_claim = (claim_disp_valid & (claim_disp_slot == ENTRY_ID)) |
          (claim_drop_valid & (claim_drop_slot == ENTRY_ID));
      wire entry_scanned = (q_scan_slot_s2 == ENTRY_ID) & (q_scan_tag_s2 == entry_tag_q);
      wire entry_late = entry_scanned & q_scan_late;
      wire entry_shift = q_rem_valid & (entry_rank_q > q_rem_rank);

      hvf_cand_hit u_hit (
          .ev_valid        (ev_valid),
          .ev_beam         (ev_beam),
          .ev_started      (ev_started),
          .ev_gen          (ev_gen),
          .ev_gen_start    (ev_gen_start),
          .ev_committed    (ev_committed),
          .ev_oldest_margin(ev_oldest_margin),
          .hit_beam        (entry_beam_q),
          .hit_gen         (entry_gen_q),
          .hit_first       (entry_first_q),
          .hit_last        (entry_last_q),
          .hit_gen_bad     (entry_hit_gen_bad),
          .hit_expired     (entry_hit_expired),
          .hit_ready       (entry_hit_ready)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          entry_valid_q     <= 1'b0;
          entry_claim_q     <= 1'b0;
          entry_ready_q     <= 1'b0;
          entry_gen_bad_q   <= 1'b0;
          entry_expired_q   <= 1'b0;
          entry_timed_out_q <= 1'b0;
          entry_tag_q       <= 1'b0;
          entry_prio_q      <= {HVF_PRIO_W{1'b0}};
          entry_rank_q      <= {HVF_QUEUE_W{1'b0}};
        end else if (entry_insert) begin
          entry_valid_q     <= 1'b1;
          entry_claim_q     <= 1'b0;
          entry_ready_q     <= ins_ready;
          entry_gen_bad_q   <= ins_gen_bad;
          entry_expired_q   <= ins_expired;
          entry_timed_out_q <= 1'b0;
          entry_tag_q       <= ~entry_tag_q;
          entry_prio_q      <= ins_snr;
          entry_rank_q      <= q_new_rank;
        end else if (entry_free) begin
          entry_valid_q <= 1'b0;
          entry_claim_q <= 1'b0;
        end else if (entry_valid_q) begin
          entry_claim_q <= (entry_claim_q | entry_claim) & ~entry_unclaim;
          entry_ready_q <= entry_ready_q | entry_hit_ready;
          entry_gen_bad_q <= entry_gen_bad_q | entry_hit_gen_bad | (entry_scanned & q_scan_stale) |
              (entry_unclaim & unclaim_gen_bad);
          entry_expired_q <= entry_expired_q | entry_hit_expired | (entry_scanned & q_scan_old) |
              (entry_unclaim & unclaim_expired);
          entry_timed_out_q <= entry_timed_out_q | entry_late;
          if (q_tick_q && (entry_prio_q != PRIO_MAX)) begin
            entry_prio_q <= entry_prio_q + {{(HVF_PRIO_W - 1) {1'b0}}, 1'b1};
          end
          if (entry_shift) begin
            entry_rank_q <= entry_rank_q - {{(HVF_QUEUE_W - 1) {1'b0}}, 1'b1};
          end
        end
      end

      always @(posedge clk) begin
        if (entry_insert) begin
          entry_beam_q    <= ins_beam;
          entry_gen_q     <= ins_gen;
          entry_first_q   <= ins_first;
          entry_last_q    <= ins_last;
          entry_snr_q     <= ins_snr;
          entry_payload_q <= ins_payload;
          entry_stamp_q   <= q_now_q;
        end
      end

      assign q_valid[entry]                             = entry_valid_q;
      assign q_claim[entry]                             = entry_claim_q;
      assign q_ready[entry]                             = entry_ready_q;
      assign q_gen_bad[entry]                           = entry_gen_bad_q;
      assign q_expired[entry]                           = entry_expired_q;
      assign q_timed_out[entry]                         = entry_timed_out_q;
      assign q_tag[entry]                               = entry_tag_q;
      assign q_prio[entry*HVF_PRIO_W+:HVF_PRIO_W]       = entry_prio_q;
      assign q_rank[entry*HVF_QUEUE_W+:HVF_QUEUE_W]     = entry_rank_q;
      assign q_beam_flat[entry*HVF_BEAM_W+:HVF_BEAM_W]  = entry_beam_q;
      assign q_gen_flat[entry*HVF_GEN_W+:HVF_GEN_W]     = entry_gen_q;
      assign q_first_flat[entry*HVF_SEQ_W+:HVF_SEQ_W]   = entry_first_q;
      assign q_last_flat[entry*HVF_SEQ_W+:HVF_SEQ_W]    = entry_last_q;
      assign q_snr_flat[entry*HVF_SNR_W+:HVF_SNR_W]     = entry_snr_q;
      assign q_payload_flat[entry*PAYLOAD_W+:PAYLOAD_W] = entry_payload_q;
      assign q_stamp_flat[entry*STAMP_W+:STAMP_W]       = entry_stamp_q;
    end
  endgenerate

  assign q_count         = q_count_q;

  assign rd_disp_beam    = q_beam_flat[rd_disp_slot*HVF_BEAM_W+:HVF_BEAM_W];
  assign rd_disp_gen     = q_gen_flat[rd_disp_slot*HVF_GEN_W+:HVF_GEN_W];
  assign rd_disp_first   = q_first_flat[rd_disp_slot*HVF_SEQ_W+:HVF_SEQ_W];
  assign rd_disp_last    = q_last_flat[rd_disp_slot*HVF_SEQ_W+:HVF_SEQ_W];
  assign rd_disp_snr     = q_snr_flat[rd_disp_slot*HVF_SNR_W+:HVF_SNR_W];
  assign rd_disp_payload = q_payload_flat[rd_disp_slot*PAYLOAD_W+:PAYLOAD_W];

  assign rd_drop_beam    = q_beam_flat[rd_drop_slot*HVF_BEAM_W+:HVF_BEAM_W];
  assign rd_drop_gen     = q_gen_flat[rd_drop_slot*HVF_GEN_W+:HVF_GEN_W];
  assign rd_drop_first   = q_first_flat[rd_drop_slot*HVF_SEQ_W+:HVF_SEQ_W];
  assign rd_drop_last    = q_last_flat[rd_drop_slot*HVF_SEQ_W+:HVF_SEQ_W];
  assign rd_drop_snr     = q_snr_flat[rd_drop_slot*HVF_SNR_W+:HVF_SNR_W];
  assign rd_drop_payload = q_payload_flat[rd_drop_slot*PAYLOAD_W+:PAYLOAD_W];

endmodule
