module hvf_formal_rob_top (
    clk,
    rst_n,
    watch_pick,
    fch_al_valid,
    fch_al_kind,
    fch_al_slot,
    fch_al_sb,
    fch_al_job_last,
    fch_al_sb_first,
    fch_al_sb_last,
    fch_al_row,
    fch_al_group,
    fch_al_len,
    fch_al_last_row,
    fch_al_chgroup,
    fch_al_flags,
    fch_al_drop,
    fch_al_id,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rvalid,
    fch_jt_beam,
    fch_jt_seq,
    fch_jt_gen,
    fch_jt_b32,
    fch_jt_sb_tail,
    dly_slot_stale,
    rv_pair_started,
    rv_pair_issued,
    rv_pair_oldest,
    rv_pair_gen,
    fch_geo_depth,
    msk_credit_valid,
    msk_credit_words
);

  `include "hvf_params.vh"
  `include "hvf_defs.vh"

  localparam integer B32_W = 6;
  localparam integer LEN_W = 4;
  localparam integer PAIR = 2;

  input wire clk;
  input wire rst_n;
  input wire watch_pick;
  input wire fch_al_valid;
  input wire [1:0] fch_al_kind;
  input wire fch_al_slot;
  input wire [HVF_SB_W-1:0] fch_al_sb;
  input wire fch_al_job_last;
  input wire fch_al_sb_first;
  input wire fch_al_sb_last;
  input wire [HVF_ROWOFF_W-1:0] fch_al_row;
  input wire [HVF_SBGRP_W-1:0] fch_al_group;
  input wire [LEN_W-1:0] fch_al_len;
  input wire [HVF_ROWOFF_W-1:0] fch_al_last_row;
  input wire [HVF_GROUP_W-1:0] fch_al_chgroup;
  input wire [HVF_FLAGS_W-1:0] fch_al_flags;
  input wire fch_al_drop;
  input wire [HVF_AXI_IDW-1:0] fch_al_id;
  input wire [HVF_AXI_IDW-1:0] m_axi_rid;
  input wire [HVF_AXI_DW-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rvalid;
  input wire [HVF_SLOTS*HVF_BEAM_W-1:0] fch_jt_beam;
  input wire [HVF_SLOTS*HVF_SEQ_W-1:0] fch_jt_seq;
  input wire [HVF_SLOTS*HVF_GEN_W-1:0] fch_jt_gen;
  input wire [HVF_SLOTS*B32_W-1:0] fch_jt_b32;
  input wire [HVF_SLOTS*HVF_SB_MAX*HVF_WIN_W-1:0] fch_jt_sb_tail;
  input wire [HVF_SLOTS-1:0] dly_slot_stale;
  input wire [PAIR-1:0] rv_pair_started;
  input wire [PAIR*HVF_SEQ_W-1:0] rv_pair_issued;
  input wire [PAIR*HVF_SEQ_W-1:0] rv_pair_oldest;
  input wire [PAIR*HVF_GEN_W-1:0] rv_pair_gen;
  input wire [HVF_DEPTH_W-1:0] fch_geo_depth;
  input wire msk_credit_valid;
  input wire [HVF_POOLCNT_W-1:0] msk_credit_words;

  // even and odd beams each share one free set of pointers
  wire [HVF_BEAMS-1:0] rv_started = {(HVF_BEAMS / PAIR) {rv_pair_started}};
  wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_issued = {(HVF_BEAMS / PAIR) {rv_pair_issued}};
  wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_oldest = {(HVF_BEAMS / PAIR) {rv_pair_oldest}};
  wire [HVF_BEAMS*HVF_GEN_W-1:0] rv_gen = {(HVF_BEAMS / PAIR) {rv_pair_gen}};

  wire fch_rob_room;
  wire fch_bt_valid;
  wire fch_bt_slot;
  wire [HVF_SB_W-1:0] fch_bt_sb;
  wire [HVF_ROWOFF_W-1:0] fch_bt_row;
  wire [HVF_SBGRP_W-1:0] fch_bt_group;
  wire [HVF_GROUP_W-1:0] fch_bt_chgroup;
  wire fch_bt_first;
  wire fch_bt_last;
  wire fch_bt_sb_end;
  wire fch_bt_token;
  wire [HVF_FLAGS_W-1:0] fch_bt_flags;
  wire [HVF_REASON_W-1:0] fch_bt_drop;
  wire fch_bt_job_end;
  wire [HVF_BEAT_W-1:0] fch_bt_data;
  wire [HVF_WIN_W-1:0] fch_bt_tail;
  wire [HVF_EVT_W-1:0] fch_evt;

  hvf_fetch_rob dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .fch_al_valid    (fch_al_valid),
      .fch_al_kind     (fch_al_kind),
      .fch_al_slot     (fch_al_slot),
      .fch_al_sb       (fch_al_sb),
      .fch_al_job_last (fch_al_job_last),
      .fch_al_sb_first (fch_al_sb_first),
      .fch_al_sb_last  (fch_al_sb_last),
      .fch_al_row      (fch_al_row),
      .fch_al_group    (fch_al_group),
      .fch_al_len      (fch_al_len),
      .fch_al_last_row (fch_al_last_row),
      .fch_al_chgroup  (fch_al_chgroup),
      .fch_al_flags    (fch_al_flags),
      .fch_al_drop     (fch_al_drop),
      .fch_al_id       (fch_al_id),
      .fch_rob_room    (fch_rob_room),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rvalid    (m_axi_rvalid),
      .fch_jt_beam     (fch_jt_beam),
      .fch_jt_seq      (fch_jt_seq),
      .fch_jt_gen      (fch_jt_gen),
      .fch_jt_b32      (fch_jt_b32),
      .fch_jt_sb_tail  (fch_jt_sb_tail),
      .dly_slot_stale  (dly_slot_stale),
      .rv_started      (rv_started),
      .rv_issued       (rv_issued),
      .rv_oldest       (rv_oldest),
      .rv_gen          (rv_gen),
      .fch_geo_depth   (fch_geo_depth),
      .msk_credit_valid(msk_credit_valid),
      .msk_credit_words(msk_credit_words),
      .fch_bt_valid    (fch_bt_valid),
      .fch_bt_slot     (fch_bt_slot),
      .fch_bt_sb       (fch_bt_sb),
      .fch_bt_row      (fch_bt_row),
      .fch_bt_group    (fch_bt_group),
      .fch_bt_chgroup  (fch_bt_chgroup),
      .fch_bt_first    (fch_bt_first),
      .fch_bt_last     (fch_bt_last),
      .fch_bt_sb_end   (fch_bt_sb_end),
      .fch_bt_token    (fch_bt_token),
      .fch_bt_flags    (fch_bt_flags),
      .fch_bt_drop     (fch_bt_drop),
      .fch_bt_job_end  (fch_bt_job_end),
      .fch_bt_data     (fch_bt_data),
      .fch_bt_tail     (fch_bt_tail),
      .fch_evt         (fch_evt)
  );

  hvf_formal_rob_chk #(
      .SB_W       (HVF_SB_W),
      .ROWOFF_W   (HVF_ROWOFF_W),
      .SBGRP_W    (HVF_SBGRP_W),
      .FLAGS_W    (HVF_FLAGS_W),
      .REASON_W   (HVF_REASON_W),
      .FLAG_GAP   (HVF_FLAG_GAP),
      .FLAG_RACE  (HVF_FLAG_RACE),
      .IDW        (HVF_AXI_IDW),
      .IDS        (HVF_RD_IDS),
      .ENTRIES    (HVF_RD_OUTSTANDING),
      .BURST_BEATS(HVF_BURST_BEATS),
      .SLOTS      (HVF_SLOTS),
      .BEAMS      (HVF_BEAMS),
      .BEAM_W     (HVF_BEAM_W),
      .SEQ_W      (HVF_SEQ_W),
      .GEN_W      (HVF_GEN_W),
      .DEPTH_W    (HVF_DEPTH_W),
      .B32_W      (B32_W),
      .LEN_W      (LEN_W)
  ) u_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .watch_pick   (watch_pick),
      .fch_al_valid (fch_al_valid),
      .fch_al_kind  (fch_al_kind),
      .fch_al_slot  (fch_al_slot),
      .fch_al_sb    (fch_al_sb),
      .fch_al_row   (fch_al_row),
      .fch_al_group (fch_al_group),
      .fch_al_len   (fch_al_len),
      .fch_al_flags (fch_al_flags),
      .fch_al_drop  (fch_al_drop),
      .fch_al_id    (fch_al_id),
      .fch_rob_room (fch_rob_room),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rvalid (m_axi_rvalid),
      .fch_jt_beam  (fch_jt_beam),
      .fch_jt_seq   (fch_jt_seq),
      .fch_jt_gen   (fch_jt_gen),
      .fch_jt_b32   (fch_jt_b32),
      .rv_started   (rv_started),
      .rv_issued    (rv_issued),
      .rv_oldest    (rv_oldest),
      .rv_gen       (rv_gen),
      .fch_geo_depth(fch_geo_depth),
      .fch_bt_valid (fch_bt_valid),
      .fch_bt_slot  (fch_bt_slot),
      .fch_bt_sb    (fch_bt_sb),
      .fch_bt_row   (fch_bt_row),
      .fch_bt_group (fch_bt_group),
      .fch_bt_token (fch_bt_token),
      .fch_bt_flags (fch_bt_flags),
      .fch_bt_drop  (fch_bt_drop)
  );

endmodule
