module hvf_ingest_ranges (
    clk,
    rst_n,
    rt_add,
    rt_add_beam,
    rt_add_last,
    rt_add_idx,
    rt_retire,
    rt_retire_idx,
    rt_doom_beam_en,
    rt_doom_beam,
    rt_doom_all,
    rt_clear,
    rt_oldest_flat,
    rt_rd_idx,
    rt_rd_beam,
    rt_rd_last,
    rt_rd_doomed,
    rt_free_cnt,
    rt_dead_any,
    rt_dead_idx,
    rt_oldest_idx,
    rt_valid
);

  // the shared header carries more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRIES = HVF_INVALID_RANGES;
  localparam integer IDX_W = HVF_RANGE_W;
  localparam integer CNT_W = IDX_W + 1;
  localparam [CNT_W-1:0] CNT_ONE = 1;
  localparam [IDX_W-1:0] IDX_ONE = 1;
  localparam [CNT_W-1:0] CNT_ALL = ENTRIES[CNT_W-1:0];

  input wire clk;
  input wire rst_n;

  // one add or one retire per cycle
  input wire rt_add;
  input wire [HVF_BEAM_W-1:0] rt_add_beam;
  input wire [HVF_SEQ_W-1:0] rt_add_last;
  output wire [IDX_W-1:0] rt_add_idx;
  input wire rt_retire;
  input wire [IDX_W-1:0] rt_retire_idx;

  // entries left over from an older generation
  input wire rt_doom_beam_en;
  input wire [HVF_BEAM_W-1:0] rt_doom_beam;
  input wire rt_doom_all;

  // every entry retired at once, after a bump has been announced
  input wire rt_clear;

  // oldest valid row of every beam, for the stale scan
  input wire [HVF_BEAMS*HVF_SEQ_W-1:0] rt_oldest_flat;

  // entry read
  input wire [IDX_W-1:0] rt_rd_idx;
  output wire [HVF_BEAM_W-1:0] rt_rd_beam;
  output wire [HVF_SEQ_W-1:0] rt_rd_last;
  output wire rt_rd_doomed;

  output wire [CNT_W-1:0] rt_free_cnt;
  output wire rt_dead_any;
  output wire [IDX_W-1:0] rt_dead_idx;
  output wire [IDX_W-1:0] rt_oldest_idx;
  output wire [ENTRIES-1:0] rt_valid;

  integer e;

  reg [ENTRIES-1:0] rt_valid_q;
  reg [ENTRIES-1:0] rt_doomed_q;
  reg [ENTRIES-1:0] rt_stale_q;
  reg [HVF_BEAM_W-1:0] rt_beam_q[0:ENTRIES-1];
  reg [HVF_SEQ_W-1:0] rt_last_q[0:ENTRIES-1];
  reg [IDX_W-1:0] rt_rank_q[0:ENTRIES-1];
  reg [CNT_W-1:0] rt_used_q;

  // free entry, dead entry, oldest entry
  reg [IDX_W-1:0] rt_free_pick;
  reg [IDX_W-1:0] rt_dead_pick;
  reg [IDX_W-1:0] rt_oldest_pick;
  wire [ENTRIES-1:0] rt_dead = rt_valid_q & (rt_doomed_q | rt_stale_q);

  always @(*) begin
    rt_free_pick   = {IDX_W{1'b0}};
    rt_dead_pick   = {IDX_W{1'b0}};
    rt_oldest_pick = {IDX_W{1'b0}};
    for (e = ENTRIES - 1; e >= 0; e = e - 1) begin
      if (!rt_valid_q[e]) begin
        rt_free_pick = e[IDX_W-1:0];
      end
      if (rt_dead[e]) begin
        rt_dead_pick = e[IDX_W-1:0];
      end
      if (rt_valid_q[e] && rt_rank_q[e] == {IDX_W{1'b0}}) begin
        rt_oldest_pick = e[IDX_W-1:0];
      end
    end
  end

  // stale scan, one entry per cycle
  reg [IDX_W-1:0] rt_scan_idx_q;
  reg rt_scan_ok_s1;
  reg [IDX_W-1:0] rt_scan_idx_s1;
  reg [HVF_SEQ_W-1:0] rt_scan_last_s1;
  reg [HVF_SEQ_W-1:0] rt_scan_oldest_s1;

  wire [HVF_BEAM_W-1:0] rt_scan_beam = rt_beam_q[rt_scan_idx_q];
  wire [HVF_SEQ_W-1:0] rt_scan_diff = rt_scan_last_s1 - rt_scan_oldest_s1;
  wire rt_scan_stale = rt_scan_ok_s1 & rt_valid_q[rt_scan_idx_s1] & rt_scan_diff[HVF_SEQ_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_scan_idx_q <= {IDX_W{1'b0}};
      rt_scan_ok_s1 <= 1'b0;
    end else begin
      rt_scan_idx_q <= rt_scan_idx_q + IDX_ONE;
      rt_scan_ok_s1 <= rt_valid_q[rt_scan_idx_q] & ~rt_dead[rt_scan_idx_q];
    end
  end

  always @(posedge clk) begin
    rt_scan_idx_s1    <= rt_scan_idx_q;
    rt_scan_last_s1   <= rt_last_q[rt_scan_idx_q];
    rt_scan_oldest_s1 <= rt_oldest_flat[rt_scan_beam*HVF_SEQ_W+:HVF_SEQ_W];
  end

  // entry flags and age ranks
  wire [IDX_W-1:0] rt_retire_rank = rt_rank_q[rt_retire_idx];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_valid_q  <= {ENTRIES{1'b0}};
      rt_doomed_q <= {ENTRIES{1'b0}};
      rt_stale_q  <= {ENTRIES{1'b0}};
      rt_used_q   <= {CNT_W{1'b0}};
      for (e = 0; e < ENTRIES; e = e + 1) begin
        rt_rank_q[e] <= {IDX_W{1'b0}};
      end
    end else begin
      if (rt_clear) begin
        rt_used_q <= {CNT_W{1'b0}};
      end else if (rt_add) begin
        rt_used_q <= rt_used_q + CNT_ONE;
      end else if (rt_retire) begin
        rt_used_q <= rt_used_q - CNT_ONE;
      end
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (rt_add && rt_free_pick == e[IDX_W-1:0]) begin
          rt_valid_q[e]  <= 1'b1;
          rt_doomed_q[e] <= 1'b0;
          rt_stale_q[e]  <= 1'b0;
          rt_rank_q[e]   <= rt_used_q[IDX_W-1:0];
        end else if (rt_clear || (rt_retire && rt_retire_idx == e[IDX_W-1:0])) begin
          rt_valid_q[e]  <= 1'b0;
          rt_doomed_q[e] <= 1'b0;
          rt_stale_q[e]  <= 1'b0;
        end else begin
          if (rt_retire && rt_valid_q[e] && rt_rank_q[e] > rt_retire_rank) begin
            rt_rank_q[e] <= rt_rank_q[e] - IDX_ONE;
          end
          if (rt_valid_q[e] && (rt_doom_all || (rt_doom_beam_en && rt_beam_q[e] == rt_doom_beam)))
          begin
            rt_doomed_q[e] <= 1'b1;
          end
          if (rt_scan_stale && rt_scan_idx_s1 == e[IDX_W-1:0]) begin
            rt_stale_q[e] <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rt_add) begin
      rt_beam_q[rt_free_pick] <= rt_add_beam;
      rt_last_q[rt_free_pick] <= rt_add_last;
    end
  end

  assign rt_add_idx = rt_free_pick;
  assign rt_rd_beam = rt_beam_q[rt_rd_idx];
  assign rt_rd_last = rt_last_q[rt_rd_idx];
  assign rt_rd_doomed = rt_doomed_q[rt_rd_idx];
  assign rt_free_cnt = CNT_ALL - rt_used_q;
  assign rt_dead_any = |rt_dead;
  assign rt_dead_idx = rt_dead_pick;
  assign rt_oldest_idx = rt_oldest_pick;
  assign rt_valid = rt_valid_q;

endmodule
