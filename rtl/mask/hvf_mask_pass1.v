module hvf_mask_pass1 (
    clk,
    rst_n,
    p1_start,
    p1_start_token,
    p1_start_base,
    p1_start_words,
    p1_start_chbase,
    p1_start_n,
    p1_start_bank,
    p1_start_beam,
    p1_start_mult,
    p1_idle,
    p1_pool_ren,
    p1_pool_word,
    p1_pool_quarter,
    p1_pool_data,
    msk_tbl_rd_en,
    msk_tbl_rd_bank,
    msk_tbl_rd_addr,
    msk_tbl_rd_beam,
    cfg_lf_rd_data,
    cfg_mask_rd_data,
    cfg_gain_rd_data,
    p1_side_wen,
    p1_side_waddr,
    p1_side_wdata,
    p1_mid_valid,
    p1_mid_token,
    p1_mid_thr
);

  // shared include files, not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ROW_LANES = 8;
  localparam integer QUARTER_W = ROW_LANES * HVF_FW_LANE_W;
  localparam integer ROW_W = $clog2(HVF_SBCH_MAX / ROW_LANES);
  localparam integer TBL_AW = HVF_CH_W - 3;
  localparam integer SIDE_AW = HVF_POOL_W + 2;
  localparam integer SIDE_W = ROW_LANES * HVF_LF_W + ROW_LANES + HVF_GAIN_W;
  localparam integer CNT_W = HVF_SBCH_W;
  localparam integer BIN_W = $clog2(HVF_HIST_BINS);
  localparam integer HIST_W = HVF_HIST_BINS * CNT_W;
  localparam integer SHIFT_MAX = (HVF_HIST_BINS - 1) / 2 + HVF_HIST_OFFSET / 2 - 1;
  localparam integer THR_W = HVF_MULT_W + 2 + SHIFT_MAX;
  localparam integer VAR_LAT = 4;
  localparam integer OFS_LSB = HVF_ONS_W;
  localparam integer SQS_LSB = HVF_ONS_W + HVF_OFS_W;

  input wire clk;
  input wire rst_n;
  input wire p1_start;
  input wire p1_start_token;
  input wire [HVF_POOL_W-1:0] p1_start_base;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HVF_SBGRPCNT_W-1:0] p1_start_words;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TBL_AW-1:0] p1_start_chbase;
  input wire [HVF_N_W-1:0] p1_start_n;
  input wire p1_start_bank;
  input wire [HVF_BEAM_W-1:0] p1_start_beam;
  input wire [HVF_MULT_W-1:0] p1_start_mult;
  output wire p1_idle;
  output wire p1_pool_ren;
  output wire [HVF_POOL_W-1:0] p1_pool_word;
  output wire [1:0] p1_pool_quarter;
  input wire [QUARTER_W-1:0] p1_pool_data;
  output wire msk_tbl_rd_en;
  output wire msk_tbl_rd_bank;
  output wire [TBL_AW-1:0] msk_tbl_rd_addr;
  output wire [HVF_BEAM_W-1:0] msk_tbl_rd_beam;
  input wire [ROW_LANES*HVF_LF_W-1:0] cfg_lf_rd_data;
  input wire [ROW_LANES-1:0] cfg_mask_rd_data;
  input wire [HVF_GAIN_W-1:0] cfg_gain_rd_data;
  output wire p1_side_wen;
  output wire [SIDE_AW-1:0] p1_side_waddr;
  output wire [SIDE_W-1:0] p1_side_wdata;
  output wire p1_mid_valid;
  output wire p1_mid_token;
  output wire [THR_W-1:0] p1_mid_thr;

  // row issue
  reg                   p1_run_q;
  reg                   p1_token_q;
  reg  [     ROW_W-1:0] p1_row_q;
  reg  [     ROW_W-1:0] p1_row_last_q;
  reg  [HVF_POOL_W-1:0] p1_base_q;
  reg  [    TBL_AW-1:0] p1_chbase_q;
  reg  [   HVF_N_W-1:0] p1_n_q;
  reg                   p1_bank_q;
  reg  [HVF_BEAM_W-1:0] p1_beam_q;
  reg  [HVF_MULT_W-1:0] p1_mult_q;
  wire                  p1_row_end = (p1_row_q == p1_row_last_q);
  // 32 words wrap to zero here, which still gives last row 127; the top bit is not needed
  wire [     ROW_W-3:0] p1_words_less = p1_start_words[ROW_W-3:0] - 1'b1;
  wire [     ROW_W-1:0] p1_rows_data = {p1_words_less, 2'b11};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_run_q <= 1'b0;
      p1_row_q <= {ROW_W{1'b0}};
    end else if (!p1_run_q) begin
      p1_run_q <= p1_start;
      p1_row_q <= {ROW_W{1'b0}};
    end else begin
      p1_run_q <= ~p1_row_end;
      p1_row_q <= p1_row_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!p1_run_q && p1_start) begin
      p1_token_q    <= p1_start_token;
      p1_row_last_q <= p1_start_token ? {ROW_W{1'b0}} : p1_rows_data;
      p1_base_q     <= p1_start_base;
      p1_chbase_q   <= p1_start_chbase;
      p1_n_q        <= p1_start_n;
      p1_bank_q     <= p1_start_bank;
      p1_beam_q     <= p1_start_beam;
      p1_mult_q     <= p1_start_mult;
    end
  end

  assign p1_idle         = ~p1_run_q;
  assign msk_tbl_rd_en   = p1_run_q & ~p1_token_q;
  assign msk_tbl_rd_bank = p1_bank_q;
  assign msk_tbl_rd_addr = p1_chbase_q + {{(TBL_AW - ROW_W) {1'b0}}, p1_row_q};
  assign msk_tbl_rd_beam = p1_beam_q;

  // row controls until the table data returns
  localparam integer CTL_VALID = 0;
  localparam integer CTL_DATA = 1;
  localparam integer CTL_LAST = 2;
  localparam integer CTL_TOKEN = 3;
  localparam integer CTL_QUARTER = 4;
  localparam integer CTL_WORD = 6;
  localparam integer CTL_N = CTL_WORD + HVF_POOL_W;
  localparam integer CTL_MULT = CTL_N + HVF_N_W;
  localparam integer CTL_W = CTL_MULT + HVF_MULT_W;

  wire [HVF_POOL_W-1:0] p1_word_i0 = p1_base_q + {{(HVF_POOL_W - ROW_W + 2) {1'b0}},
                                                  p1_row_q[ROW_W-1:2]};
  wire [CTL_W-1:0] p1_ctl_i0 = {
    p1_mult_q,
    p1_n_q,
    p1_word_i0,
    p1_row_q[1:0],
    p1_token_q,
    p1_run_q & p1_row_end,
    p1_run_q & ~p1_token_q,
    p1_run_q
  };
  wire [CTL_W-1:0] p1_ctl_pool;
  wire [CTL_W-1:0] p1_ctl_tbl;

  generate
    if (HVF_TBL_LAT > 1) begin : g_pool_late
      hvf_mask_delay #(
          .WIDTH (CTL_W),
          .STAGES(HVF_TBL_LAT - 1),
          .RESET (1)
      ) u_ctl_pool (
          .clk  (clk),
          .rst_n(rst_n),
          .d    (p1_ctl_i0),
          .q    (p1_ctl_pool)
      );
    end else begin : g_pool_now
      assign p1_ctl_pool = p1_ctl_i0;
    end
  endgenerate

  hvf_mask_delay #(
      .WIDTH (CTL_W),
      .STAGES(1),
      .RESET (1)
  ) u_ctl_tbl (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (p1_ctl_pool),
      .q    (p1_ctl_tbl)
  );

  // the pool word is read so that it returns with the table data
  assign p1_pool_ren     = p1_ctl_pool[CTL_DATA];
  assign p1_pool_word    = p1_ctl_pool[CTL_WORD+:HVF_POOL_W];
  assign p1_pool_quarter = p1_ctl_pool[CTL_QUARTER+:2];

  // stage d1: row data registered, table values kept for pass two
  reg                          p1_valid_d1;
  reg [             CTL_W-1:0] p1_ctl_d1;
  // the on-sums and edge terms are not used in pass one
  /* verilator lint_off UNUSEDSIGNAL */
  reg [         QUARTER_W-1:0] p1_pool_d1;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [         ROW_LANES-1:0] p1_mask_d1;
  reg [ROW_LANES*HVF_LF_W-1:0] p1_lf_d1;
  reg [        HVF_GAIN_W-1:0] p1_gain_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_d1 <= 1'b0;
    end else begin
      p1_valid_d1 <= p1_ctl_tbl[CTL_VALID];
    end
  end

  always @(posedge clk) begin
    p1_ctl_d1  <= p1_ctl_tbl;
    p1_pool_d1 <= p1_pool_data;
    p1_mask_d1 <= cfg_mask_rd_data;
    p1_lf_d1   <= cfg_lf_rd_data;
    p1_gain_d1 <= cfg_gain_rd_data;
  end

  assign p1_side_wen   = p1_valid_d1 & p1_ctl_d1[CTL_DATA];
  assign p1_side_waddr = {p1_ctl_d1[CTL_WORD+:HVF_POOL_W], p1_ctl_d1[CTL_QUARTER+:2]};
  assign p1_side_wdata = {p1_gain_d1, p1_mask_d1, p1_lf_d1};

  // variance numerators
  wire [ROW_LANES*HVF_V_W-1:0] p1_v_d5;
  genvar lane;
  generate
    for (lane = 0; lane < ROW_LANES; lane = lane + 1) begin : g_var
      hvf_mask_var u_var (
          .clk  (clk),
          .n_in (p1_ctl_d1[CTL_N+:HVF_N_W]),
          .s2_in(p1_pool_d1[lane*HVF_FW_LANE_W+SQS_LSB+:HVF_SQS_W]),
          .s1_in(p1_pool_d1[lane*HVF_FW_LANE_W+OFS_LSB+:HVF_OFS_W]),
          .v_out(p1_v_d5[lane*HVF_V_W+:HVF_V_W])
      );
    end
  endgenerate

  wire [CTL_W-1:0] p1_ctl_d5;
  wire [ROW_LANES-1:0] p1_mask_d5;

  hvf_mask_delay #(
      .WIDTH (1),
      .STAGES(VAR_LAT),
      .RESET (1)
  ) u_valid_d5 (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (p1_valid_d1),
      .q    (p1_ctl_d5[CTL_VALID])
  );

  hvf_mask_delay #(
      .WIDTH (CTL_W - 1 + ROW_LANES),
      .STAGES(VAR_LAT),
      .RESET (0)
  ) u_ctl_d5 (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({p1_mask_d1, p1_ctl_d1[CTL_W-1:1]}),
      .q    ({p1_mask_d5, p1_ctl_d5[CTL_W-1:1]})
  );

  // histogram bins: 2e + h - offset, clamped, e the leading one of V and h the bit below it
  function [BIN_W-1:0] v_bin;
    input [HVF_V_W-1:0] v;
    integer bit_index;
    integer lead;
    reg below;
    integer raw;
    begin
      lead  = 0;
      below = 1'b0;
      for (bit_index = 1; bit_index < HVF_V_W; bit_index = bit_index + 1) begin
        if (v[bit_index]) begin
          lead  = bit_index;
          below = v[bit_index-1];
        end
      end
      raw = 2 * lead + (below ? 1 : 0) - HVF_HIST_OFFSET;
      if (raw < 0) raw = 0;
      if (raw > HVF_HIST_BINS - 1) raw = HVF_HIST_BINS - 1;
      v_bin = raw[BIN_W-1:0];
    end
  endfunction

  reg                           p1_valid_d6;
  reg                           p1_last_d6;
  reg                           p1_token_d6;
  reg     [     HVF_MULT_W-1:0] p1_mult_d6;
  reg     [      ROW_LANES-1:0] p1_count_en_d6;
  reg     [ROW_LANES*BIN_W-1:0] p1_bin_d6;
  integer                       slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_d6 <= 1'b0;
    end else begin
      p1_valid_d6 <= p1_ctl_d5[CTL_VALID];
    end
  end

  always @(posedge clk) begin
    p1_last_d6     <= p1_ctl_d5[CTL_LAST];
    p1_token_d6    <= p1_ctl_d5[CTL_TOKEN];
    p1_mult_d6     <= p1_ctl_d5[CTL_MULT+:HVF_MULT_W];
    p1_count_en_d6 <= p1_ctl_d5[CTL_DATA] ? ~p1_mask_d5 : {ROW_LANES{1'b0}};
    for (slot = 0; slot < ROW_LANES; slot = slot + 1) begin
      p1_bin_d6[slot*BIN_W+:BIN_W] <= v_bin(p1_v_d5[slot*HVF_V_W+:HVF_V_W]);
    end
  end

  // histogram of the statically unmasked channels
  reg     [HIST_W-1:0] p1_hist_q;
  reg     [HIST_W-1:0] p1_hist_next;
  reg     [ CNT_W-1:0] p1_n0_q;
  reg     [ CNT_W-1:0] p1_n0_next;
  reg     [       3:0] p1_hits;
  integer              bin;

  always @(*) begin
    p1_n0_next = p1_n0_q;
    for (slot = 0; slot < ROW_LANES; slot = slot + 1) begin
      p1_n0_next = p1_n0_next + {{(CNT_W - 1) {1'b0}}, p1_count_en_d6[slot]};
    end
    for (bin = 0; bin < HVF_HIST_BINS; bin = bin + 1) begin
      p1_hits = 4'd0;
      for (slot = 0; slot < ROW_LANES; slot = slot + 1) begin
        if (p1_count_en_d6[slot] && p1_bin_d6[slot*BIN_W+:BIN_W] == bin[BIN_W-1:0]) begin
          p1_hits = p1_hits + 4'd1;
        end
      end
      p1_hist_next[bin*CNT_W+:CNT_W] = p1_hist_q[bin*CNT_W+:CNT_W] +
          {{(CNT_W - 4) {1'b0}}, p1_hits};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_hist_q <= {HIST_W{1'b0}};
      p1_n0_q   <= {CNT_W{1'b0}};
    end else if (p1_valid_d6) begin
      p1_hist_q <= p1_last_d6 ? {HIST_W{1'b0}} : p1_hist_next;
      p1_n0_q   <= p1_last_d6 ? {CNT_W{1'b0}} : p1_n0_next;
    end
  end

  hvf_mask_median u_median (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (p1_valid_d6 & p1_last_d6),
      .in_token (p1_token_d6),
      .in_hist  (p1_hist_next),
      .in_n0    (p1_n0_next),
      .in_mult  (p1_mult_d6),
      .out_valid(p1_mid_valid),
      .out_token(p1_mid_token),
      .out_thr  (p1_mid_thr)
  );

endmodule
