module hvf_cfg_epoch (
    clk,
    rst_n,
    sw_req,
    bank_written,
    bank_consistent,
    bank_layout,
    bank_settling,
    geo_written,
    ingest_rise,
    cnd_ref_take,
    out_ref_release,
    out_ref_bank,
    ing_bump_busy,
    active_valid,
    active_bank,
    active_epoch,
    bank_epoch,
    bank_refs,
    bank_free,
    draining,
    cfg_gen_bump,
    cfg_intake_hold,
    evt_switch_refused,
    evt_switch_done,
    evt_gen_bump
);

  `include "hvf_params.vh"
  `include "hvf_defs.vh"

  localparam integer BANKS = 2;
  localparam integer REFS_W = 16;
  localparam integer LAYOUT_W = 40;

  localparam [REFS_W-1:0] REFS_ONE = 1;
  localparam [REFS_W-1:0] REFS_TWO = 2;
  localparam [HVF_EPOCH_W-1:0] EPOCH_FIRST = 1;
  localparam [HVF_EPOCH_W-1:0] EPOCH_LAST = {HVF_EPOCH_W{1'b1}};

  // bump sequencing
  localparam [1:0] BUMP_IDLE = 2'd0;
  localparam [1:0] BUMP_ARMED = 2'd1;
  localparam [1:0] BUMP_BUSY = 2'd2;
  localparam [1:0] BUMP_TAIL = 2'd3;
  localparam integer BUMP_CNT_W = 3;
  localparam [BUMP_CNT_W-1:0] ARM_LIMIT = 3'd4;
  localparam [BUMP_CNT_W-1:0] TAIL_CYCLES = 3'd2;
  localparam [BUMP_CNT_W-1:0] BUMP_CNT_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire sw_req;
  input wire [BANKS-1:0] bank_written;
  input wire [BANKS-1:0] bank_consistent;
  input wire [BANKS*LAYOUT_W-1:0] bank_layout;
  input wire [BANKS-1:0] bank_settling;
  input wire geo_written;
  input wire ingest_rise;
  input wire cnd_ref_take;
  input wire out_ref_release;
  input wire out_ref_bank;
  input wire ing_bump_busy;
  output wire active_valid;
  output wire active_bank;
  output wire [HVF_EPOCH_W-1:0] active_epoch;
  output wire [BANKS*HVF_EPOCH_W-1:0] bank_epoch;
  output wire [BANKS*REFS_W-1:0] bank_refs;
  output wire [BANKS-1:0] bank_free;
  output wire draining;
  output wire cfg_gen_bump;
  output wire cfg_intake_hold;
  output wire evt_switch_refused;
  output wire evt_switch_done;
  output wire evt_gen_bump;

  reg                       ep_active_valid_q;
  reg                       ep_active_bank_q;
  reg     [HVF_EPOCH_W-1:0] ep_last_epoch_q;
  reg     [HVF_EPOCH_W-1:0] ep_bank_epoch_q      [0:BANKS-1];
  reg     [   LAYOUT_W-1:0] ep_layout_q;
  reg     [     REFS_W-1:0] ep_refs_q            [0:BANKS-1];
  reg     [      BANKS-1:0] ep_refs_zero_q;
  reg     [      BANKS-1:0] ep_refs_one_q;
  reg                       ep_done_pending_q;
  reg                       ep_geo_dirty_q;
  reg                       ep_bump_pending_q;
  reg     [            1:0] ep_bump_state_q;
  reg     [ BUMP_CNT_W-1:0] ep_bump_cnt_q;
  reg                       ep_gen_bump_q;
  reg                       ep_hold_q;
  reg                       ep_evt_refused_q;
  reg                       ep_evt_done_q;

  reg     [     REFS_W-1:0] ep_refs_next         [0:BANKS-1];
  reg     [      BANKS-1:0] ep_take;
  reg     [      BANKS-1:0] ep_release;
  reg     [      BANKS-1:0] ep_free;
  reg     [      BANKS-1:0] ep_zero_next;
  reg     [      BANKS-1:0] ep_one_next;
  reg     [            1:0] ep_bump_state_next;
  reg     [ BUMP_CNT_W-1:0] ep_bump_cnt_next;
  reg                       ep_bump_pending_next;
  reg                       ep_gen_bump_next;

  integer                   bank;

  // reference counts, a retirement applied before a switch in the same cycle.
  // The take comes from the candidate port in its acceptance cycle, so the zero
  // and one flags of each outcome are formed from the registered count and only
  // selected by the take and the release.
  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      ep_take[bank] = cnd_ref_take & ep_active_valid_q & (ep_active_bank_q == bank[0]);
      ep_release[bank] = out_ref_release & (out_ref_bank == bank[0]);
      case ({
        ep_take[bank], ep_release[bank]
      })
        2'b10: begin
          ep_refs_next[bank] = ep_refs_q[bank] + REFS_ONE;
          ep_free[bank] = 1'b0;
          ep_zero_next[bank] = (ep_refs_q[bank] == {REFS_W{1'b1}});
          ep_one_next[bank] = ep_refs_zero_q[bank];
        end
        2'b01: begin
          ep_refs_next[bank] = ep_refs_q[bank] - REFS_ONE;
          ep_free[bank] = ep_refs_one_q[bank];
          ep_zero_next[bank] = ep_refs_one_q[bank];
          ep_one_next[bank] = (ep_refs_q[bank] == REFS_TWO);
        end
        default: begin
          ep_refs_next[bank] = ep_refs_q[bank];
          ep_free[bank] = ep_refs_zero_q[bank];
          ep_zero_next[bank] = ep_refs_zero_q[bank];
          ep_one_next[bank] = ep_refs_one_q[bank];
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        ep_refs_q[bank] <= {REFS_W{1'b0}};
      end
      ep_refs_zero_q <= {BANKS{1'b1}};
      ep_refs_one_q  <= {BANKS{1'b0}};
    end else begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        ep_refs_q[bank] <= ep_refs_next[bank];
        ep_refs_zero_q[bank] <= ep_zero_next[bank];
        ep_refs_one_q[bank] <= ep_one_next[bank];
      end
    end
  end

  // switch decision
  wire ep_target = ~ep_active_bank_q;
  wire [LAYOUT_W-1:0] ep_target_layout = bank_layout[ep_target*LAYOUT_W+:LAYOUT_W];
  wire ep_settled = ~bank_settling[ep_target];
  wire ep_accept = sw_req & ep_settled & bank_written[ep_target] & bank_consistent[ep_target] &
      ep_free[ep_target] & ~ep_hold_q;
  wire ep_refuse = sw_req & ~ep_accept;
  wire ep_layout_change = (ep_target_layout != ep_layout_q);
  wire [HVF_EPOCH_W-1:0] ep_next_epoch = (ep_last_epoch_q == EPOCH_LAST) ? EPOCH_FIRST :
      ep_last_epoch_q + EPOCH_FIRST;

  // the old bank is the inactive one once a switch has been made
  wire ep_done_now = ep_done_pending_q & ep_free[~ep_active_bank_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ep_active_valid_q <= 1'b0;
      ep_active_bank_q  <= 1'b1;
      ep_last_epoch_q   <= {HVF_EPOCH_W{1'b0}};
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        ep_bank_epoch_q[bank] <= {HVF_EPOCH_W{1'b0}};
      end
      ep_layout_q       <= {LAYOUT_W{1'b0}};
      ep_done_pending_q <= 1'b0;
      ep_evt_refused_q  <= 1'b0;
      ep_evt_done_q     <= 1'b0;
    end else begin
      if (ep_accept) begin
        ep_active_valid_q <= 1'b1;
        ep_active_bank_q <= ep_target;
        ep_last_epoch_q <= ep_next_epoch;
        ep_bank_epoch_q[ep_target] <= ep_next_epoch;
        ep_layout_q <= ep_target_layout;
      end
      ep_done_pending_q <= ep_accept | (ep_done_pending_q & ~ep_done_now);
      ep_evt_refused_q  <= ep_refuse;
      ep_evt_done_q     <= ep_done_now;
    end
  end

  // generation bump requests
  wire ep_bump_switch = ep_accept & (~ep_active_valid_q | ep_layout_change);
  wire ep_bump_ingest = ingest_rise & ep_geo_dirty_q & ep_active_valid_q;
  wire ep_bump_req = ep_bump_switch | ep_bump_ingest;

  // the pulse is issued a cycle after the request, once the new bank and
  // geometry are visible on the outputs that the ingest latches with it
  always @(*) begin
    ep_bump_state_next   = ep_bump_state_q;
    ep_bump_cnt_next     = ep_bump_cnt_q;
    ep_bump_pending_next = ep_bump_pending_q | ep_bump_req;
    ep_gen_bump_next     = 1'b0;
    case (ep_bump_state_q)
      BUMP_IDLE: begin
        if (ep_bump_pending_next && !ing_bump_busy) begin
          ep_gen_bump_next     = 1'b1;
          ep_bump_pending_next = 1'b0;
          ep_bump_state_next   = BUMP_ARMED;
          ep_bump_cnt_next     = {BUMP_CNT_W{1'b0}};
        end
      end
      BUMP_ARMED: begin
        // give up waiting after a few cycles so a silent ingest cannot hang the intake
        if (ing_bump_busy) begin
          ep_bump_state_next = BUMP_BUSY;
        end else if (ep_bump_cnt_q == ARM_LIMIT) begin
          ep_bump_state_next = BUMP_TAIL;
          ep_bump_cnt_next   = {BUMP_CNT_W{1'b0}};
        end else begin
          ep_bump_cnt_next = ep_bump_cnt_q + BUMP_CNT_ONE;
        end
      end
      BUMP_BUSY: begin
        if (!ing_bump_busy) begin
          ep_bump_state_next = BUMP_TAIL;
          ep_bump_cnt_next   = {BUMP_CNT_W{1'b0}};
        end
      end
      default: begin
        // ring views register the last announcement one cycle later
        if (ep_bump_cnt_q == TAIL_CYCLES) begin
          ep_bump_state_next = BUMP_IDLE;
        end else begin
          ep_bump_cnt_next = ep_bump_cnt_q + BUMP_CNT_ONE;
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ep_geo_dirty_q    <= 1'b0;
      ep_bump_pending_q <= 1'b0;
      ep_bump_state_q   <= BUMP_IDLE;
      ep_bump_cnt_q     <= {BUMP_CNT_W{1'b0}};
      ep_gen_bump_q     <= 1'b0;
      ep_hold_q         <= 1'b0;
    end else begin
      ep_geo_dirty_q    <= geo_written | (ep_geo_dirty_q & ~ep_gen_bump_q);
      ep_bump_pending_q <= ep_bump_pending_next;
      ep_bump_state_q   <= ep_bump_state_next;
      ep_bump_cnt_q     <= ep_bump_cnt_next;
      ep_gen_bump_q     <= ep_gen_bump_next;
      ep_hold_q         <= ep_bump_pending_next | (ep_bump_state_next != BUMP_IDLE);
    end
  end

  // outputs
  genvar out_bank;
  generate
    for (out_bank = 0; out_bank < BANKS; out_bank = out_bank + 1) begin : g_bank_out
      assign bank_epoch[out_bank*HVF_EPOCH_W+:HVF_EPOCH_W] = ep_bank_epoch_q[out_bank];
      assign bank_refs[out_bank*REFS_W+:REFS_W] = ep_refs_q[out_bank];
    end
  endgenerate

  assign active_valid = ep_active_valid_q;
  assign active_bank = ep_active_bank_q;
  assign active_epoch = ep_active_valid_q ? ep_bank_epoch_q[ep_active_bank_q] : {HVF_EPOCH_W{1'b0}};
  assign bank_free = ep_free;
  assign draining = ~ep_refs_zero_q[~ep_active_bank_q];
  assign cfg_gen_bump = ep_gen_bump_q;
  assign cfg_intake_hold = ep_hold_q;
  assign evt_switch_refused = ep_evt_refused_q;
  assign evt_switch_done = ep_evt_done_q;
  assign evt_gen_bump = ep_gen_bump_q;

endmodule
