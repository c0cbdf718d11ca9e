module hvf_cfg_bank (
    clk,
    rst_n,
    bank_wr,
    bank_wr_bank,
    bank_wr_window,
    bank_wr_edge,
    bank_wr_ref,
    bank_wr_tail,
    bank_wr_scale,
    bank_wr_index,
    bank_wr_data,
    bank_mark,
    bank_mark_bank,
    bank_rd_bank,
    bank_rd_window,
    bank_rd_edge,
    bank_rd_ref,
    bank_rd_tail,
    bank_rd_scale,
    bank_rd_index,
    bank_rd_data,
    bank_epoch,
    bank_written,
    bank_consistent,
    bank_layout,
    bank_settling,
    cfg_bank_param,
    cfg_bank_win,
    cfg_bank_edge,
    cfg_bank_ref,
    cfg_bank_scale
);

  `include "hvf_params.vh"
  `include "hvf_defs.vh"

  localparam integer BANKS = 2;
  localparam integer LAYOUT_W = 40;
  localparam integer INDEX_W = (HVF_SB_W > 5) ? HVF_SB_W : 5;
  localparam integer ENTRY_W = 5;
  localparam integer ENTRIES = BANKS * HVF_WCODES;
  localparam integer REFS = BANKS * HVF_SB_MAX;
  localparam integer REF_W = $clog2(REFS);
  localparam [REF_W-1:0] REF_BANK1 = HVF_SB_MAX[REF_W-1:0];

  // parameter word index, offset bits [4:2] in the parameter page
  localparam [2:0] PAR_CHANNELS = 3'd0;
  localparam [2:0] PAR_SUBBANDS = 3'd1;
  localparam [2:0] PAR_SB_CHANNELS = 3'd2;
  localparam [2:0] PAR_C_MAX = 3'd3;
  localparam [2:0] PAR_FIT_MODE = 3'd4;
  localparam [2:0] PAR_MASK_MULT = 3'd5;
  localparam [2:0] PAR_DET_THRESH = 3'd6;
  localparam [2:0] PAR_DELAY_MODE = 3'd7;

  // window field limits
  localparam [15:0] WIN_LIMIT = HVF_WIN_MAX[15:0];
  localparam [15:0] GUARD_LIMIT = (1 << HVF_GUARD_W) - 1;

  // consistency limits
  localparam [15:0] CHANNELS_LIMIT = HVF_CH_MAX[15:0];
  localparam [7:0] SUBBANDS_MIN = 4;
  localparam [7:0] SUBBANDS_LIMIT = HVF_SB_MAX[7:0];
  localparam [15:0] SBCH_MIN = HVF_SBCH_MIN[15:0];
  localparam [15:0] SBCH_LIMIT = HVF_SBCH_MAX[15:0];

  input wire clk;
  input wire rst_n;
  input wire bank_wr;
  input wire bank_wr_bank;
  input wire bank_wr_window;
  input wire bank_wr_edge;
  input wire bank_wr_ref;
  input wire bank_wr_tail;
  input wire bank_wr_scale;
  input wire [INDEX_W-1:0] bank_wr_index;
  input wire [HVF_APB_DW-1:0] bank_wr_data;
  input wire bank_mark;
  input wire bank_mark_bank;
  input wire bank_rd_bank;
  input wire bank_rd_window;
  input wire bank_rd_edge;
  input wire bank_rd_ref;
  input wire bank_rd_tail;
  input wire bank_rd_scale;
  input wire [INDEX_W-1:0] bank_rd_index;
  output reg [HVF_APB_DW-1:0] bank_rd_data;
  input wire [BANKS*HVF_EPOCH_W-1:0] bank_epoch;
  output wire [BANKS-1:0] bank_written;
  output wire [BANKS-1:0] bank_consistent;
  output wire [BANKS*LAYOUT_W-1:0] bank_layout;
  output wire [BANKS-1:0] bank_settling;
  output wire [BANKS*HVF_BP_W-1:0] cfg_bank_param;
  output wire [ENTRIES*HVF_WENT_W-1:0] cfg_bank_win;
  output wire [ENTRIES*HVF_EDGE_W-1:0] cfg_bank_edge;
  output wire [REFS*HVF_CONST_W-1:0] cfg_bank_ref;
  output wire [REFS*HVF_SCALE_W-1:0] cfg_bank_scale;

  reg [15:0] bk_channels_q[0:BANKS-1];
  reg [7:0] bk_subbands_q[0:BANKS-1];
  reg [15:0] bk_sbch_q[0:BANKS-1];
  reg [HVF_CONST_W-1:0] bk_cmax_q[0:BANKS-1];
  reg bk_mode_q[0:BANKS-1];
  reg bk_dmode_q[0:BANKS-1];
  reg [HVF_MULT_W-1:0] bk_mult_q[0:BANKS-1];
  reg [HVF_DET_W-1:0] bk_det_q[0:BANKS-1];
  reg [BANKS-1:0] bk_written_q;
  reg [BANKS-1:0] bk_consistent_q;

  // window entries as written, {pre, on} and {guard, post}
  reg [HVF_APB_DW-1:0] bk_win_lo_q[0:ENTRIES-1];
  reg [HVF_APB_DW-1:0] bk_win_hi_q[0:ENTRIES-1];
  reg [ENTRIES-1:0] bk_win_bad_q;

  // edge margins, tails, subband reference delays and scales
  reg [HVF_EDGE_W-1:0] bk_edge_q[0:ENTRIES-1];
  reg [15:0] bk_tail_q[0:ENTRIES-1];
  reg [HVF_CONST_W-1:0] bk_ref_q[0:REFS-1];
  reg [HVF_SCALE_W-1:0] bk_scale_q[0:REFS-1];

  // subbands below SUBBANDS, and the SCALE_max tree feed
  reg [BANKS*HVF_SB_MAX-1:0] bk_sb_enable_q;
  reg bk_smax_bank_q;
  reg [BANKS-1:0] bk_settle_s1;
  reg [BANKS-1:0] bk_settle_s2;

  wire [ENTRY_W-1:0] bk_wr_entry = {bank_wr_bank, bank_wr_index[ENTRY_W-1:1]};
  wire [ENTRY_W-1:0] bk_rd_entry = {bank_rd_bank, bank_rd_index[ENTRY_W-1:1]};
  wire [ENTRY_W-1:0] bk_wr_edge_entry = {bank_wr_bank, bank_wr_index[ENTRY_W-2:0]};
  wire [ENTRY_W-1:0] bk_rd_edge_entry = {bank_rd_bank, bank_rd_index[ENTRY_W-2:0]};
  wire [2:0] bk_wr_param = bank_wr_index[2:0];
  wire [2:0] bk_rd_param = bank_rd_index[2:0];

  integer bank;
  integer entry;

  // bank 1 entries follow those of bank 0
  wire [REF_W-1:0] bk_wr_ref_entry = (bank_wr_bank ? REF_BANK1 : {REF_W{1'b0}}) +
      {{(REF_W - HVF_SB_W) {1'b0}}, bank_wr_index[HVF_SB_W-1:0]};
  wire [REF_W-1:0] bk_rd_ref_entry = (bank_rd_bank ? REF_BANK1 : {REF_W{1'b0}}) +
      {{(REF_W - HVF_SB_W) {1'b0}}, bank_rd_index[HVF_SB_W-1:0]};

  // parameter and window registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        bk_channels_q[bank] <= 16'd0;
        bk_subbands_q[bank] <= 8'd0;
        bk_sbch_q[bank]     <= 16'd0;
        bk_cmax_q[bank]     <= {HVF_CONST_W{1'b0}};
        bk_mode_q[bank]     <= 1'b0;
        bk_dmode_q[bank]    <= 1'b0;
        bk_mult_q[bank]     <= {HVF_MULT_W{1'b0}};
        bk_det_q[bank]      <= {HVF_DET_W{1'b0}};
      end
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        bk_win_lo_q[entry] <= {HVF_APB_DW{1'b0}};
        bk_win_hi_q[entry] <= {HVF_APB_DW{1'b0}};
        bk_edge_q[entry]   <= {HVF_EDGE_W{1'b0}};
        bk_tail_q[entry]   <= 16'd0;
      end
      for (entry = 0; entry < REFS; entry = entry + 1) begin
        bk_ref_q[entry]   <= {HVF_CONST_W{1'b0}};
        bk_scale_q[entry] <= {HVF_SCALE_W{1'b0}};
      end
    end else if (bank_wr) begin
      if (bank_wr_edge) begin
        bk_edge_q[bk_wr_edge_entry] <= bank_wr_data[HVF_EDGE_W-1:0];
      end else if (bank_wr_ref) begin
        bk_ref_q[bk_wr_ref_entry] <= bank_wr_data[HVF_CONST_W-1:0];
      end else if (bank_wr_tail) begin
        bk_tail_q[bk_wr_edge_entry] <= bank_wr_data[15:0];
      end else if (bank_wr_scale) begin
        bk_scale_q[bk_wr_ref_entry] <= bank_wr_data[HVF_SCALE_W-1:0];
      end else if (bank_wr_window) begin
        if (bank_wr_index[0]) begin
          bk_win_hi_q[bk_wr_entry] <= bank_wr_data;
        end else begin
          bk_win_lo_q[bk_wr_entry] <= bank_wr_data;
        end
      end else begin
        case (bk_wr_param)
          PAR_CHANNELS: bk_channels_q[bank_wr_bank] <= bank_wr_data[15:0];
          PAR_SUBBANDS: bk_subbands_q[bank_wr_bank] <= bank_wr_data[7:0];
          PAR_SB_CHANNELS: bk_sbch_q[bank_wr_bank] <= bank_wr_data[15:0];
          PAR_C_MAX: bk_cmax_q[bank_wr_bank] <= bank_wr_data[HVF_CONST_W-1:0];
          PAR_FIT_MODE: bk_mode_q[bank_wr_bank] <= bank_wr_data[0];
          PAR_MASK_MULT: bk_mult_q[bank_wr_bank] <= bank_wr_data[HVF_MULT_W-1:0];
          PAR_DET_THRESH: bk_det_q[bank_wr_bank] <= bank_wr_data[HVF_DET_W-1:0];
          PAR_DELAY_MODE: bk_dmode_q[bank_wr_bank] <= bank_wr_data[0];
        endcase
      end
    end
  end

  // SUBBANDS and SCALE writes restart the SCALE_max tree on their bank, and a
  // switch to the bank waits for the two cuts of the tree
  wire bk_wr_param_page = ~(bank_wr_edge | bank_wr_ref | bank_wr_window | bank_wr_tail |
      bank_wr_scale);
  wire bk_wr_subbands = bank_wr & bk_wr_param_page & (bk_wr_param == PAR_SUBBANDS);
  wire bk_wr_smax = bk_wr_subbands | (bank_wr & bank_wr_scale);

  integer subband;
  reg [BANKS*HVF_SB_MAX-1:0] bk_sb_enable_next;
  always @(*) begin
    bk_sb_enable_next = bk_sb_enable_q;
    for (subband = 0; subband < HVF_SB_MAX; subband = subband + 1) begin
      if (bk_wr_subbands) begin
        bk_sb_enable_next[(bank_wr_bank?HVF_SB_MAX:0)+subband] = (subband < bank_wr_data[7:0]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_sb_enable_q <= {(BANKS * HVF_SB_MAX) {1'b0}};
      bk_smax_bank_q <= 1'b0;
      bk_settle_s1   <= {BANKS{1'b0}};
      bk_settle_s2   <= {BANKS{1'b0}};
    end else begin
      bk_sb_enable_q <= bk_sb_enable_next;
      bk_settle_s1   <= {BANKS{1'b0}};
      bk_settle_s2   <= bk_settle_s1;
      if (bk_wr_smax) begin
        bk_smax_bank_q <= bank_wr_bank;
        bk_settle_s1[bank_wr_bank] <= 1'b1;
      end
    end
  end

  wire [REFS*HVF_SCALE_W-1:0] bk_scale_flat;
  wire [BANKS*HVF_SCALE_W-1:0] bk_smax;

  hvf_cfg_smax u_smax (
      .clk        (clk),
      .rst_n      (rst_n),
      .smax_bank  (bk_smax_bank_q),
      .smax_scale (bk_scale_flat),
      .smax_enable(bk_sb_enable_q),
      .smax_value (bk_smax)
  );

  // written flags and derived checks
  reg [23:0] bk_product;
  reg [BANKS-1:0] bk_consistent_next;

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      bk_product = bk_subbands_q[bank] * bk_sbch_q[bank];
      bk_consistent_next[bank] = (bk_product == {8'd0, bk_channels_q[bank]}) &&
          (bk_channels_q[bank] <= CHANNELS_LIMIT) && (bk_subbands_q[bank] >= SUBBANDS_MIN) &&
          (bk_subbands_q[bank] <= SUBBANDS_LIMIT) && (bk_sbch_q[bank][4:0] == 5'd0) &&
          (bk_sbch_q[bank] >= SBCH_MIN) && (bk_sbch_q[bank] <= SBCH_LIMIT);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_written_q    <= {BANKS{1'b0}};
      bk_consistent_q <= {BANKS{1'b0}};
      bk_win_bad_q    <= {ENTRIES{1'b1}};
    end else begin
      if (bank_mark) begin
        bk_written_q[bank_mark_bank] <= 1'b1;
      end
      bk_consistent_q <= bk_consistent_next;
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        bk_win_bad_q[entry] <= (bk_win_lo_q[entry][15:0] == 16'd0) ||
            (bk_win_lo_q[entry][15:0] > WIN_LIMIT) || (bk_win_lo_q[entry][31:16] > WIN_LIMIT) ||
            (bk_win_hi_q[entry][15:0] > WIN_LIMIT) || (bk_win_hi_q[entry][31:16] > GUARD_LIMIT) ||
            ({1'b0, bk_win_lo_q[entry][15:0]} + {1'b0, bk_tail_q[entry]} > {1'b0, WIN_LIMIT});
      end
    end
  end

  // read back
  always @(*) begin
    bank_rd_data = {HVF_APB_DW{1'b0}};
    if (bank_rd_edge) begin
      bank_rd_data[HVF_EDGE_W-1:0] = bk_edge_q[bk_rd_edge_entry];
    end else if (bank_rd_ref) begin
      bank_rd_data[HVF_CONST_W-1:0] = bk_ref_q[bk_rd_ref_entry];
    end else if (bank_rd_tail) begin
      bank_rd_data[15:0] = bk_tail_q[bk_rd_edge_entry];
    end else if (bank_rd_scale) begin
      bank_rd_data[HVF_SCALE_W-1:0] = bk_scale_q[bk_rd_ref_entry];
    end else if (bank_rd_window) begin
      bank_rd_data = bank_rd_index[0] ? bk_win_hi_q[bk_rd_entry] : bk_win_lo_q[bk_rd_entry];
    end else begin
      case (bk_rd_param)
        PAR_CHANNELS: bank_rd_data[15:0] = bk_channels_q[bank_rd_bank];
        PAR_SUBBANDS: bank_rd_data[7:0] = bk_subbands_q[bank_rd_bank];
        PAR_SB_CHANNELS: bank_rd_data[15:0] = bk_sbch_q[bank_rd_bank];
        PAR_C_MAX: bank_rd_data[HVF_CONST_W-1:0] = bk_cmax_q[bank_rd_bank];
        PAR_FIT_MODE: bank_rd_data[0] = bk_mode_q[bank_rd_bank];
        PAR_MASK_MULT: bank_rd_data[HVF_MULT_W-1:0] = bk_mult_q[bank_rd_bank];
        PAR_DET_THRESH: bank_rd_data[HVF_DET_W-1:0] = bk_det_q[bank_rd_bank];
        PAR_DELAY_MODE: bank_rd_data[0] = bk_dmode_q[bank_rd_bank];
      endcase
    end
  end

  // exported bundles; an entry with any field out of range, or whose tail does not
  // fit beside its on-pulse, goes out with on = 0
  genvar out_bank;
  genvar out_entry;
  genvar out_ref;
  generate
    for (out_bank = 0; out_bank < BANKS; out_bank = out_bank + 1) begin : g_param
      wire [HVF_BP_W-1:0] bundle;
      assign bundle[HVF_BP_VALID_LSB] = bk_written_q[out_bank] & bk_consistent_q[out_bank];
      assign bundle[HVF_BP_EPOCH_LSB+:HVF_EPOCH_W] = bank_epoch[out_bank*HVF_EPOCH_W+:HVF_EPOCH_W];
      assign bundle[HVF_BP_CHANNELS_LSB+:HVF_CHCNT_W] = bk_channels_q[out_bank][HVF_CHCNT_W-1:0];
      assign bundle[HVF_BP_SUBBANDS_LSB+:HVF_SBCNT_W] = bk_subbands_q[out_bank][HVF_SBCNT_W-1:0];
      assign bundle[HVF_BP_SBCH_LSB+:HVF_SBCH_W] = bk_sbch_q[out_bank][HVF_SBCH_W-1:0];
      assign bundle[HVF_BP_CMAX_LSB+:HVF_CONST_W] = bk_cmax_q[out_bank];
      assign bundle[HVF_BP_MODE_LSB] = bk_mode_q[out_bank];
      assign bundle[HVF_BP_DMODE_LSB] = bk_dmode_q[out_bank];
      assign bundle[HVF_BP_MULT_LSB+:HVF_MULT_W] = bk_mult_q[out_bank];
      assign bundle[HVF_BP_DET_LSB+:HVF_DET_W] = bk_det_q[out_bank];
      assign bundle[HVF_BP_SMAX_LSB+:HVF_SCALE_W] = bk_smax[out_bank*HVF_SCALE_W+:HVF_SCALE_W];
      assign cfg_bank_param[out_bank*HVF_BP_W+:HVF_BP_W] = bundle;
      assign bank_layout[out_bank*LAYOUT_W+:LAYOUT_W] = {
        bk_sbch_q[out_bank], bk_subbands_q[out_bank], bk_channels_q[out_bank]
      };
    end

    for (out_entry = 0; out_entry < ENTRIES; out_entry = out_entry + 1) begin : g_win
      wire [HVF_WENT_W-1:0] went;
      wire                  bad = bk_win_bad_q[out_entry];
      assign went[HVF_WENT_ON_LSB+:HVF_WIN_W] = bad ? {HVF_WIN_W{1'b0}} :
          bk_win_lo_q[out_entry][HVF_WIN_W-1:0];
      assign went[HVF_WENT_PRE_LSB+:HVF_WIN_W] = bk_win_lo_q[out_entry][16+:HVF_WIN_W];
      assign went[HVF_WENT_POST_LSB+:HVF_WIN_W] = bk_win_hi_q[out_entry][HVF_WIN_W-1:0];
      assign went[HVF_WENT_GUARD_LSB+:HVF_GUARD_W] = bk_win_hi_q[out_entry][16+:HVF_GUARD_W];
      assign went[HVF_WENT_TAIL_LSB+:HVF_WIN_W] = bk_tail_q[out_entry][HVF_WIN_W-1:0];
      assign cfg_bank_win[out_entry*HVF_WENT_W+:HVF_WENT_W] = went;
      assign cfg_bank_edge[out_entry*HVF_EDGE_W+:HVF_EDGE_W] = bk_edge_q[out_entry];
    end

    for (out_ref = 0; out_ref < REFS; out_ref = out_ref + 1) begin : g_ref
      assign cfg_bank_ref[out_ref*HVF_CONST_W+:HVF_CONST_W] = bk_ref_q[out_ref];
      assign bk_scale_flat[out_ref*HVF_SCALE_W+:HVF_SCALE_W] = bk_scale_q[out_ref];
    end
  endgenerate

  assign bank_written = bk_written_q;
  assign bank_consistent = bk_consistent_q;
  assign bank_settling = bk_settle_s1 | bk_settle_s2;
  assign cfg_bank_scale = bk_scale_flat;

endmodule
