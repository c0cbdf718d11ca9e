module hvf_ingest_ring (
    clk,
    rst_n,
    cfg_gen_bump,
    rx_tk_push,
    rx_tk_beam,
    rx_tk_gen,
    rx_tk_seq,
    rx_tk_gap,
    rx_tk_gap_first,
    rx_tk_ok,
    rx_tk_start,
    rx_tk_restart,
    rx_tk_bslot,
    rx_tk_rslot,
    rx_lay_depth,
    rx_expected,
    rx_started,
    rx_gen,
    wr_cp_push,
    wr_cp_beam,
    wr_cp_gen,
    wr_cp_seq,
    wr_cp_id,
    wr_cp_err,
    rg_wq_push,
    rg_wq_bslot,
    rg_wq_id,
    rg_wq_fence,
    rg_cp_done,
    wr_gt_beam,
    rg_gt_committed,
    rg_gt_depth,
    rg_fence_pend,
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
    rg_evt
);

  // the shared headers carry more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BUF_ROW_W = 2;
  localparam integer ID_W = 5;
  localparam integer IDX_W = HVF_RANGE_W;
  localparam integer CNT_W = IDX_W + 1;

  // ticket fields
  localparam integer TK_BEAM_LSB = 0;
  localparam integer TK_GEN_LSB = TK_BEAM_LSB + HVF_BEAM_W;
  localparam integer TK_SEQ_LSB = TK_GEN_LSB + HVF_GEN_W;
  localparam integer TK_GAP_LSB = TK_SEQ_LSB + HVF_SEQ_W;
  localparam integer TK_GAPF_LSB = TK_GAP_LSB + 1;
  localparam integer TK_OK_LSB = TK_GAPF_LSB + HVF_SEQ_W;
  localparam integer TK_START_LSB = TK_OK_LSB + 1;
  localparam integer TK_RESTART_LSB = TK_START_LSB + 1;
  localparam integer TK_BSLOT_LSB = TK_RESTART_LSB + 1;
  localparam integer TK_RSLOT_LSB = TK_BSLOT_LSB + BUF_ROW_W;
  localparam integer TK_W = TK_RSLOT_LSB + HVF_DEPTH_W;
  localparam integer TK_DEPTH = 32;
  localparam integer TK_AHEAD = 8;

  // completion fields
  localparam integer CP_BEAM_LSB = 0;
  localparam integer CP_GEN_LSB = CP_BEAM_LSB + HVF_BEAM_W;
  localparam integer CP_SEQ_LSB = CP_GEN_LSB + HVF_GEN_W;
  localparam integer CP_ID_LSB = CP_SEQ_LSB + HVF_SEQ_W;
  localparam integer CP_ERR_LSB = CP_ID_LSB + ID_W;
  localparam integer CP_W = CP_ERR_LSB + 1;
  localparam integer CP_DEPTH = 32;

  localparam [2:0] OP_NONE = 3'd0;
  localparam [2:0] OP_BUMP = 3'd1;
  localparam [2:0] OP_ANN = 3'd2;
  localparam [2:0] OP_TICKET = 3'd3;
  localparam [2:0] OP_COMP = 3'd4;
  localparam [2:0] OP_RETIRE = 3'd5;

  localparam [HVF_RANGE_OP_W-1:0] RANGE_NONE = HVF_RANGE_NONE[HVF_RANGE_OP_W-1:0];
  localparam [HVF_RANGE_OP_W-1:0] RANGE_ADD = HVF_RANGE_ADD[HVF_RANGE_OP_W-1:0];
  localparam [HVF_RANGE_OP_W-1:0] RANGE_RETIRE = HVF_RANGE_RETIRE[HVF_RANGE_OP_W-1:0];

  localparam [HVF_SEQ_W-1:0] SEQ_ONE = 1;
  localparam [HVF_DEPTH_W-1:0] SLOT_ONE = 1;
  localparam [HVF_BEAM_W-1:0] BEAM_ONE = 1;
  localparam [HVF_BEAM_W-1:0] BEAM_LAST = {HVF_BEAM_W{1'b1}};
  localparam [ID_W-1:0] ID_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire cfg_gen_bump;

  // tickets from the receiver
  input wire rx_tk_push;
  input wire [HVF_BEAM_W-1:0] rx_tk_beam;
  input wire [HVF_GEN_W-1:0] rx_tk_gen;
  input wire [HVF_SEQ_W-1:0] rx_tk_seq;
  input wire rx_tk_gap;
  input wire [HVF_SEQ_W-1:0] rx_tk_gap_first;
  input wire rx_tk_ok;
  input wire rx_tk_start;
  input wire rx_tk_restart;
  input wire [BUF_ROW_W-1:0] rx_tk_bslot;
  input wire [HVF_DEPTH_W-1:0] rx_tk_rslot;

  // receiver state, taken at a bump
  input wire [HVF_DEPTH_W-1:0] rx_lay_depth;
  input wire [HVF_BEAMS*HVF_SEQ_W-1:0] rx_expected;
  input wire [HVF_BEAMS-1:0] rx_started;
  input wire [HVF_BEAMS*HVF_GEN_W-1:0] rx_gen;

  // rows whose last write response arrived
  input wire wr_cp_push;
  input wire [HVF_BEAM_W-1:0] wr_cp_beam;
  input wire [HVF_GEN_W-1:0] wr_cp_gen;
  input wire [HVF_SEQ_W-1:0] wr_cp_seq;
  input wire [ID_W-1:0] wr_cp_id;
  input wire wr_cp_err;

  // rows released to the write engine
  output wire rg_wq_push;
  output wire [BUF_ROW_W-1:0] rg_wq_bslot;
  output wire [ID_W-1:0] rg_wq_id;
  output wire rg_wq_fence;
  output wire rg_cp_done;

  // committed pointer of the beam at the head of the write queue
  input wire [HVF_BEAM_W-1:0] wr_gt_beam;
  output wire [HVF_SEQ_W-1:0] rg_gt_committed;
  output wire [HVF_DEPTH_W-1:0] rg_gt_depth;
  output wire rg_fence_pend;

  // ring broadcast
  output wire ing_bc_valid;
  output wire [HVF_BEAM_W-1:0] ing_bc_beam;
  output wire ing_bc_started;
  output wire [HVF_SEQ_W-1:0] ing_bc_issued;
  output wire [HVF_SEQ_W-1:0] ing_bc_committed;
  output wire [HVF_SEQ_W-1:0] ing_bc_oldest;
  output wire [HVF_SEQ_W-1:0] ing_bc_gen_start;
  output wire [HVF_DEPTH_W-1:0] ing_bc_issued_slot;
  output wire [HVF_GEN_W-1:0] ing_bc_gen;
  output wire [HVF_RANGE_OP_W-1:0] ing_bc_range_op;
  output wire [HVF_RANGE_W-1:0] ing_bc_range_idx;
  output wire [HVF_SEQ_W-1:0] ing_bc_range_first;
  output wire [HVF_SEQ_W-1:0] ing_bc_range_last;
  output wire ing_bc_range_clear;
  output wire ing_bump_busy;

  output wire [HVF_EVT_W-1:0] rg_evt;

  integer b;

  // queues
  wire [TK_W-1:0] rg_tk_push_data;
  wire [TK_W-1:0] rg_tk_head;
  wire rg_tk_empty;
  wire rg_tk_deep;
  wire rg_tk_pop;
  wire [CP_W-1:0] rg_cp_push_data;
  wire [CP_W-1:0] rg_cp_head;
  wire rg_cp_empty;
  wire rg_cp_pop;

  assign rg_tk_push_data[TK_BEAM_LSB+:HVF_BEAM_W] = rx_tk_beam;
  assign rg_tk_push_data[TK_GEN_LSB+:HVF_GEN_W] = rx_tk_gen;
  assign rg_tk_push_data[TK_SEQ_LSB+:HVF_SEQ_W] = rx_tk_seq;
  assign rg_tk_push_data[TK_GAP_LSB] = rx_tk_gap;
  assign rg_tk_push_data[TK_GAPF_LSB+:HVF_SEQ_W] = rx_tk_gap_first;
  assign rg_tk_push_data[TK_OK_LSB] = rx_tk_ok;
  assign rg_tk_push_data[TK_START_LSB] = rx_tk_start;
  assign rg_tk_push_data[TK_RESTART_LSB] = rx_tk_restart;
  assign rg_tk_push_data[TK_BSLOT_LSB+:BUF_ROW_W] = rx_tk_bslot;
  assign rg_tk_push_data[TK_RSLOT_LSB+:HVF_DEPTH_W] = rx_tk_rslot;

  assign rg_cp_push_data[CP_BEAM_LSB+:HVF_BEAM_W] = wr_cp_beam;
  assign rg_cp_push_data[CP_GEN_LSB+:HVF_GEN_W] = wr_cp_gen;
  assign rg_cp_push_data[CP_SEQ_LSB+:HVF_SEQ_W] = wr_cp_seq;
  assign rg_cp_push_data[CP_ID_LSB+:ID_W] = wr_cp_id;
  assign rg_cp_push_data[CP_ERR_LSB] = wr_cp_err;

  /* verilator lint_off PINCONNECTEMPTY */
  hvf_fifo #(
      .WIDTH      (TK_W),
      .DEPTH      (TK_DEPTH),
      .AFULL_LEVEL(TK_AHEAD)
  ) u_tk_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (rx_tk_push),
      .push_data  (rg_tk_push_data),
      .pop        (rg_tk_pop),
      .pop_data   (rg_tk_head),
      .full       (),
      .empty      (rg_tk_empty),
      .almost_full(rg_tk_deep),
      .count      ()
  );

  hvf_fifo #(
      .WIDTH(CP_W),
      .DEPTH(CP_DEPTH)
  ) u_cp_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (wr_cp_push),
      .push_data  (rg_cp_push_data),
      .pop        (rg_cp_pop),
      .pop_data   (rg_cp_head),
      .full       (),
      .empty      (rg_cp_empty),
      .almost_full(),
      .count      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [HVF_BEAM_W-1:0] rg_tk_beam = rg_tk_head[TK_BEAM_LSB+:HVF_BEAM_W];
  wire [HVF_GEN_W-1:0] rg_tk_gen = rg_tk_head[TK_GEN_LSB+:HVF_GEN_W];
  wire [HVF_SEQ_W-1:0] rg_tk_seq = rg_tk_head[TK_SEQ_LSB+:HVF_SEQ_W];
  wire rg_tk_gap = rg_tk_head[TK_GAP_LSB];
  wire rg_tk_ok = rg_tk_head[TK_OK_LSB];
  wire rg_tk_restart = rg_tk_head[TK_RESTART_LSB];
  wire [HVF_DEPTH_W-1:0] rg_tk_rslot = rg_tk_head[TK_RSLOT_LSB+:HVF_DEPTH_W];
  wire [HVF_BEAM_W-1:0] rg_cp_beam = rg_cp_head[CP_BEAM_LSB+:HVF_BEAM_W];
  wire [HVF_GEN_W-1:0] rg_cp_gen = rg_cp_head[CP_GEN_LSB+:HVF_GEN_W];
  wire [ID_W-1:0] rg_cp_id = rg_cp_head[CP_ID_LSB+:ID_W];
  wire rg_cp_err = rg_cp_head[CP_ERR_LSB];

  // beam state
  reg [HVF_BEAMS-1:0] rg_started_q;
  reg [HVF_GEN_W-1:0] rg_gen_q[0:HVF_BEAMS-1];
  reg [HVF_SEQ_W-1:0] rg_gen_start_q[0:HVF_BEAMS-1];
  reg [HVF_SEQ_W-1:0] rg_issued_q[0:HVF_BEAMS-1];
  reg [HVF_DEPTH_W-1:0] rg_islot_q[0:HVF_BEAMS-1];
  reg [HVF_SEQ_W-1:0] rg_committed_q[0:HVF_BEAMS-1];
  reg [HVF_SEQ_W-1:0] rg_oldest_q[0:HVF_BEAMS-1];
  reg [HVF_BEAMS-1:0] rg_lpv_q;
  reg [ID_W-1:0] rg_lpid_q[0:HVF_BEAMS-1];

  // per row: the next pending row of the same beam
  reg [(1<<ID_W)-1:0] rg_link_has_q;
  reg [HVF_SEQ_W-1:0] rg_link_seq_q[0:(1<<ID_W)-1];
  reg [ID_W-1:0] rg_id_q;

  // invalid ranges
  wire rg_rt_add;
  wire [HVF_BEAM_W-1:0] rg_rt_add_beam;
  wire [HVF_SEQ_W-1:0] rg_rt_add_last;
  wire [IDX_W-1:0] rg_rt_add_idx;
  wire rg_rt_retire;
  wire [IDX_W-1:0] rg_rt_retire_idx;
  wire rg_rt_doom_beam_en;
  wire rg_rt_doom_all;
  wire rg_rt_clear;
  wire [HVF_BEAMS*HVF_SEQ_W-1:0] rg_oldest_flat;
  wire [IDX_W-1:0] rg_rt_rd_idx;
  wire [HVF_BEAM_W-1:0] rg_rt_rd_beam;
  wire [HVF_SEQ_W-1:0] rg_rt_rd_last;
  wire rg_rt_rd_doomed;
  wire [CNT_W-1:0] rg_rt_free_cnt;
  wire rg_rt_dead_any;
  wire [IDX_W-1:0] rg_rt_dead_idx;
  wire [IDX_W-1:0] rg_rt_oldest_idx;

  genvar beam;
  generate
    for (beam = 0; beam < HVF_BEAMS; beam = beam + 1) begin : g_oldest
      assign rg_oldest_flat[beam*HVF_SEQ_W+:HVF_SEQ_W] = rg_oldest_q[beam];
    end
  endgenerate

  // stage b signals used by stage a
  reg [2:0] rg_op_b;
  reg [HVF_BEAM_W-1:0] rg_beam_b;
  wire rg_wr_b;
  wire [HVF_GEN_W-1:0] rg_nx_gen;
  wire rg_nx_started;
  wire rg_link_wr_b;
  wire [ID_W-1:0] rg_link_id_b;
  reg [HVF_SEQ_W-1:0] rg_seq_b;
  reg [IDX_W-1:0] rg_rt_idx_b;

  // stage a: pick one operation
  reg rg_bubble_q;
  reg rg_ann_q;
  reg [HVF_BEAM_W-1:0] rg_ann_beam_q;
  reg rg_drain_q;

  wire rg_a_tk_fwd = rg_wr_b & (rg_beam_b == rg_tk_beam);
  wire [HVF_GEN_W-1:0] rg_a_tk_gen = rg_a_tk_fwd ? rg_nx_gen : rg_gen_q[rg_tk_beam];
  wire rg_a_tk_cur = rg_tk_gen == (rg_a_tk_gen + {{(HVF_GEN_W - 1) {1'b0}}, rg_tk_restart});
  wire rg_a_tk_add = rg_a_tk_cur & (rg_tk_gap | ~rg_tk_ok);

  wire rg_a_cp_fwd = rg_wr_b & (rg_beam_b == rg_cp_beam);
  wire [HVF_GEN_W-1:0] rg_a_cp_gen = rg_a_cp_fwd ? rg_nx_gen : rg_gen_q[rg_cp_beam];
  wire rg_a_cp_started = rg_a_cp_fwd ? rg_nx_started : rg_started_q[rg_cp_beam];
  wire rg_a_cp_add = rg_a_cp_started & (rg_cp_gen == rg_a_cp_gen) & rg_cp_err;

  // free entries once stage b has acted
  wire [CNT_W:0] rg_a_free = {1'b0, rg_rt_free_cnt} + {{CNT_W{1'b0}}, rg_rt_retire} -
      {{CNT_W{1'b0}}, rg_rt_add};
  wire rg_a_room = rg_rt_clear | (rg_a_free != {(CNT_W + 1) {1'b0}});
  wire rg_a_dead_ok = rg_rt_dead_any & ~rg_rt_clear &
      ~(rg_rt_retire & (rg_rt_retire_idx == rg_rt_dead_idx));

  // tickets go ahead of completions while a bump waits for them, to bound the hold, and once
  // eight wait, because failed rows that meet a full range table can take every cycle. the
  // completion queue cannot overflow, as the write engine keeps at most 28 rows in flight.
  wire rg_a_tk_first = (rg_drain_q | rg_tk_deep) & ~rg_tk_empty;

  reg [2:0] rg_a_op;
  reg [HVF_BEAM_W-1:0] rg_a_beam;
  reg rg_a_tk_pop;
  reg rg_a_cp_pop;

  always @(*) begin
    rg_a_op = OP_NONE;
    rg_a_tk_pop = 1'b0;
    rg_a_cp_pop = 1'b0;
    if (cfg_gen_bump) begin
      rg_a_op = OP_BUMP;
    end else if (rg_bubble_q) begin
      rg_a_op = OP_NONE;
    end else if (rg_ann_q) begin
      rg_a_op = OP_ANN;
    end else if (!rg_cp_empty && !rg_a_tk_first) begin
      if (rg_a_cp_add && !rg_a_room) begin
        rg_a_op = OP_RETIRE;
      end else begin
        rg_a_op = OP_COMP;
        rg_a_cp_pop = 1'b1;
      end
    end else if (!rg_tk_empty) begin
      if (rg_a_tk_add && !rg_a_room) begin
        rg_a_op = OP_RETIRE;
      end else begin
        rg_a_op = OP_TICKET;
        rg_a_tk_pop = 1'b1;
      end
    end else if (rg_a_dead_ok) begin
      rg_a_op = OP_RETIRE;
    end
  end

  // a dead entry goes first; the oldest only when none is dead
  assign rg_rt_rd_idx = rg_rt_dead_any ? rg_rt_dead_idx : rg_rt_oldest_idx;

  always @(*) begin
    case (rg_a_op)
      OP_ANN: rg_a_beam = rg_ann_beam_q;
      OP_COMP: rg_a_beam = rg_cp_beam;
      OP_TICKET: rg_a_beam = rg_tk_beam;
      OP_RETIRE: rg_a_beam = rg_rt_rd_beam;
      default: rg_a_beam = {HVF_BEAM_W{1'b0}};
    endcase
  end

  assign rg_tk_pop = rg_a_tk_pop;
  assign rg_cp_pop = rg_a_cp_pop;

  wire rg_a_link_fwd = rg_link_wr_b & (rg_link_id_b == rg_cp_id);

  // stage b registers
  reg rg_fwd_b;
  reg rg_started_b;
  reg [HVF_GEN_W-1:0] rg_gen_b;
  reg [HVF_SEQ_W-1:0] rg_gen_start_b;
  reg [HVF_SEQ_W-1:0] rg_issued_b;
  reg [HVF_DEPTH_W-1:0] rg_islot_b;
  reg [HVF_SEQ_W-1:0] rg_committed_b;
  reg [HVF_SEQ_W-1:0] rg_oldest_b;
  reg rg_lpv_b;
  reg [ID_W-1:0] rg_lpid_b;
  reg [HVF_GEN_W-1:0] rg_rgen_b;
  reg [HVF_SEQ_W-1:0] rg_seq_p1_b;
  reg [HVF_SEQ_W-1:0] rg_seq_m1_b;
  reg [HVF_SEQ_W-1:0] rg_lap_b;
  reg [HVF_DEPTH_W-1:0] rg_islot_next_b;
  reg rg_gap_b;
  reg [HVF_SEQ_W-1:0] rg_gap_first_b;
  reg rg_ok_b;
  reg rg_start_b;
  reg rg_restart_b;
  reg [BUF_ROW_W-1:0] rg_bslot_b;
  reg rg_err_b;
  reg rg_has_next_b;
  reg [HVF_SEQ_W-1:0] rg_next_seq_b;
  reg [HVF_SEQ_W-1:0] rg_last1_b;
  reg rg_move_b;

  wire [HVF_DEPTH_W-1:0] rg_a_islot_inc = rg_tk_rslot + SLOT_ONE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_op_b   <= OP_NONE;
      rg_fwd_b  <= 1'b0;
      rg_beam_b <= {HVF_BEAM_W{1'b0}};
    end else begin
      rg_op_b   <= rg_a_op;
      rg_fwd_b  <= rg_wr_b & (rg_beam_b == rg_a_beam);
      rg_beam_b <= rg_a_beam;
    end
  end

  always @(posedge clk) begin
    rg_started_b   <= rg_started_q[rg_a_beam];
    rg_gen_b       <= rg_gen_q[rg_a_beam];
    rg_gen_start_b <= rg_gen_start_q[rg_a_beam];
    rg_issued_b    <= rg_issued_q[rg_a_beam];
    rg_islot_b     <= rg_islot_q[rg_a_beam];
    rg_committed_b <= rg_committed_q[rg_a_beam];
    rg_oldest_b    <= rg_oldest_q[rg_a_beam];
    rg_lpv_b       <= rg_lpv_q[rg_a_beam];
    rg_lpid_b      <= rg_lpid_q[rg_a_beam];
    if (rg_a_op == OP_TICKET) begin
      rg_rgen_b       <= rg_tk_gen;
      rg_seq_b        <= rg_tk_seq;
      rg_seq_p1_b     <= rg_tk_seq + SEQ_ONE;
      rg_seq_m1_b     <= rg_tk_seq - SEQ_ONE;
      rg_lap_b        <= rg_tk_seq + SEQ_ONE - {{(HVF_SEQ_W - HVF_DEPTH_W) {1'b0}}, rx_lay_depth};
      rg_islot_next_b <= (rg_a_islot_inc == rx_lay_depth) ? {HVF_DEPTH_W{1'b0}} : rg_a_islot_inc;
      rg_gap_b        <= rg_tk_gap;
      rg_gap_first_b  <= rg_tk_head[TK_GAPF_LSB+:HVF_SEQ_W];
      rg_ok_b         <= rg_tk_ok;
      rg_start_b      <= rg_tk_head[TK_START_LSB];
      rg_restart_b    <= rg_tk_restart;
      rg_bslot_b      <= rg_tk_head[TK_BSLOT_LSB+:BUF_ROW_W];
    end
    if (rg_a_op == OP_COMP) begin
      rg_rgen_b     <= rg_cp_gen;
      rg_seq_b      <= rg_cp_head[CP_SEQ_LSB+:HVF_SEQ_W];
      rg_err_b      <= rg_cp_err;
      rg_has_next_b <= rg_a_link_fwd | rg_link_has_q[rg_cp_id];
      rg_next_seq_b <= rg_a_link_fwd ? rg_seq_b : rg_link_seq_q[rg_cp_id];
    end
    if (rg_a_op == OP_RETIRE) begin
      rg_rt_idx_b <= rg_rt_rd_idx;
      rg_last1_b  <= rg_rt_rd_last + SEQ_ONE;
      // an entry of a beam restarting in stage b is doomed already, though not yet marked
      rg_move_b   <= ~rg_rt_rd_doomed & ~(rg_rt_doom_beam_en & (rg_beam_b == rg_rt_rd_beam));
    end
  end

  // stage b: the beam's state after the previous operation
  reg rg_lw_started;
  reg [HVF_GEN_W-1:0] rg_lw_gen;
  reg [HVF_SEQ_W-1:0] rg_lw_gen_start;
  reg [HVF_SEQ_W-1:0] rg_lw_issued;
  reg [HVF_DEPTH_W-1:0] rg_lw_islot;
  reg [HVF_SEQ_W-1:0] rg_lw_committed;
  reg [HVF_SEQ_W-1:0] rg_lw_oldest;
  reg rg_lw_lpv;
  reg [ID_W-1:0] rg_lw_lpid;

  wire rg_fs_started = rg_fwd_b ? rg_lw_started : rg_started_b;
  wire [HVF_GEN_W-1:0] rg_fs_gen = rg_fwd_b ? rg_lw_gen : rg_gen_b;
  wire [HVF_SEQ_W-1:0] rg_fs_gen_start = rg_fwd_b ? rg_lw_gen_start : rg_gen_start_b;
  wire [HVF_SEQ_W-1:0] rg_fs_issued = rg_fwd_b ? rg_lw_issued : rg_issued_b;
  wire [HVF_DEPTH_W-1:0] rg_fs_islot = rg_fwd_b ? rg_lw_islot : rg_islot_b;
  wire [HVF_SEQ_W-1:0] rg_fs_committed = rg_fwd_b ? rg_lw_committed : rg_committed_b;
  wire [HVF_SEQ_W-1:0] rg_fs_oldest = rg_fwd_b ? rg_lw_oldest : rg_oldest_b;
  wire rg_fs_lpv = rg_fwd_b ? rg_lw_lpv : rg_lpv_b;
  wire [ID_W-1:0] rg_fs_lpid = rg_fwd_b ? rg_lw_lpid : rg_lpid_b;

  wire rg_is_tk = rg_op_b == OP_TICKET;
  wire rg_is_cp = rg_op_b == OP_COMP;
  wire rg_is_rt = rg_op_b == OP_RETIRE;
  wire rg_is_ann = rg_op_b == OP_ANN;
  wire rg_is_bump = rg_op_b == OP_BUMP;

  // ticket
  wire rg_tk_cur_b = rg_rgen_b == (rg_fs_gen + {{(HVF_GEN_W - 1) {1'b0}}, rg_restart_b});
  wire rg_tk_new_b = rg_start_b | rg_restart_b;
  wire [HVF_SEQ_W-1:0] rg_tk_oldest_p = rg_tk_new_b ? rg_seq_b : rg_fs_oldest;
  wire [HVF_SEQ_W-1:0] rg_tk_lap_diff = rg_lap_b - rg_tk_oldest_p;
  wire rg_tk_lap_newer = ~rg_tk_lap_diff[HVF_SEQ_W-1] & (rg_tk_lap_diff != {HVF_SEQ_W{1'b0}});
  wire rg_tk_lpv_p = ~rg_tk_new_b & rg_fs_lpv;
  wire rg_tk_fire = rg_is_tk & rg_tk_cur_b;

  // completion
  wire rg_cp_fire = rg_is_cp & rg_fs_started & (rg_rgen_b == rg_fs_gen);

  // retirement
  wire [HVF_SEQ_W-1:0] rg_rt_diff = rg_last1_b - rg_fs_oldest;
  wire rg_rt_newer = rg_move_b & ~rg_rt_diff[HVF_SEQ_W-1] & (rg_rt_diff != {HVF_SEQ_W{1'b0}});

  reg rg_nx_started_r;
  reg [HVF_GEN_W-1:0] rg_nx_gen_r;
  reg [HVF_SEQ_W-1:0] rg_nx_gen_start;
  reg [HVF_SEQ_W-1:0] rg_nx_issued;
  reg [HVF_DEPTH_W-1:0] rg_nx_islot;
  reg [HVF_SEQ_W-1:0] rg_nx_committed;
  reg [HVF_SEQ_W-1:0] rg_nx_oldest;
  reg rg_nx_lpv;
  reg [ID_W-1:0] rg_nx_lpid;
  reg [HVF_SEQ_W-1:0] rg_add_first;
  reg [HVF_SEQ_W-1:0] rg_add_last;

  always @(*) begin
    rg_nx_started_r = rg_fs_started;
    rg_nx_gen_r     = rg_fs_gen;
    rg_nx_gen_start = rg_fs_gen_start;
    rg_nx_issued    = rg_fs_issued;
    rg_nx_islot     = rg_fs_islot;
    rg_nx_committed = rg_fs_committed;
    rg_nx_oldest    = rg_fs_oldest;
    rg_nx_lpv       = rg_fs_lpv;
    rg_nx_lpid      = rg_fs_lpid;
    rg_add_first    = rg_seq_b;
    rg_add_last     = rg_seq_b;
    if (rg_is_tk) begin
      rg_nx_started_r = 1'b1;
      rg_nx_gen_r     = rg_rgen_b;
      rg_nx_gen_start = rg_tk_new_b ? rg_seq_b : rg_fs_gen_start;
      rg_nx_issued    = rg_seq_p1_b;
      rg_nx_islot     = rg_islot_next_b;
      rg_nx_oldest    = rg_tk_lap_newer ? rg_lap_b : rg_tk_oldest_p;
      if (!rg_tk_lpv_p) begin
        rg_nx_committed = rg_ok_b ? rg_seq_b : rg_seq_p1_b;
      end
      rg_nx_lpv  = rg_tk_lpv_p | rg_ok_b;
      rg_nx_lpid = rg_ok_b ? rg_id_q : rg_fs_lpid;
      if (rg_gap_b) begin
        rg_add_first = rg_gap_first_b;
      end
      if (rg_ok_b) begin
        rg_add_last = rg_seq_m1_b;
      end
    end
    if (rg_is_cp) begin
      rg_nx_committed = rg_has_next_b ? rg_next_seq_b : rg_fs_issued;
      rg_nx_lpv = rg_has_next_b & rg_fs_lpv;
    end
    if (rg_is_rt && rg_rt_newer) begin
      rg_nx_oldest = rg_last1_b;
    end
  end

  assign rg_wr_b = rg_tk_fire | rg_cp_fire | rg_is_rt;
  assign rg_nx_gen = rg_nx_gen_r;
  assign rg_nx_started = rg_nx_started_r;

  assign rg_rt_add = (rg_tk_fire & (rg_gap_b | ~rg_ok_b)) | (rg_cp_fire & rg_err_b);
  assign rg_rt_add_beam = rg_beam_b;
  assign rg_rt_add_last = rg_add_last;
  assign rg_rt_retire = rg_is_rt;
  assign rg_rt_retire_idx = rg_rt_idx_b;
  assign rg_rt_doom_beam_en = rg_tk_fire & rg_restart_b;
  assign rg_rt_doom_all = rg_is_bump;

  // the last announcement of a bump retires every range with it; no range is added meanwhile,
  // so the table then holds only entries of the old generation
  assign rg_rt_clear = rg_is_ann & (rg_beam_b == BEAM_LAST);

  assign rg_link_wr_b = rg_tk_fire & rg_tk_lpv_p & rg_ok_b;
  assign rg_link_id_b = rg_fs_lpid;

  wire rg_alloc_b = rg_is_tk & rg_ok_b;

  // state write; a bump sets every beam from the receiver's view
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_started_q <= {HVF_BEAMS{1'b0}};
      rg_lpv_q     <= {HVF_BEAMS{1'b0}};
      for (b = 0; b < HVF_BEAMS; b = b + 1) begin
        rg_gen_q[b]       <= {HVF_GEN_W{1'b0}};
        rg_gen_start_q[b] <= {HVF_SEQ_W{1'b0}};
        rg_issued_q[b]    <= {HVF_SEQ_W{1'b0}};
        rg_islot_q[b]     <= {HVF_DEPTH_W{1'b0}};
        rg_committed_q[b] <= {HVF_SEQ_W{1'b0}};
        rg_oldest_q[b]    <= {HVF_SEQ_W{1'b0}};
        rg_lpid_q[b]      <= {ID_W{1'b0}};
      end
    end else begin
      for (b = 0; b < HVF_BEAMS; b = b + 1) begin
        if (rg_is_bump) begin
          rg_started_q[b]   <= rx_started[b];
          rg_gen_q[b]       <= rx_gen[b*HVF_GEN_W+:HVF_GEN_W];
          rg_gen_start_q[b] <= rx_expected[b*HVF_SEQ_W+:HVF_SEQ_W];
          rg_issued_q[b]    <= rx_expected[b*HVF_SEQ_W+:HVF_SEQ_W];
          rg_islot_q[b]     <= {HVF_DEPTH_W{1'b0}};
          rg_committed_q[b] <= rx_expected[b*HVF_SEQ_W+:HVF_SEQ_W];
          rg_oldest_q[b]    <= rx_expected[b*HVF_SEQ_W+:HVF_SEQ_W];
          rg_lpv_q[b]       <= 1'b0;
        end else if (rg_wr_b && rg_beam_b == b[HVF_BEAM_W-1:0]) begin
          rg_started_q[b]   <= rg_nx_started_r;
          rg_gen_q[b]       <= rg_nx_gen_r;
          rg_gen_start_q[b] <= rg_nx_gen_start;
          rg_issued_q[b]    <= rg_nx_issued;
          rg_islot_q[b]     <= rg_nx_islot;
          rg_committed_q[b] <= rg_nx_committed;
          rg_oldest_q[b]    <= rg_nx_oldest;
          rg_lpv_q[b]       <= rg_nx_lpv;
          rg_lpid_q[b]      <= rg_nx_lpid;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rg_wr_b) begin
      rg_lw_started   <= rg_nx_started_r;
      rg_lw_gen       <= rg_nx_gen_r;
      rg_lw_gen_start <= rg_nx_gen_start;
      rg_lw_issued    <= rg_nx_issued;
      rg_lw_islot     <= rg_nx_islot;
      rg_lw_committed <= rg_nx_committed;
      rg_lw_oldest    <= rg_nx_oldest;
      rg_lw_lpv       <= rg_nx_lpv;
      rg_lw_lpid      <= rg_nx_lpid;
    end
  end

  // row ids and links
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_id_q       <= {ID_W{1'b0}};
      rg_link_has_q <= {(1 << ID_W) {1'b0}};
    end else begin
      if (rg_alloc_b) begin
        rg_id_q <= rg_id_q + ID_ONE;
      end
      for (b = 0; b < (1 << ID_W); b = b + 1) begin
        if (rg_link_wr_b && rg_link_id_b == b[ID_W-1:0]) begin
          rg_link_has_q[b] <= 1'b1;
        end else if (rg_alloc_b && rg_id_q == b[ID_W-1:0]) begin
          rg_link_has_q[b] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rg_link_wr_b) begin
      rg_link_seq_q[rg_link_id_b] <= rg_seq_b;
    end
  end

  // invalid-range table
  /* verilator lint_off PINCONNECTEMPTY */
  hvf_ingest_ranges u_ranges (
      .clk            (clk),
      .rst_n          (rst_n),
      .rt_add         (rg_rt_add),
      .rt_add_beam    (rg_rt_add_beam),
      .rt_add_last    (rg_rt_add_last),
      .rt_add_idx     (rg_rt_add_idx),
      .rt_retire      (rg_rt_retire),
      .rt_retire_idx  (rg_rt_retire_idx),
      .rt_doom_beam_en(rg_rt_doom_beam_en),
      .rt_doom_beam   (rg_beam_b),
      .rt_doom_all    (rg_rt_doom_all),
      .rt_clear       (rg_rt_clear),
      .rt_oldest_flat (rg_oldest_flat),
      .rt_rd_idx      (rg_rt_rd_idx),
      .rt_rd_beam     (rg_rt_rd_beam),
      .rt_rd_last     (rg_rt_rd_last),
      .rt_rd_doomed   (rg_rt_rd_doomed),
      .rt_free_cnt    (rg_rt_free_cnt),
      .rt_dead_any    (rg_rt_dead_any),
      .rt_dead_idx    (rg_rt_dead_idx),
      .rt_oldest_idx  (rg_rt_oldest_idx),
      .rt_valid       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // bump sequencing
  wire rg_ann_last = (rg_a_op == OP_ANN) & (rg_ann_beam_q == BEAM_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_bubble_q   <= 1'b0;
      rg_ann_q      <= 1'b0;
      rg_ann_beam_q <= {HVF_BEAM_W{1'b0}};
      rg_drain_q    <= 1'b0;
    end else begin
      rg_bubble_q <= rg_a_op == OP_BUMP;
      if (rg_a_op == OP_BUMP) begin
        rg_ann_q      <= 1'b1;
        rg_ann_beam_q <= {HVF_BEAM_W{1'b0}};
      end else if (rg_a_op == OP_ANN) begin
        rg_ann_q      <= ~rg_ann_last;
        rg_ann_beam_q <= rg_ann_beam_q + BEAM_ONE;
      end
      rg_drain_q <= (rg_ann_last | rg_drain_q) & ~rg_tk_empty & (rg_a_op != OP_BUMP);
    end
  end

  // broadcast
  wire rg_bc_fire = rg_tk_fire | rg_cp_fire | rg_is_rt | rg_is_ann;

  reg rg_bc_valid_q;
  reg rg_bc_ann_q;
  reg rg_bc_clear_q;
  reg [HVF_BEAM_W-1:0] rg_bc_beam_q;
  reg rg_bc_started_q;
  reg [HVF_SEQ_W-1:0] rg_bc_issued_q;
  reg [HVF_SEQ_W-1:0] rg_bc_committed_q;
  reg [HVF_SEQ_W-1:0] rg_bc_oldest_q;
  reg [HVF_SEQ_W-1:0] rg_bc_gen_start_q;
  reg [HVF_DEPTH_W-1:0] rg_bc_islot_q;
  reg [HVF_GEN_W-1:0] rg_bc_gen_q;
  reg [HVF_RANGE_OP_W-1:0] rg_bc_op_q;
  reg [IDX_W-1:0] rg_bc_idx_q;
  reg [HVF_SEQ_W-1:0] rg_bc_first_q;
  reg [HVF_SEQ_W-1:0] rg_bc_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_bc_valid_q <= 1'b0;
      rg_bc_ann_q   <= 1'b0;
      rg_bc_clear_q <= 1'b0;
      rg_bc_beam_q  <= {HVF_BEAM_W{1'b0}};
      rg_bc_op_q    <= RANGE_NONE;
      rg_bc_idx_q   <= {IDX_W{1'b0}};
    end else begin
      rg_bc_valid_q <= rg_bc_fire;
      rg_bc_ann_q   <= rg_is_ann;
      rg_bc_clear_q <= rg_rt_clear;
      if (rg_bc_fire) begin
        rg_bc_beam_q <= rg_beam_b;
        if (rg_rt_add) begin
          rg_bc_op_q  <= RANGE_ADD;
          rg_bc_idx_q <= rg_rt_add_idx;
        end else if (rg_is_rt) begin
          rg_bc_op_q  <= RANGE_RETIRE;
          rg_bc_idx_q <= rg_rt_idx_b;
        end else begin
          rg_bc_op_q  <= RANGE_NONE;
          rg_bc_idx_q <= {IDX_W{1'b0}};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rg_bc_fire) begin
      rg_bc_started_q   <= rg_nx_started_r;
      rg_bc_issued_q    <= rg_nx_issued;
      rg_bc_committed_q <= rg_nx_committed;
      rg_bc_oldest_q    <= rg_nx_oldest;
      rg_bc_gen_start_q <= rg_nx_gen_start;
      rg_bc_islot_q     <= rg_nx_islot;
      rg_bc_gen_q       <= rg_nx_gen_r;
      rg_bc_first_q     <= rg_add_first;
      rg_bc_last_q      <= rg_add_last;
    end
  end

  assign ing_bc_valid = rg_bc_valid_q;
  assign ing_bc_beam = rg_bc_beam_q;
  assign ing_bc_started = rg_bc_started_q;
  assign ing_bc_issued = rg_bc_issued_q;
  assign ing_bc_committed = rg_bc_committed_q;
  assign ing_bc_oldest = rg_bc_oldest_q;
  assign ing_bc_gen_start = rg_bc_gen_start_q;
  assign ing_bc_issued_slot = rg_bc_islot_q;
  assign ing_bc_gen = rg_bc_gen_q;
  assign ing_bc_range_op = rg_bc_op_q;
  assign ing_bc_range_idx = rg_bc_idx_q;
  assign ing_bc_range_first = rg_bc_first_q;
  assign ing_bc_range_last = rg_bc_last_q;
  assign ing_bc_range_clear = rg_bc_clear_q;

  // admissions wait until the last announcement is out and the tickets held by it are done
  assign ing_bump_busy = rg_bubble_q | rg_ann_q | rg_is_ann | rg_bc_ann_q | rg_drain_q;

  // write fence until the first current row after a generation change
  reg  rg_fence_pend_q;
  wire rg_fence_evt = rg_is_bump | (rg_tk_fire & rg_restart_b);
  wire rg_fence_any = rg_fence_pend_q | rg_fence_evt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_fence_pend_q <= 1'b0;
    end else begin
      rg_fence_pend_q <= rg_fence_any & ~(rg_alloc_b & rg_tk_fire);
    end
  end

  // committed pointer and depth for the slot gate
  reg [HVF_DEPTH_W-1:0] rg_lay_depth_q;
  reg [  HVF_SEQ_W-1:0] rg_gt_committed_q;
  reg [HVF_DEPTH_W-1:0] rg_gt_depth_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_lay_depth_q <= {HVF_DEPTH_W{1'b0}};
    end else if (rg_is_bump) begin
      rg_lay_depth_q <= rx_lay_depth;
    end
  end

  always @(posedge clk) begin
    rg_gt_committed_q <= rg_committed_q[wr_gt_beam];
    rg_gt_depth_q     <= rg_lay_depth_q;
  end

  assign rg_gt_committed = rg_gt_committed_q;
  assign rg_gt_depth = rg_gt_depth_q;
  assign rg_fence_pend = rg_fence_pend_q;

  // write engine hand-off
  assign rg_wq_push = rg_alloc_b;
  assign rg_wq_bslot = rg_bslot_b;
  assign rg_wq_id = rg_id_q;
  assign rg_wq_fence = rg_alloc_b & rg_tk_fire & rg_fence_any;
  assign rg_cp_done = rg_is_cp;

  // events
  reg [HVF_EVT_W-1:0] rg_evt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_evt_q <= {HVF_EVT_W{1'b0}};
    end else begin
      rg_evt_q <= {HVF_EVT_W{1'b0}};
      rg_evt_q[HVF_EVT_ROW_INVALID] <= rg_rt_add;
    end
  end

  assign rg_evt = rg_evt_q;

endmodule
