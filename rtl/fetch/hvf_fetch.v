module hvf_fetch (
    clk,
    rst_n,
    port_rdy,
    dly_span_valid,
    dly_span_ready,
    dly_span_slot,
    dly_span_sb,
    dly_span_first,
    dly_span_last,
    dly_span_flags,
    dly_span_sb_last,
    dly_span_job,
    dly_span_tail,
    dly_slot_stale,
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
    ing_bump_busy,
    cfg_ring_base,
    cfg_beam_stride,
    cfg_ring_depth,
    cfg_bank_param,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    msk_credit_valid,
    msk_credit_words,
    fch_bt_valid,
    fch_bt_slot,
    fch_bt_sb,
    fch_bt_row,
    fch_bt_group,
    fch_bt_chgroup,
    fch_bt_first,
    fch_bt_last,
    fch_bt_sb_end,
    fch_bt_token,
    fch_bt_flags,
    fch_bt_drop,
    fch_bt_job_end,
    fch_bt_data,
    fch_bt_tail,
    fch_evt
);

  `include "hvf_params.vh"
  `include "hvf_defs.vh"

  localparam integer FCH_BLK_W = HVF_AXI_AW - 8;
  localparam integer FCH_B32_W = 6;
  localparam integer FCH_RBLK_W = HVF_DEPTH_W - 3 + FCH_B32_W;
  localparam integer FCH_T_W = HVF_ROWOFF_W + FCH_B32_W;
  localparam integer FCH_BCNT_W = FCH_T_W - 2;
  localparam integer FCH_LEN_W = 4;

  input wire clk;
  input wire rst_n;
  // high in every cycle outside reset, from a register apart from the reset tree
  input wire port_rdy;

  // spans
  input wire dly_span_valid;
  output wire dly_span_ready;
  input wire dly_span_slot;
  input wire [HVF_SB_W-1:0] dly_span_sb;
  input wire [HVF_ROWOFF_W-1:0] dly_span_first;
  input wire [HVF_ROWOFF_W-1:0] dly_span_last;
  input wire [HVF_FLAGS_W-1:0] dly_span_flags;
  input wire dly_span_sb_last;
  input wire [HVF_JOB_W-1:0] dly_span_job;
  input wire [HVF_WIN_W-1:0] dly_span_tail;

  // jobs whose beam changed generation since dispatch
  input wire [HVF_SLOTS-1:0] dly_slot_stale;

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
  input wire ing_bump_busy;

  // configuration; base and stride are multiples of 256 bytes
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HVF_AXI_AW-1:0] cfg_ring_base;
  input wire [HVF_AXI_AW-1:0] cfg_beam_stride;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [HVF_DEPTH_W-1:0] cfg_ring_depth;
  input wire [2*HVF_BP_W-1:0] cfg_bank_param;

  // read address
  output wire [HVF_AXI_IDW-1:0] m_axi_arid;
  output wire [HVF_AXI_AW-1:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire m_axi_arvalid;
  input wire m_axi_arready;

  // read data
  input wire [HVF_AXI_IDW-1:0] m_axi_rid;
  input wire [HVF_AXI_DW-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  // bursts end on the beat count of their own length; the checker holds rlast to it
  /* verilator lint_off UNUSEDSIGNAL */
  input wire m_axi_rlast;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  // mask credits
  input wire msk_credit_valid;
  input wire [HVF_POOLCNT_W-1:0] msk_credit_words;

  // beats
  output wire fch_bt_valid;
  output wire fch_bt_slot;
  output wire [HVF_SB_W-1:0] fch_bt_sb;
  output wire [HVF_ROWOFF_W-1:0] fch_bt_row;
  output wire [HVF_SBGRP_W-1:0] fch_bt_group;
  output wire [HVF_GROUP_W-1:0] fch_bt_chgroup;
  output wire fch_bt_first;
  output wire fch_bt_last;
  output wire fch_bt_sb_end;
  output wire fch_bt_token;
  output wire [HVF_FLAGS_W-1:0] fch_bt_flags;
  output wire [HVF_REASON_W-1:0] fch_bt_drop;
  output wire fch_bt_job_end;
  output wire [HVF_BEAT_W-1:0] fch_bt_data;
  output wire [HVF_WIN_W-1:0] fch_bt_tail;
  output wire [HVF_EVT_W-1:0] fch_evt;

  // every burst owns a buffer entry from issue, so read data is never refused
  assign m_axi_rready = port_rdy;

  // ring view
  wire [HVF_BEAMS-1:0] rv_started;
  wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_issued;
  wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_committed;
  wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_oldest;
  // ring slots come from issued_slot, so gen_start is not read here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_gen_start;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [HVF_BEAMS*HVF_DEPTH_W-1:0] rv_issued_slot;
  wire [HVF_BEAMS*HVF_GEN_W-1:0] rv_gen;
  wire [HVF_INVALID_RANGES-1:0] rv_range_valid;
  wire [HVF_INVALID_RANGES*HVF_BEAM_W-1:0] rv_range_beam;
  wire [HVF_INVALID_RANGES*HVF_SEQ_W-1:0] rv_range_first;
  wire [HVF_INVALID_RANGES*HVF_SEQ_W-1:0] rv_range_last;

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

  // ring geometry of the current generation, taken while a bump is announced, so that
  // geometry registers written with ingest disabled never move jobs of the old generation
  reg [  FCH_BLK_W-1:0] fch_geo_base_q;
  reg [  FCH_BLK_W-1:0] fch_geo_stride_q;
  reg [HVF_DEPTH_W-1:0] fch_geo_depth_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_geo_base_q   <= {FCH_BLK_W{1'b0}};
      fch_geo_stride_q <= {FCH_BLK_W{1'b0}};
      fch_geo_depth_q  <= {HVF_DEPTH_W{1'b0}};
    end else if (ing_bump_busy) begin
      fch_geo_base_q   <= cfg_ring_base[HVF_AXI_AW-1:8];
      fch_geo_stride_q <= cfg_beam_stride[HVF_AXI_AW-1:8];
      fch_geo_depth_q  <= cfg_ring_depth;
    end
  end

  // span setup
  wire [HVF_SLOTS*HVF_BEAM_W-1:0] fch_jt_beam;
  wire [HVF_SLOTS*HVF_SEQ_W-1:0] fch_jt_seq;
  wire [HVF_SLOTS*HVF_GEN_W-1:0] fch_jt_gen;
  wire [HVF_SLOTS*FCH_B32_W-1:0] fch_jt_b32;
  wire [HVF_SLOTS*HVF_SB_MAX*HVF_WIN_W-1:0] fch_jt_sb_tail;
  wire fch_sp_empty;
  wire fch_sp_pop;
  wire fch_sp_slot;
  wire [HVF_SB_W-1:0] fch_sp_sb;
  wire fch_sp_sb_last;
  wire [HVF_FLAGS_W-1:0] fch_sp_flags;
  wire fch_sp_token;
  wire fch_sp_drop;
  wire [HVF_ROWOFF_W-1:0] fch_sp_first;
  wire [HVF_ROWOFF_W-1:0] fch_sp_last;
  wire [HVF_GROUP_W-1:0] fch_sp_chgroup;
  wire [FCH_BLK_W-1:0] fch_sp_base;
  wire [FCH_RBLK_W-1:0] fch_sp_blocks;
  wire [FCH_RBLK_W-1:0] fch_sp_block;
  wire [2:0] fch_sp_head;
  wire [2:0] fch_sp_tail;
  wire [FCH_BCNT_W-1:0] fch_sp_bursts;
  wire [FCH_B32_W-1:0] fch_sp_b32;

  hvf_fetch_setup u_setup (
      .clk             (clk),
      .rst_n           (rst_n),
      .dly_span_valid  (dly_span_valid),
      .dly_span_ready  (dly_span_ready),
      .dly_span_slot   (dly_span_slot),
      .dly_span_sb     (dly_span_sb),
      .dly_span_first  (dly_span_first),
      .dly_span_last   (dly_span_last),
      .dly_span_flags  (dly_span_flags),
      .dly_span_sb_last(dly_span_sb_last),
      .dly_span_job    (dly_span_job),
      .dly_span_tail   (dly_span_tail),
      .cfg_bank_param  (cfg_bank_param),
      .fch_geo_base    (fch_geo_base_q),
      .fch_geo_stride  (fch_geo_stride_q),
      .fch_geo_depth   (fch_geo_depth_q),
      .rv_started      (rv_started),
      .rv_issued       (rv_issued),
      .rv_committed    (rv_committed),
      .rv_oldest       (rv_oldest),
      .rv_issued_slot  (rv_issued_slot),
      .rv_gen          (rv_gen),
      .rv_range_valid  (rv_range_valid),
      .rv_range_beam   (rv_range_beam),
      .rv_range_first  (rv_range_first),
      .rv_range_last   (rv_range_last),
      .fch_jt_beam     (fch_jt_beam),
      .fch_jt_seq      (fch_jt_seq),
      .fch_jt_gen      (fch_jt_gen),
      .fch_jt_b32      (fch_jt_b32),
      .fch_jt_sb_tail  (fch_jt_sb_tail),
      .fch_sp_empty    (fch_sp_empty),
      .fch_sp_pop      (fch_sp_pop),
      .fch_sp_slot     (fch_sp_slot),
      .fch_sp_sb       (fch_sp_sb),
      .fch_sp_sb_last  (fch_sp_sb_last),
      .fch_sp_flags    (fch_sp_flags),
      .fch_sp_token    (fch_sp_token),
      .fch_sp_drop     (fch_sp_drop),
      .fch_sp_first    (fch_sp_first),
      .fch_sp_last     (fch_sp_last),
      .fch_sp_chgroup  (fch_sp_chgroup),
      .fch_sp_base     (fch_sp_base),
      .fch_sp_blocks   (fch_sp_blocks),
      .fch_sp_block    (fch_sp_block),
      .fch_sp_head     (fch_sp_head),
      .fch_sp_tail     (fch_sp_tail),
      .fch_sp_bursts   (fch_sp_bursts),
      .fch_sp_b32      (fch_sp_b32)
  );

  // burst issue
  wire fch_rob_room;
  wire fch_al_valid;
  wire [1:0] fch_al_kind;
  wire fch_al_slot;
  wire [HVF_SB_W-1:0] fch_al_sb;
  wire fch_al_job_last;
  wire fch_al_sb_first;
  wire fch_al_sb_last;
  wire [HVF_ROWOFF_W-1:0] fch_al_row;
  wire [HVF_SBGRP_W-1:0] fch_al_group;
  wire [FCH_LEN_W-1:0] fch_al_len;
  wire [HVF_ROWOFF_W-1:0] fch_al_last_row;
  wire [HVF_GROUP_W-1:0] fch_al_chgroup;
  wire [HVF_FLAGS_W-1:0] fch_al_flags;
  wire fch_al_drop;
  wire [HVF_AXI_IDW-1:0] fch_al_id;

  hvf_fetch_issue u_issue (
      .clk            (clk),
      .rst_n          (rst_n),
      .fch_sp_empty   (fch_sp_empty),
      .fch_sp_pop     (fch_sp_pop),
      .fch_sp_slot    (fch_sp_slot),
      .fch_sp_sb      (fch_sp_sb),
      .fch_sp_sb_last (fch_sp_sb_last),
      .fch_sp_flags   (fch_sp_flags),
      .fch_sp_token   (fch_sp_token),
      .fch_sp_drop    (fch_sp_drop),
      .fch_sp_first   (fch_sp_first),
      .fch_sp_last    (fch_sp_last),
      .fch_sp_chgroup (fch_sp_chgroup),
      .fch_sp_base    (fch_sp_base),
      .fch_sp_blocks  (fch_sp_blocks),
      .fch_sp_block   (fch_sp_block),
      .fch_sp_head    (fch_sp_head),
      .fch_sp_tail    (fch_sp_tail),
      .fch_sp_bursts  (fch_sp_bursts),
      .fch_sp_b32     (fch_sp_b32),
      .fch_jt_beam    (fch_jt_beam),
      .fch_jt_seq     (fch_jt_seq),
      .fch_jt_gen     (fch_jt_gen),
      .dly_slot_stale (dly_slot_stale),
      .rv_started     (rv_started),
      .rv_committed   (rv_committed),
      .rv_oldest      (rv_oldest),
      .rv_gen         (rv_gen),
      .fch_rob_room   (fch_rob_room),
      .fch_al_valid   (fch_al_valid),
      .fch_al_kind    (fch_al_kind),
      .fch_al_slot    (fch_al_slot),
      .fch_al_sb      (fch_al_sb),
      .fch_al_job_last(fch_al_job_last),
      .fch_al_sb_first(fch_al_sb_first),
      .fch_al_sb_last (fch_al_sb_last),
      .fch_al_row     (fch_al_row),
      .fch_al_group   (fch_al_group),
      .fch_al_len     (fch_al_len),
      .fch_al_last_row(fch_al_last_row),
      .fch_al_chgroup (fch_al_chgroup),
      .fch_al_flags   (fch_al_flags),
      .fch_al_drop    (fch_al_drop),
      .fch_al_id      (fch_al_id),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready)
  );

  // reorder buffer and release
  hvf_fetch_rob u_rob (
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
      .fch_geo_depth   (fch_geo_depth_q),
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

endmodule
