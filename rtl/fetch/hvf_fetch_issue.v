module hvf_fetch_issue (
    clk,
    rst_n,
    fch_sp_empty,
    fch_sp_pop,
    fch_sp_slot,
    fch_sp_sb,
    fch_sp_sb_last,
    fch_sp_flags,
    fch_sp_token,
    fch_sp_drop,
    fch_sp_first,
    fch_sp_last,
    fch_sp_chgroup,
    fch_sp_base,
    fch_sp_blocks,
    fch_sp_block,
    fch_sp_head,
    fch_sp_tail,
    fch_sp_bursts,
    fch_sp_b32,
    fch_jt_beam,
    fch_jt_seq,
    fch_jt_gen,
    dly_slot_stale,
    rv_started,
    rv_committed,
    rv_oldest,
    rv_gen,
    fch_rob_room,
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
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    m_axi_arready
);

  `include "hvf_params.vh"
  `include "hvf_defs.vh"

  localparam integer FCH_BLK_W = HVF_AXI_AW - 8;
  localparam integer FCH_B32_W = 6;
  localparam integer FCH_RBLK_W = HVF_DEPTH_W - 3 + FCH_B32_W;
  localparam integer FCH_T_W = HVF_ROWOFF_W + FCH_B32_W;
  localparam integer FCH_BCNT_W = FCH_T_W - 2;
  localparam integer FCH_LEN_W = 4;
  localparam integer FCH_MULT_W = FCH_B32_W + 3;
  localparam integer FCH_SUM_W = FCH_B32_W;
  localparam integer FCH_CROSS_W = 4;
  localparam integer FCH_AR_W = HVF_AXI_IDW + HVF_AXI_AW + 8;
  localparam [1:0] KIND_DATA = 2'd0;
  localparam [1:0] KIND_ZERO = 2'd1;
  localparam [1:0] KIND_TOKEN = 2'd2;

  input wire clk;
  input wire rst_n;

  // prepared spans
  input wire fch_sp_empty;
  output wire fch_sp_pop;
  input wire fch_sp_slot;
  input wire [HVF_SB_W-1:0] fch_sp_sb;
  input wire fch_sp_sb_last;
  input wire [HVF_FLAGS_W-1:0] fch_sp_flags;
  input wire fch_sp_token;
  input wire fch_sp_drop;
  input wire [HVF_ROWOFF_W-1:0] fch_sp_first;
  input wire [HVF_ROWOFF_W-1:0] fch_sp_last;
  input wire [HVF_GROUP_W-1:0] fch_sp_chgroup;
  input wire [FCH_BLK_W-1:0] fch_sp_base;
  input wire [FCH_RBLK_W-1:0] fch_sp_blocks;
  input wire [FCH_RBLK_W-1:0] fch_sp_block;
  input wire [2:0] fch_sp_head;
  input wire [2:0] fch_sp_tail;
  input wire [FCH_BCNT_W-1:0] fch_sp_bursts;
  input wire [FCH_B32_W-1:0] fch_sp_b32;

  // job table and ring view
  input wire [HVF_SLOTS*HVF_BEAM_W-1:0] fch_jt_beam;
  input wire [HVF_SLOTS*HVF_SEQ_W-1:0] fch_jt_seq;
  input wire [HVF_SLOTS*HVF_GEN_W-1:0] fch_jt_gen;
  input wire [HVF_SLOTS-1:0] dly_slot_stale;
  input wire [HVF_BEAMS-1:0] rv_started;
  input wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_committed;
  input wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_oldest;
  input wire [HVF_BEAMS*HVF_GEN_W-1:0] rv_gen;

  // reorder buffer allocation
  input wire fch_rob_room;
  output wire fch_al_valid;
  output wire [1:0] fch_al_kind;
  output wire fch_al_slot;
  output wire [HVF_SB_W-1:0] fch_al_sb;
  output wire fch_al_job_last;
  output wire fch_al_sb_first;
  output wire fch_al_sb_last;
  output wire [HVF_ROWOFF_W-1:0] fch_al_row;
  output wire [HVF_SBGRP_W-1:0] fch_al_group;
  output wire [FCH_LEN_W-1:0] fch_al_len;
  output wire [HVF_ROWOFF_W-1:0] fch_al_last_row;
  output wire [HVF_GROUP_W-1:0] fch_al_chgroup;
  output wire [HVF_FLAGS_W-1:0] fch_al_flags;
  output wire fch_al_drop;
  output wire [HVF_AXI_IDW-1:0] fch_al_id;

  // read address
  output wire [HVF_AXI_IDW-1:0] m_axi_arid;
  output wire [HVF_AXI_AW-1:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire m_axi_arvalid;
  input wire m_axi_arready;

  integer m;

  wire fch_stall;

  // burst generator state
  reg fch_active_s7;
  reg fch_slot_s7;
  reg [HVF_SB_W-1:0] fch_sb_s7;
  reg fch_sb_last_s7;
  reg [HVF_FLAGS_W-1:0] fch_flags_s7;
  reg fch_token_s7;
  reg fch_drop_s7;
  reg [HVF_ROWOFF_W-1:0] fch_last_row_s7;
  reg [HVF_GROUP_W-1:0] fch_chgroup_s7;
  reg [FCH_BLK_W-1:0] fch_base_s7;
  reg [FCH_RBLK_W-1:0] fch_block_last_s7;
  reg [FCH_RBLK_W-1:0] fch_block_s7;
  reg [2:0] fch_head_s7;
  reg [2:0] fch_tail_s7;
  reg [FCH_BCNT_W-1:0] fch_left_s7;
  reg fch_first_burst_s7;
  reg fch_last_burst_s7;
  reg [HVF_ROWOFF_W-1:0] fch_row_s7;
  reg [HVF_SBGRP_W-1:0] fch_group_s7;
  reg [FCH_MULT_W*9-1:0] fch_mult_s7;

  reg [HVF_SLOTS-1:0] fch_drop_known_q;

  // one burst per cycle, rows crossed counted against multiples of the row length
  wire [2:0] fch_start_s7 = fch_first_burst_s7 ? fch_head_s7 : 3'd0;
  wire [2:0] fch_stop_s7 = fch_last_burst_s7 ? fch_tail_s7 : 3'd7;
  wire [FCH_LEN_W-1:0] fch_len_s7 = {1'b0, fch_stop_s7} - {1'b0, fch_start_s7} + 4'd1;
  wire [FCH_SUM_W-1:0] fch_sum_s7 = {{(FCH_SUM_W - HVF_SBGRP_W) {1'b0}}, fch_group_s7} +
      {{(FCH_SUM_W - FCH_LEN_W) {1'b0}}, fch_len_s7};
  reg [FCH_CROSS_W-1:0] fch_cross_s7;
  reg [FCH_MULT_W-1:0] fch_cross_base_s7;

  always @(*) begin
    fch_cross_s7      = {FCH_CROSS_W{1'b0}};
    fch_cross_base_s7 = {FCH_MULT_W{1'b0}};
    for (m = 1; m <= 8; m = m + 1) begin
      if ({{(FCH_MULT_W - FCH_SUM_W) {1'b0}}, fch_sum_s7} >= fch_mult_s7[m*FCH_MULT_W+:FCH_MULT_W]) begin
        fch_cross_s7      = m[FCH_CROSS_W-1:0];
        fch_cross_base_s7 = fch_mult_s7[m*FCH_MULT_W+:FCH_MULT_W];
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [FCH_MULT_W-1:0] fch_group_next_s7 = {{(FCH_MULT_W - FCH_SUM_W) {1'b0}}, fch_sum_s7} -
      fch_cross_base_s7;
  /* verilator lint_on UNUSEDSIGNAL */

  wire fch_emit_s7 = fch_active_s7 & ~fch_stall;
  wire fch_span_done_s7 = fch_emit_s7 & (fch_token_s7 | fch_last_burst_s7);
  wire fch_load_s7 = (~fch_active_s7 | fch_span_done_s7) & ~fch_sp_empty;
  wire fch_load_drop = fch_drop_known_q[fch_sp_slot];

  assign fch_sp_pop = fch_load_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_active_s7 <= 1'b0;
    end else if (fch_load_s7) begin
      fch_active_s7 <= 1'b1;
    end else if (fch_span_done_s7) begin
      fch_active_s7 <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (fch_load_s7) begin
      fch_slot_s7        <= fch_sp_slot;
      fch_sb_s7          <= fch_sp_sb;
      fch_sb_last_s7     <= fch_sp_sb_last;
      fch_flags_s7       <= fch_sp_flags;
      fch_token_s7       <= fch_sp_token | fch_load_drop;
      fch_drop_s7        <= fch_sp_drop | fch_load_drop;
      fch_last_row_s7    <= fch_sp_last;
      fch_chgroup_s7     <= fch_sp_chgroup;
      fch_base_s7        <= fch_sp_base;
      fch_block_last_s7  <= fch_sp_blocks - {{(FCH_RBLK_W - 1) {1'b0}}, 1'b1};
      fch_block_s7       <= fch_sp_block;
      fch_head_s7        <= fch_sp_head;
      fch_tail_s7        <= fch_sp_tail;
      fch_left_s7        <= fch_sp_bursts;
      fch_first_burst_s7 <= 1'b1;
      fch_last_burst_s7  <= (fch_sp_bursts == {{(FCH_BCNT_W - 1) {1'b0}}, 1'b1});
      fch_row_s7         <= fch_sp_first;
      fch_group_s7       <= {HVF_SBGRP_W{1'b0}};
      for (m = 0; m <= 8; m = m + 1) begin
        fch_mult_s7[m*FCH_MULT_W+:FCH_MULT_W] <= fch_sp_b32 * m[3:0];
      end
    end else if (fch_emit_s7) begin
      fch_left_s7 <= fch_left_s7 - {{(FCH_BCNT_W - 1) {1'b0}}, 1'b1};
      fch_first_burst_s7 <= 1'b0;
      fch_last_burst_s7 <= (fch_left_s7 == {{(FCH_BCNT_W - 2) {1'b0}}, 2'd2});
      fch_block_s7       <= (fch_block_s7 == fch_block_last_s7) ? {FCH_RBLK_W{1'b0}} :
          fch_block_s7 + {{(FCH_RBLK_W - 1) {1'b0}}, 1'b1};
      fch_row_s7 <= fch_row_s7 + {{(HVF_ROWOFF_W - FCH_CROSS_W) {1'b0}}, fch_cross_s7};
      fch_group_s7 <= fch_group_next_s7[HVF_SBGRP_W-1:0];
    end
  end

  // address and absolute rows
  reg fch_valid_s8;
  reg fch_slot_s8;
  reg [HVF_SB_W-1:0] fch_sb_s8;
  reg fch_sb_last_s8;
  reg [HVF_FLAGS_W-1:0] fch_flags_s8;
  reg fch_token_s8;
  reg fch_drop_s8;
  reg fch_first_burst_s8;
  reg fch_last_burst_s8;
  reg [HVF_ROWOFF_W-1:0] fch_row_s8;
  reg [HVF_SBGRP_W-1:0] fch_group_s8;
  reg [FCH_LEN_W-1:0] fch_len_s8;
  reg [HVF_ROWOFF_W-1:0] fch_last_row_s8;
  reg [HVF_GROUP_W-1:0] fch_chgroup_s8;
  reg [FCH_BLK_W-1:0] fch_addr_blk_s8;
  reg [2:0] fch_start_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_valid_s8 <= 1'b0;
    end else if (!fch_stall) begin
      fch_valid_s8 <= fch_emit_s7;
    end
  end

  always @(posedge clk) begin
    if (fch_emit_s7) begin
      fch_slot_s8        <= fch_slot_s7;
      fch_sb_s8          <= fch_sb_s7;
      fch_sb_last_s8     <= fch_sb_last_s7;
      fch_flags_s8       <= fch_flags_s7;
      fch_token_s8       <= fch_token_s7;
      fch_drop_s8        <= fch_drop_s7;
      fch_first_burst_s8 <= fch_first_burst_s7;
      fch_last_burst_s8  <= fch_last_burst_s7 | fch_token_s7;
      fch_row_s8         <= fch_row_s7;
      fch_group_s8       <= fch_group_s7;
      fch_len_s8         <= fch_len_s7;
      fch_last_row_s8    <= fch_last_row_s7;
      fch_chgroup_s8     <= fch_chgroup_s7;
      fch_addr_blk_s8    <= fch_base_s7 + {{(FCH_BLK_W - FCH_RBLK_W) {1'b0}}, fch_block_s7};
      fch_start_s8       <= fch_start_s7;
    end
  end

  wire [HVF_BEAM_W-1:0] fch_beam_s8 = fch_jt_beam[fch_slot_s8*HVF_BEAM_W+:HVF_BEAM_W];
  wire [HVF_SEQ_W-1:0] fch_seq_s8 = fch_jt_seq[fch_slot_s8*HVF_SEQ_W+:HVF_SEQ_W];
  wire [HVF_SEQ_W-1:0] fch_row_ext_s8 = {
    {(HVF_SEQ_W - HVF_ROWOFF_W) {fch_row_s8[HVF_ROWOFF_W-1]}}, fch_row_s8
  };
  wire [HVF_SEQ_W-1:0] fch_last_ext_s8 = {
    {(HVF_SEQ_W - HVF_ROWOFF_W) {fch_last_row_s8[HVF_ROWOFF_W-1]}}, fch_last_row_s8
  };

  // checks at issue
  reg fch_valid_s9;
  reg fch_slot_s9;
  reg [HVF_SB_W-1:0] fch_sb_s9;
  reg fch_sb_last_s9;
  reg [HVF_FLAGS_W-1:0] fch_flags_s9;
  reg fch_token_s9;
  reg fch_drop_s9;
  reg fch_first_burst_s9;
  reg fch_last_burst_s9;
  reg [HVF_ROWOFF_W-1:0] fch_row_s9;
  reg [HVF_SBGRP_W-1:0] fch_group_s9;
  reg [FCH_LEN_W-1:0] fch_len_s9;
  reg [HVF_ROWOFF_W-1:0] fch_last_row_s9;
  reg [HVF_GROUP_W-1:0] fch_chgroup_s9;
  reg [HVF_AXI_AW-1:0] fch_addr_s9;
  reg [HVF_SEQ_W-1:0] fch_row_abs_s9;
  reg [HVF_SEQ_W-1:0] fch_last_abs_s9;
  reg [HVF_BEAM_W-1:0] fch_beam_s9;
  reg [HVF_SEQ_W-1:0] fch_oldest_s9;
  reg [HVF_SEQ_W-1:0] fch_committed_s9;
  reg fch_started_s9;
  reg [HVF_GEN_W-1:0] fch_ring_gen_s9;
  reg [HVF_GEN_W-1:0] fch_job_gen_s9;
  reg fch_stale_s9;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_valid_s9 <= 1'b0;
    end else if (!fch_stall) begin
      fch_valid_s9 <= fch_valid_s8;
    end
  end

  always @(posedge clk) begin
    if (fch_valid_s8 && !fch_stall) begin
      fch_slot_s9        <= fch_slot_s8;
      fch_sb_s9          <= fch_sb_s8;
      fch_sb_last_s9     <= fch_sb_last_s8;
      fch_flags_s9       <= fch_flags_s8;
      fch_token_s9       <= fch_token_s8;
      fch_drop_s9        <= fch_drop_s8;
      fch_first_burst_s9 <= fch_first_burst_s8;
      fch_last_burst_s9  <= fch_last_burst_s8;
      fch_row_s9         <= fch_row_s8;
      fch_group_s9       <= fch_group_s8;
      fch_len_s9         <= fch_len_s8;
      fch_last_row_s9    <= fch_last_row_s8;
      fch_chgroup_s9     <= fch_chgroup_s8;
      fch_addr_s9        <= {fch_addr_blk_s8, fch_start_s8, 5'd0};
      fch_row_abs_s9     <= fch_seq_s8 + fch_row_ext_s8;
      fch_last_abs_s9    <= fch_seq_s8 + fch_last_ext_s8;
      fch_beam_s9        <= fch_beam_s8;
      fch_job_gen_s9     <= fch_jt_gen[fch_slot_s8*HVF_GEN_W+:HVF_GEN_W];
    end
  end

  // pointers of the beam in the check stage, refreshed every cycle so a stalled burst is
  // checked against the view of the cycle before it leaves
  wire [HVF_BEAM_W-1:0] fch_view_beam = fch_stall ? fch_beam_s9 : fch_beam_s8;
  wire fch_view_slot = fch_stall ? fch_slot_s9 : fch_slot_s8;

  always @(posedge clk) begin
    fch_oldest_s9    <= rv_oldest[fch_view_beam*HVF_SEQ_W+:HVF_SEQ_W];
    fch_committed_s9 <= rv_committed[fch_view_beam*HVF_SEQ_W+:HVF_SEQ_W];
    fch_started_s9   <= rv_started[fch_view_beam];
    fch_ring_gen_s9  <= rv_gen[fch_view_beam*HVF_GEN_W+:HVF_GEN_W];
    fch_stale_s9     <= dly_slot_stale[fch_view_slot];
  end

  wire [HVF_SEQ_W-1:0] fch_old_diff_s9 = fch_row_abs_s9 - fch_oldest_s9;
  wire [HVF_SEQ_W-1:0] fch_com_diff_s9 = fch_last_abs_s9 - fch_committed_s9;
  wire fch_gap_s9 = fch_old_diff_s9[HVF_SEQ_W-1] | ~fch_com_diff_s9[HVF_SEQ_W-1];
  wire fch_gen_bad_s9 = ~fch_started_s9 | (fch_ring_gen_s9 != fch_job_gen_s9) | fch_stale_s9;
  wire fch_dropped_s9 = fch_drop_known_q[fch_slot_s9] | fch_drop_s9 | fch_gen_bad_s9;

  // the stall depends on registers only
  wire fch_ar_ready;
  reg fch_skip_q;

  assign fch_stall = fch_valid_s9 & ~(fch_rob_room & fch_ar_ready);

  wire fch_go_s9 = fch_valid_s9 & ~fch_stall;
  wire fch_discard_s9 = fch_skip_q & ~fch_token_s9;
  // a GAP on the first burst leaves the subband unread, so it passes as a token like one
  // flagged before its first burst, and a subband read in part passes its refused bursts as zeros
  wire fch_as_token_s9 = fch_token_s9 | ((fch_dropped_s9 | fch_gap_s9) & fch_first_burst_s9);
  wire fch_as_zero_s9 = ~fch_as_token_s9 & (fch_dropped_s9 | fch_gap_s9);
  wire fch_gap_new_s9 = fch_gap_s9 & ~fch_dropped_s9 & ~fch_token_s9;
  wire fch_alloc_s9 = fch_go_s9 & ~fch_discard_s9;
  wire fch_ar_push = fch_alloc_s9 & ~fch_as_token_s9 & ~fch_as_zero_s9;
  wire [HVF_FLAGS_W-1:0] fch_gap_flag = {{(HVF_FLAGS_W - 1) {1'b0}}, 1'b1} << HVF_FLAG_GAP;

  // a subband turned into a token after its bursts were generated drops the rest of them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_skip_q <= 1'b0;
    end else if (fch_go_s9) begin
      if (fch_discard_s9) begin
        fch_skip_q <= ~fch_last_burst_s9;
      end else begin
        fch_skip_q <= fch_as_token_s9 & ~fch_token_s9 & ~fch_last_burst_s9;
      end
    end
  end

  // jobs found dropped, cleared when the job's last entry is allocated
  genvar slot;
  generate
    for (slot = 0; slot < HVF_SLOTS; slot = slot + 1) begin : g_drop
      wire fch_here = (fch_slot_s9 == slot[0]);
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fch_drop_known_q[slot] <= 1'b0;
        end else if (fch_alloc_s9 && fch_here && fch_al_job_last) begin
          fch_drop_known_q[slot] <= 1'b0;
        end else if (fch_alloc_s9 && fch_here && fch_dropped_s9) begin
          fch_drop_known_q[slot] <= 1'b1;
        end
      end
    end
  endgenerate

  // read ids in turn
  reg [HVF_AXI_IDW-1:0] fch_arid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_arid_q <= {HVF_AXI_IDW{1'b0}};
    end else if (fch_ar_push) begin
      fch_arid_q <= fch_arid_q + {{(HVF_AXI_IDW - 1) {1'b0}}, 1'b1};
    end
  end

  assign fch_al_valid = fch_alloc_s9;
  assign fch_al_kind = fch_as_token_s9 ? KIND_TOKEN : (fch_as_zero_s9 ? KIND_ZERO : KIND_DATA);
  assign fch_al_slot = fch_slot_s9;
  assign fch_al_sb = fch_sb_s9;
  assign fch_al_sb_first = fch_first_burst_s9 | fch_as_token_s9;
  assign fch_al_sb_last = fch_last_burst_s9 | fch_as_token_s9;
  assign fch_al_job_last = fch_sb_last_s9 & fch_al_sb_last;
  assign fch_al_row = fch_row_s9;
  assign fch_al_group = fch_group_s9;
  assign fch_al_len = fch_len_s9;
  assign fch_al_last_row = fch_last_row_s9;
  assign fch_al_chgroup = fch_chgroup_s9;
  assign fch_al_flags = fch_flags_s9 | (fch_gap_new_s9 ? fch_gap_flag : {HVF_FLAGS_W{1'b0}});
  assign fch_al_drop = fch_dropped_s9;
  assign fch_al_id = fch_arid_q;

  // read address register slice
  wire [FCH_AR_W-1:0] fch_ar_in = {fch_arid_q, fch_addr_s9, 4'd0, fch_len_s9 - 4'd1};
  wire [FCH_AR_W-1:0] fch_ar_out;

  hvf_skid #(
      .WIDTH(FCH_AR_W)
  ) u_ar_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fch_ar_push),
      .s_ready(fch_ar_ready),
      .s_data (fch_ar_in),
      .m_valid(m_axi_arvalid),
      .m_ready(m_axi_arready),
      .m_data (fch_ar_out)
  );

  assign m_axi_arid    = fch_ar_out[FCH_AR_W-1-:HVF_AXI_IDW];
  assign m_axi_araddr  = fch_ar_out[8+:HVF_AXI_AW];
  assign m_axi_arlen   = fch_ar_out[7:0];
  assign m_axi_arsize  = 3'd5;
  assign m_axi_arburst = 2'b01;

endmodule
