module hvf_cfg_smax (
    clk,
    rst_n,
    smax_bank,
    smax_scale,
    smax_enable,
    smax_value
);

  `include "hvf_params.vh"

  localparam integer BANKS = 2;
  localparam integer REFS = BANKS * HVF_SB_MAX;

  // a fixed tree of 64 leaves, cut after depths 4 and 2; the unused leaves are
  // constant zero and synthesis removes their compares
  localparam integer LEVELS = 6;
  localparam integer LEAVES = 1 << LEVELS;
  localparam integer NODES = 2 * LEAVES - 1;
  localparam integer FIRST_CUT = 4;
  localparam integer SECOND_CUT = 2;

  input wire clk;
  input wire rst_n;
  input wire smax_bank;
  input wire [REFS*HVF_SCALE_W-1:0] smax_scale;
  input wire [BANKS*HVF_SB_MAX-1:0] smax_enable;
  output wire [BANKS*HVF_SCALE_W-1:0] smax_value;

  reg sm_bank_s1;
  reg sm_bank_s2;
  reg [HVF_SCALE_W-1:0] sm_value_q[0:BANKS-1];

  wire [HVF_SCALE_W-1:0] sm_node[0:NODES-1];

  // heap order, node n has children 2n + 1 and 2n + 2
  genvar node;
  generate
    for (node = 0; node < NODES; node = node + 1) begin : g_node
      if (node >= LEAVES - 1) begin : g_leaf
        if (node - LEAVES + 1 < HVF_SB_MAX) begin : g_used
          localparam integer SUBBAND = node - LEAVES + 1;
          wire [HVF_SCALE_W-1:0] bank0 = smax_scale[SUBBAND*HVF_SCALE_W+:HVF_SCALE_W];
          wire [HVF_SCALE_W-1:0] bank1 = smax_scale[(HVF_SB_MAX+SUBBAND)*HVF_SCALE_W+:HVF_SCALE_W];
          wire enable = smax_enable[(smax_bank ? HVF_SB_MAX : 0)+SUBBAND];
          assign sm_node[node] = (smax_bank ? bank1 : bank0) & {HVF_SCALE_W{enable}};
        end else begin : g_unused
          assign sm_node[node] = {HVF_SCALE_W{1'b0}};
        end
      end else begin : g_inner
        localparam integer DEPTH = $clog2(node + 2) - 1;
        wire [HVF_SCALE_W-1:0] left = sm_node[2*node+1];
        wire [HVF_SCALE_W-1:0] right = sm_node[2*node+2];
        wire [HVF_SCALE_W-1:0] larger = (left < right) ? right : left;
        if (DEPTH == FIRST_CUT || DEPTH == SECOND_CUT) begin : g_cut
          reg [HVF_SCALE_W-1:0] cut_q;
          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              cut_q <= {HVF_SCALE_W{1'b0}};
            end else begin
              cut_q <= larger;
            end
          end
          assign sm_node[node] = cut_q;
        end else begin : g_pass
          assign sm_node[node] = larger;
        end
      end
    end
  endgenerate

  // the bank tag follows the cuts, and the root lands in its bank's register
  integer bank;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sm_bank_s1 <= 1'b0;
      sm_bank_s2 <= 1'b0;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        sm_value_q[bank] <= {HVF_SCALE_W{1'b0}};
      end
    end else begin
      sm_bank_s1 <= smax_bank;
      sm_bank_s2 <= sm_bank_s1;
      sm_value_q[sm_bank_s2] <= sm_node[0];
    end
  end

  assign smax_value = {sm_value_q[1], sm_value_q[0]};

endmodule
