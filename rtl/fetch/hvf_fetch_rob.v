module hvf_fetch_rob (
    clk,
    rst_n,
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
    fch_rob_room,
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
    rv_started,
    rv_issued,
    rv_oldest,
    rv_gen,
    fch_geo_depth,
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

  localparam integer FCH_B32_W = 6;
  localparam integer FCH_LEN_W = 4;
  localparam integer ROB_ENTRIES = HVF_RD_OUTSTANDING;
  localparam integer ROB_W = $clog2(ROB_ENTRIES);
  localparam integer ROB_CNT_W = ROB_W + 1;
  localparam integer BEAT_IDX_W = $clog2(HVF_BURST_BEATS);
  localparam integer RAM_AW = ROB_W + BEAT_IDX_W;
  localparam integer ID_DEPTH = ROB_ENTRIES / HVF_RD_IDS;
  localparam integer ID_CNT_W = $clog2(ID_DEPTH + 1);
  localparam [ROB_CNT_W-1:0] ROB_FULL = ROB_ENTRIES[ROB_CNT_W-1:0];
  localparam [1:0] KIND_DATA = 2'd0;
  localparam [1:0] KIND_TOKEN = 2'd2;
  localparam [HVF_POOLCNT_W-1:0] POOL_FULL = HVF_POOL_WORDS[HVF_POOLCNT_W-1:0];

  input wire clk;
  input wire rst_n;

  // allocation
  input wire fch_al_valid;
  input wire [1:0] fch_al_kind;
  input wire fch_al_slot;
  input wire [HVF_SB_W-1:0] fch_al_sb;
  input wire fch_al_job_last;
  input wire fch_al_sb_first;
  input wire fch_al_sb_last;
  input wire [HVF_ROWOFF_W-1:0] fch_al_row;
  input wire [HVF_SBGRP_W-1:0] fch_al_group;
  input wire [FCH_LEN_W-1:0] fch_al_len;
  input wire [HVF_ROWOFF_W-1:0] fch_al_last_row;
  input wire [HVF_GROUP_W-1:0] fch_al_chgroup;
  input wire [HVF_FLAGS_W-1:0] fch_al_flags;
  input wire fch_al_drop;
  input wire [HVF_AXI_IDW-1:0] fch_al_id;
  output wire fch_rob_room;

  // read data
  input wire [HVF_AXI_IDW-1:0] m_axi_rid;
  input wire [HVF_AXI_DW-1:0] m_axi_rdata;
  // SLVERR and DECERR both have bit 1 set
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [1:0] m_axi_rresp;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire m_axi_rvalid;

  // job table, ring view and depth
  input wire [HVF_SLOTS*HVF_BEAM_W-1:0] fch_jt_beam;
  input wire [HVF_SLOTS*HVF_SEQ_W-1:0] fch_jt_seq;
  input wire [HVF_SLOTS*HVF_GEN_W-1:0] fch_jt_gen;
  input wire [HVF_SLOTS*FCH_B32_W-1:0] fch_jt_b32;
  input wire [HVF_SLOTS*HVF_SB_MAX*HVF_WIN_W-1:0] fch_jt_sb_tail;
  input wire [HVF_SLOTS-1:0] dly_slot_stale;
  input wire [HVF_BEAMS-1:0] rv_started;
  input wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_issued;
  input wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_oldest;
  input wire [HVF_BEAMS*HVF_GEN_W-1:0] rv_gen;
  input wire [HVF_DEPTH_W-1:0] fch_geo_depth;

  // mask credits
  input wire msk_credit_valid;
  input wire [HVF_POOLCNT_W-1:0] msk_credit_words;

  // beats
  output reg fch_bt_valid;
  output reg fch_bt_slot;
  output reg [HVF_SB_W-1:0] fch_bt_sb;
  output reg [HVF_ROWOFF_W-1:0] fch_bt_row;
  output reg [HVF_SBGRP_W-1:0] fch_bt_group;
  output reg [HVF_GROUP_W-1:0] fch_bt_chgroup;
  output reg fch_bt_first;
  output reg fch_bt_last;
  output reg fch_bt_sb_end;
  output reg fch_bt_token;
  output reg [HVF_FLAGS_W-1:0] fch_bt_flags;
  output reg [HVF_REASON_W-1:0] fch_bt_drop;
  output reg fch_bt_job_end;
  output reg [HVF_BEAT_W-1:0] fch_bt_data;
  output reg [HVF_WIN_W-1:0] fch_bt_tail;
  output wire [HVF_EVT_W-1:0] fch_evt;

  genvar entry;
  genvar id;

  // entry ring
  reg [ROB_W-1:0] fch_tail_q;
  reg [ROB_W-1:0] fch_head_q;
  reg [ROB_CNT_W-1:0] fch_count_q;
  reg fch_room_q;
  wire fch_free;

  wire [ROB_CNT_W-1:0] fch_count_next = fch_count_q + {{(ROB_CNT_W - 1) {1'b0}}, fch_al_valid} -
      {{(ROB_CNT_W - 1) {1'b0}}, fch_free};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_tail_q  <= {ROB_W{1'b0}};
      fch_count_q <= {ROB_CNT_W{1'b0}};
      fch_room_q  <= 1'b0;
    end else begin
      if (fch_al_valid) begin
        fch_tail_q <= fch_tail_q + {{(ROB_W - 1) {1'b0}}, 1'b1};
      end
      fch_count_q <= fch_count_next;
      fch_room_q  <= (fch_count_next != ROB_FULL);
    end
  end

  assign fch_rob_room = fch_room_q;

  // entry fields, written at allocation
  reg [1:0] fch_kind_q[0:ROB_ENTRIES-1];
  reg fch_slot_q[0:ROB_ENTRIES-1];
  reg [HVF_SB_W-1:0] fch_sb_q[0:ROB_ENTRIES-1];
  reg fch_job_last_q[0:ROB_ENTRIES-1];
  reg fch_sb_first_q[0:ROB_ENTRIES-1];
  reg fch_sb_last_q[0:ROB_ENTRIES-1];
  reg [HVF_ROWOFF_W-1:0] fch_row_q[0:ROB_ENTRIES-1];
  reg [HVF_SBGRP_W-1:0] fch_group_q[0:ROB_ENTRIES-1];
  reg [FCH_LEN_W-1:0] fch_len_q[0:ROB_ENTRIES-1];
  reg [HVF_ROWOFF_W-1:0] fch_last_row_q[0:ROB_ENTRIES-1];
  reg [HVF_GROUP_W-1:0] fch_chgroup_q[0:ROB_ENTRIES-1];
  reg [HVF_FLAGS_W-1:0] fch_flags_q[0:ROB_ENTRIES-1];
  reg fch_drop_q[0:ROB_ENTRIES-1];

  always @(posedge clk) begin
    if (fch_al_valid) begin
      fch_kind_q[fch_tail_q]     <= fch_al_kind;
      fch_slot_q[fch_tail_q]     <= fch_al_slot;
      fch_sb_q[fch_tail_q]       <= fch_al_sb;
      fch_job_last_q[fch_tail_q] <= fch_al_job_last;
      fch_sb_first_q[fch_tail_q] <= fch_al_sb_first;
      fch_sb_last_q[fch_tail_q]  <= fch_al_sb_last;
      fch_row_q[fch_tail_q]      <= fch_al_row;
      fch_group_q[fch_tail_q]    <= fch_al_group;
      fch_len_q[fch_tail_q]      <= fch_al_len;
      fch_last_row_q[fch_tail_q] <= fch_al_last_row;
      fch_chgroup_q[fch_tail_q]  <= fch_al_chgroup;
      fch_flags_q[fch_tail_q]    <= fch_al_flags;
      fch_drop_q[fch_tail_q]     <= fch_al_drop;
    end
  end

  // outstanding bursts of each id, oldest first
  wire [HVF_RD_IDS-1:0] fch_id_pop;
  wire [HVF_RD_IDS*ROB_W-1:0] fch_id_head;

  generate
    for (id = 0; id < HVF_RD_IDS; id = id + 1) begin : g_id
      // an id never holds more bursts than the buffer has entries for it
      /* verilator lint_off UNUSEDSIGNAL */
      wire fch_id_full;
      wire fch_id_empty;
      wire fch_id_afull;
      wire [ID_CNT_W-1:0] fch_id_count;
      /* verilator lint_on UNUSEDSIGNAL */

      hvf_fifo #(
          .WIDTH(ROB_W),
          .DEPTH(ID_DEPTH)
      ) u_id_fifo (
          .clk        (clk),
          .rst_n      (rst_n),
          .push       (fch_al_valid && (fch_al_kind == KIND_DATA) && (fch_al_id == id)),
          .push_data  (fch_tail_q),
          .pop        (fch_id_pop[id]),
          .pop_data   (fch_id_head[id*ROB_W+:ROB_W]),
          .full       (fch_id_full),
          .empty      (fch_id_empty),
          .almost_full(fch_id_afull),
          .count      (fch_id_count)
      );
    end
  endgenerate

  // read data intake
  reg fch_valid_r1;
  reg [HVF_AXI_IDW-1:0] fch_id_r1;
  reg [HVF_AXI_DW-1:0] fch_data_r1;
  reg fch_err_r1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_valid_r1 <= 1'b0;
    end else begin
      fch_valid_r1 <= m_axi_rvalid;
    end
  end

  // the payload is taken every cycle and used only with its valid, so rvalid
  // drives one flop and not the enables of the whole beat
  always @(posedge clk) begin
    fch_id_r1   <= m_axi_rid;
    fch_data_r1 <= m_axi_rdata;
    fch_err_r1  <= m_axi_rresp[1];
  end

  reg [BEAT_IDX_W-1:0] fch_beat_q[0:HVF_RD_IDS-1];
  reg [HVF_RD_IDS-1:0] fch_err_acc_q;

  wire [ROB_W-1:0] fch_idx_r1 = fch_id_head[fch_id_r1*ROB_W+:ROB_W];
  wire [BEAT_IDX_W-1:0] fch_beat_r1 = fch_beat_q[fch_id_r1];
  wire [FCH_LEN_W-1:0] fch_len_r1 = fch_len_q[fch_idx_r1];
  wire fch_last_r1 = ({1'b0, fch_beat_r1} == fch_len_r1 - 4'd1);
  wire fch_burst_end_r1 = fch_valid_r1 & fch_last_r1;
  wire fch_burst_err_r1 = fch_err_acc_q[fch_id_r1] | fch_err_r1;

  generate
    for (id = 0; id < HVF_RD_IDS; id = id + 1) begin : g_beat
      wire fch_here = fch_valid_r1 & (fch_id_r1 == id);
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fch_beat_q[id]    <= {BEAT_IDX_W{1'b0}};
          fch_err_acc_q[id] <= 1'b0;
        end else if (fch_here) begin
          fch_beat_q[id]    <= fch_last_r1 ? {BEAT_IDX_W{1'b0}} :
              fch_beat_r1 + {{(BEAT_IDX_W - 1) {1'b0}}, 1'b1};
          fch_err_acc_q[id] <= fch_last_r1 ? 1'b0 : fch_burst_err_r1;
        end
      end
      assign fch_id_pop[id] = fch_here & fch_last_r1;
    end
  endgenerate

  // reorder buffer data, eight beats per entry
  wire fch_ram_ren;
  wire [RAM_AW-1:0] fch_ram_raddr;
  wire [HVF_AXI_DW-1:0] fch_ram_rdata;

  hvf_ram_1r1w #(
      .WIDTH(HVF_AXI_DW),
      .DEPTH(ROB_ENTRIES * HVF_BURST_BEATS)
  ) u_rob_ram (
      .clk  (clk),
      .wen  (fch_valid_r1),
      .waddr({fch_idx_r1, fch_beat_r1}),
      .wdata(fch_data_r1),
      .ren  (fch_ram_ren),
      .raddr(fch_ram_raddr),
      .rdata(fch_ram_rdata)
  );

  // checks at the last beat, with the pointers of the cycle after it
  reg fch_valid_r2;
  reg [ROB_W-1:0] fch_idx_r2;
  reg fch_err_r2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_valid_r2 <= 1'b0;
    end else begin
      fch_valid_r2 <= fch_burst_end_r1;
    end
  end

  always @(posedge clk) begin
    if (fch_burst_end_r1) begin
      fch_idx_r2 <= fch_idx_r1;
      fch_err_r2 <= fch_burst_err_r1;
    end
  end

  wire fch_slot_r2 = fch_slot_q[fch_idx_r2];
  wire [HVF_ROWOFF_W-1:0] fch_row_r2 = fch_row_q[fch_idx_r2];
  wire [HVF_BEAM_W-1:0] fch_beam_r2 = fch_jt_beam[fch_slot_r2*HVF_BEAM_W+:HVF_BEAM_W];
  wire [HVF_SEQ_W-1:0] fch_row_ext_r2 = {
    {(HVF_SEQ_W - HVF_ROWOFF_W) {fch_row_r2[HVF_ROWOFF_W-1]}}, fch_row_r2
  };

  reg fch_valid_r3;
  reg [ROB_W-1:0] fch_idx_r3;
  reg fch_err_r3;
  reg [HVF_SEQ_W-1:0] fch_row_abs_r3;
  reg [HVF_SEQ_W-1:0] fch_issued_r3;
  reg [HVF_SEQ_W-1:0] fch_oldest_r3;
  reg fch_started_r3;
  reg [HVF_GEN_W-1:0] fch_ring_gen_r3;
  reg [HVF_GEN_W-1:0] fch_job_gen_r3;
  reg fch_stale_r3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_valid_r3 <= 1'b0;
    end else begin
      fch_valid_r3 <= fch_valid_r2;
    end
  end

  always @(posedge clk) begin
    if (fch_valid_r2) begin
      fch_idx_r3      <= fch_idx_r2;
      fch_err_r3      <= fch_err_r2;
      fch_row_abs_r3  <= fch_jt_seq[fch_slot_r2*HVF_SEQ_W+:HVF_SEQ_W] + fch_row_ext_r2;
      fch_issued_r3   <= rv_issued[fch_beam_r2*HVF_SEQ_W+:HVF_SEQ_W];
      fch_oldest_r3   <= rv_oldest[fch_beam_r2*HVF_SEQ_W+:HVF_SEQ_W];
      fch_started_r3  <= rv_started[fch_beam_r2];
      fch_ring_gen_r3 <= rv_gen[fch_beam_r2*HVF_GEN_W+:HVF_GEN_W];
      fch_job_gen_r3  <= fch_jt_gen[fch_slot_r2*HVF_GEN_W+:HVF_GEN_W];
      fch_stale_r3    <= dly_slot_stale[fch_slot_r2];
    end
  end

  reg fch_valid_r4;
  reg [ROB_W-1:0] fch_idx_r4;
  reg fch_err_r4;
  reg [HVF_SEQ_W-1:0] fch_behind_r4;
  reg fch_old_r4;
  reg fch_gen_bad_r4;

  wire [HVF_SEQ_W-1:0] fch_old_diff_r3 = fch_row_abs_r3 - fch_oldest_r3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_valid_r4 <= 1'b0;
    end else begin
      fch_valid_r4 <= fch_valid_r3;
    end
  end

  always @(posedge clk) begin
    if (fch_valid_r3) begin
      fch_idx_r4     <= fch_idx_r3;
      fch_err_r4     <= fch_err_r3;
      fch_behind_r4  <= fch_issued_r3 - fch_row_abs_r3;
      fch_old_r4     <= fch_old_diff_r3[HVF_SEQ_W-1];
      fch_gen_bad_r4 <= ~fch_started_r3 | (fch_ring_gen_r3 != fch_job_gen_r3) | fch_stale_r3;
    end
  end

  // a row more than a depth behind issued may have been overwritten; so may one not yet issued
  wire fch_far_r4 = fch_behind_r4[HVF_SEQ_W-1] |
      (fch_behind_r4[HVF_SEQ_W-2:HVF_DEPTH_W] != {(HVF_SEQ_W - 1 - HVF_DEPTH_W) {1'b0}}) |
      (fch_behind_r4[HVF_DEPTH_W-1:0] > fch_geo_depth);
  wire fch_race_r4 = fch_far_r4 | fch_old_r4;

  // entry status
  reg [ROB_ENTRIES-1:0] fch_done_q;
  reg [ROB_ENTRIES-1:0] fch_race_q;
  reg [ROB_ENTRIES-1:0] fch_rderr_q;
  reg [ROB_ENTRIES-1:0] fch_rdrop_q;

  generate
    for (entry = 0; entry < ROB_ENTRIES; entry = entry + 1) begin : g_status
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fch_done_q[entry]  <= 1'b0;
          fch_race_q[entry]  <= 1'b0;
          fch_rderr_q[entry] <= 1'b0;
          fch_rdrop_q[entry] <= 1'b0;
        end else if (fch_al_valid && (fch_tail_q == entry)) begin
          fch_done_q[entry]  <= (fch_al_kind != KIND_DATA);
          fch_race_q[entry]  <= 1'b0;
          fch_rderr_q[entry] <= 1'b0;
          fch_rdrop_q[entry] <= 1'b0;
        end else if (fch_valid_r4 && (fch_idx_r4 == entry)) begin
          fch_done_q[entry]  <= 1'b1;
          fch_race_q[entry]  <= fch_race_r4;
          fch_rderr_q[entry] <= fch_err_r4;
          fch_rdrop_q[entry] <= fch_gen_bad_r4;
        end
      end
    end
  endgenerate

  // release in allocation order, one beat per cycle
  reg [BEAT_IDX_W-1:0] fch_bidx_q;
  reg [HVF_ROWOFF_W-1:0] fch_rel_row_q;
  reg [HVF_SBGRP_W-1:0] fch_rel_group_q;
  reg [HVF_ROWOFF_W-1:0] fch_sb_first_row_q;
  reg [HVF_FLAGS_W-1:0] fch_flags_acc_q;
  reg fch_job_drop_q;
  reg [HVF_POOLCNT_W-1:0] fch_credits_q;

  wire [1:0] fch_kind_o0 = fch_kind_q[fch_head_q];
  wire fch_slot_o0 = fch_slot_q[fch_head_q];
  wire fch_token_o0 = (fch_kind_o0 == KIND_TOKEN);
  wire fch_data_o0 = (fch_kind_o0 == KIND_DATA);
  wire fch_start_o0 = (fch_bidx_q == {BEAT_IDX_W{1'b0}});
  wire [HVF_ROWOFF_W-1:0] fch_row_o0 = fch_start_o0 ? fch_row_q[fch_head_q] : fch_rel_row_q;
  wire [HVF_SBGRP_W-1:0] fch_group_o0 = fch_start_o0 ? fch_group_q[fch_head_q] : fch_rel_group_q;
  wire [FCH_B32_W-1:0] fch_b32_o0 = fch_jt_b32[fch_slot_o0*FCH_B32_W+:FCH_B32_W];
  wire [HVF_ROWOFF_W-1:0] fch_first_row_o0 = (fch_sb_first_q[fch_head_q] & fch_start_o0) ?
      fch_row_q[fch_head_q] : fch_sb_first_row_q;
  wire fch_is_first_o0 = fch_token_o0 | (fch_row_o0 == fch_first_row_o0);
  wire fch_is_last_o0 = fch_token_o0 | (fch_row_o0 == fch_last_row_q[fch_head_q]);
  wire fch_entry_end_o0 = fch_token_o0 | ({1'b0, fch_bidx_q} == fch_len_q[fch_head_q] - 4'd1);
  wire fch_sb_end_o0 = fch_token_o0 | (fch_sb_last_q[fch_head_q] & fch_entry_end_o0);
  // a token takes one credit, a data subband b32
  wire [FCH_B32_W-1:0] fch_cost_o0 = fch_token_o0 ? {{(FCH_B32_W - 1) {1'b0}}, 1'b1} : fch_b32_o0;
  wire fch_need_credit_o0 = fch_is_last_o0 & (fch_token_o0 | (fch_group_o0 == {HVF_SBGRP_W{1'b0}}));
  wire fch_credit_ok_o0 = (fch_credits_q >= {{(HVF_POOLCNT_W - FCH_B32_W) {1'b0}}, fch_cost_o0});
  wire fch_ready_o0 = (fch_count_q != {ROB_CNT_W{1'b0}}) & (~fch_data_o0 | fch_done_q[fch_head_q]);
  wire fch_fire_o0 = fch_ready_o0 & (~fch_need_credit_o0 | fch_credit_ok_o0);
  wire fch_take_o0 = fch_fire_o0 & fch_need_credit_o0;
  wire [HVF_FLAGS_W-1:0] fch_status_flags_o0 =
      ({{(HVF_FLAGS_W - 1) {1'b0}}, fch_race_q[fch_head_q]} << HVF_FLAG_RACE) |
      ({{(HVF_FLAGS_W - 1) {1'b0}}, fch_rderr_q[fch_head_q]} << HVF_FLAG_RDERR);
  wire [HVF_FLAGS_W-1:0] fch_entry_flags_o0 = fch_flags_q[fch_head_q] | fch_status_flags_o0;
  wire fch_entry_drop_o0 = fch_drop_q[fch_head_q] | fch_rdrop_q[fch_head_q];
  wire fch_last_group_o0 = ({1'b0, fch_group_o0} == fch_b32_o0 - 6'd1);

  assign fch_free      = fch_fire_o0 & fch_entry_end_o0;
  assign fch_ram_ren   = fch_fire_o0 & fch_data_o0;
  assign fch_ram_raddr = {fch_head_q, fch_bidx_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_head_q         <= {ROB_W{1'b0}};
      fch_bidx_q         <= {BEAT_IDX_W{1'b0}};
      fch_rel_row_q      <= {HVF_ROWOFF_W{1'b0}};
      fch_rel_group_q    <= {HVF_SBGRP_W{1'b0}};
      fch_sb_first_row_q <= {HVF_ROWOFF_W{1'b0}};
      fch_flags_acc_q    <= {HVF_FLAGS_W{1'b0}};
      fch_job_drop_q     <= 1'b0;
    end else if (fch_fire_o0) begin
      if (fch_entry_end_o0) begin
        fch_head_q <= fch_head_q + {{(ROB_W - 1) {1'b0}}, 1'b1};
        fch_bidx_q <= {BEAT_IDX_W{1'b0}};
        fch_flags_acc_q <= fch_sb_end_o0 ? {HVF_FLAGS_W{1'b0}} : (fch_flags_acc_q | fch_entry_flags_o0);
        fch_job_drop_q  <= (fch_sb_end_o0 & fch_job_last_q[fch_head_q]) ? 1'b0 :
            (fch_job_drop_q | fch_entry_drop_o0);
      end else begin
        fch_bidx_q <= fch_bidx_q + {{(BEAT_IDX_W - 1) {1'b0}}, 1'b1};
      end
      fch_rel_row_q      <= fch_last_group_o0 ? fch_row_o0 + {{(HVF_ROWOFF_W - 1) {1'b0}}, 1'b1} :
          fch_row_o0;
      fch_rel_group_q    <= fch_last_group_o0 ? {HVF_SBGRP_W{1'b0}} :
          fch_group_o0 + {{(HVF_SBGRP_W - 1) {1'b0}}, 1'b1};
      fch_sb_first_row_q <= fch_first_row_o0;
    end
  end

  // credits of the mask word pool
  wire [HVF_POOLCNT_W-1:0] fch_credit_take = fch_take_o0 ?
      {{(HVF_POOLCNT_W - FCH_B32_W) {1'b0}}, fch_cost_o0} : {HVF_POOLCNT_W{1'b0}};
  wire [HVF_POOLCNT_W-1:0] fch_credit_back = msk_credit_valid ? msk_credit_words :
      {HVF_POOLCNT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_credits_q <= POOL_FULL;
    end else begin
      fch_credits_q <= fch_credits_q - fch_credit_take + fch_credit_back;
    end
  end

  // beat tags, one cycle ahead of the data
  reg fch_valid_o1;
  reg fch_slot_o1;
  reg [HVF_SB_W-1:0] fch_sb_o1;
  reg [HVF_ROWOFF_W-1:0] fch_row_o1;
  reg [HVF_SBGRP_W-1:0] fch_group_o1;
  reg [HVF_GROUP_W-1:0] fch_chgroup_o1;
  reg fch_first_o1;
  reg fch_last_o1;
  reg fch_sb_end_o1;
  reg fch_token_o1;
  reg [HVF_FLAGS_W-1:0] fch_flags_o1;
  reg fch_drop_o1;
  reg fch_job_end_o1;
  reg fch_data_o1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_valid_o1 <= 1'b0;
    end else begin
      fch_valid_o1 <= fch_fire_o0;
    end
  end

  always @(posedge clk) begin
    if (fch_fire_o0) begin
      fch_slot_o1 <= fch_slot_o0;
      fch_sb_o1 <= fch_sb_q[fch_head_q];
      fch_row_o1 <= fch_row_o0;
      fch_group_o1 <= fch_group_o0;
      fch_chgroup_o1 <= fch_chgroup_q[fch_head_q] +
          {{(HVF_GROUP_W - HVF_SBGRP_W) {1'b0}}, fch_group_o0};
      fch_first_o1 <= fch_is_first_o0;
      fch_last_o1 <= fch_is_last_o0;
      fch_sb_end_o1 <= fch_sb_end_o0;
      fch_token_o1 <= fch_token_o0;
      fch_flags_o1 <= fch_flags_acc_q | fch_entry_flags_o0;
      fch_drop_o1 <= fch_job_drop_q | fch_entry_drop_o0;
      fch_job_end_o1 <= fch_sb_end_o0 & fch_job_last_q[fch_head_q];
      fch_data_o1 <= fch_data_o0;
    end
  end

  // tails of the subbands of the beat's job
  wire [HVF_SB_MAX*HVF_WIN_W-1:0] fch_slot_tails_o1 =
      fch_jt_sb_tail[fch_slot_o1*HVF_SB_MAX*HVF_WIN_W+:HVF_SB_MAX*HVF_WIN_W];

  // beat outputs and events
  reg fch_evt_rderr_q;
  reg fch_evt_race_q;
  reg fch_evt_gap_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_bt_valid    <= 1'b0;
      fch_evt_rderr_q <= 1'b0;
      fch_evt_race_q  <= 1'b0;
      fch_evt_gap_q   <= 1'b0;
    end else begin
      fch_bt_valid    <= fch_valid_o1;
      fch_evt_rderr_q <= fch_valid_r4 & fch_err_r4;
      fch_evt_race_q  <= fch_valid_o1 & fch_sb_end_o1 & fch_flags_o1[HVF_FLAG_RACE];
      fch_evt_gap_q   <= fch_valid_o1 & fch_sb_end_o1 & fch_flags_o1[HVF_FLAG_GAP];
    end
  end

  always @(posedge clk) begin
    if (fch_valid_o1) begin
      fch_bt_slot    <= fch_slot_o1;
      fch_bt_sb      <= fch_sb_o1;
      fch_bt_row     <= fch_row_o1;
      fch_bt_group   <= fch_group_o1;
      fch_bt_chgroup <= fch_chgroup_o1;
      fch_bt_first   <= fch_first_o1;
      fch_bt_last    <= fch_last_o1;
      fch_bt_sb_end  <= fch_sb_end_o1;
      fch_bt_token   <= fch_token_o1;
      fch_bt_flags   <= fch_flags_o1;
      fch_bt_drop    <= fch_drop_o1 ? HVF_DROP_GENERATION : HVF_DROP_NONE;
      fch_bt_job_end <= fch_job_end_o1;
      fch_bt_data    <= fch_data_o1 ? fch_ram_rdata : {HVF_BEAT_W{1'b0}};
      fch_bt_tail    <= fch_slot_tails_o1[fch_sb_o1*HVF_WIN_W+:HVF_WIN_W];
    end
  end

  assign fch_evt = ({{(HVF_EVT_W - 1) {1'b0}}, fch_evt_rderr_q} << HVF_EVT_RD_ERROR) |
      ({{(HVF_EVT_W - 1) {1'b0}}, fch_evt_race_q} << HVF_EVT_RACE) |
      ({{(HVF_EVT_W - 1) {1'b0}}, fch_evt_gap_q} << HVF_EVT_GAP);

endmodule
