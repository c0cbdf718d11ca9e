module hvf_cand_tree (
    clk,
    rst_n,
    leaf_valid,
    leaf_key,
    leaf_tag,
    best_valid,
    best_idx,
    best_tag
);

  `include "hvf_params.vh"

  localparam integer KEY_W = HVF_PRIO_W + HVF_QUEUE_W;
  localparam integer LEVELS = HVF_QUEUE_W;

  input wire clk;
  input wire rst_n;
  input wire [HVF_QUEUE-1:0] leaf_valid;
  input wire [HVF_QUEUE*KEY_W-1:0] leaf_key;
  input wire [HVF_QUEUE-1:0] leaf_tag;
  output wire best_valid;
  output wire [HVF_QUEUE_W-1:0] best_idx;
  output wire best_tag;

  genvar level;
  genvar node;

  // two compare levels per register stage, keys are unique among valid leaves
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam integer NODES = HVF_QUEUE >> (level + 1);
      localparam integer REGISTERED = level % 2;

      wire [2*NODES-1:0] in_valid;
      wire [2*NODES*KEY_W-1:0] in_key;
      wire [2*NODES*HVF_QUEUE_W-1:0] in_idx;
      wire [2*NODES-1:0] in_tag;
      wire [NODES-1:0] out_valid;
      /* verilator lint_off UNUSEDSIGNAL */
      // the key of the last level is not needed
      wire [NODES*KEY_W-1:0] out_key;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [NODES*HVF_QUEUE_W-1:0] out_idx;
      wire [NODES-1:0] out_tag;
      wire [NODES-1:0] pick_valid;
      wire [NODES*KEY_W-1:0] pick_key;
      wire [NODES*HVF_QUEUE_W-1:0] pick_idx;
      wire [NODES-1:0] pick_tag;

      if (level == 0) begin : g_leaves
        for (node = 0; node < HVF_QUEUE; node = node + 1) begin : g_leaf
          localparam [HVF_QUEUE_W-1:0] LEAF_ID = node;
          assign in_idx[node*HVF_QUEUE_W+:HVF_QUEUE_W] = LEAF_ID;
        end
        assign in_valid = leaf_valid;
        assign in_key   = leaf_key;
        assign in_tag   = leaf_tag;
      end else begin : g_inner
        assign in_valid = g_level[level-1].out_valid;
        assign in_key   = g_level[level-1].out_key;
        assign in_idx   = g_level[level-1].out_idx;
        assign in_tag   = g_level[level-1].out_tag;
      end

      // compare pairs
      for (node = 0; node < NODES; node = node + 1) begin : g_node
        wire             left_valid = in_valid[2*node];
        wire             right_valid = in_valid[2*node+1];
        wire [KEY_W-1:0] left_key = in_key[2*node*KEY_W+:KEY_W];
        wire [KEY_W-1:0] right_key = in_key[(2*node+1)*KEY_W+:KEY_W];
        wire             take_right = right_valid & (~left_valid | (right_key > left_key));

        assign pick_valid[node] = left_valid | right_valid;
        assign pick_key[node*KEY_W+:KEY_W] = take_right ? right_key : left_key;
        assign pick_idx[node*HVF_QUEUE_W+:HVF_QUEUE_W] =
            take_right ? in_idx[(2*node+1)*HVF_QUEUE_W+:HVF_QUEUE_W] :
                         in_idx[2*node*HVF_QUEUE_W+:HVF_QUEUE_W];
        assign pick_tag[node] = take_right ? in_tag[2*node+1] : in_tag[2*node];
      end

      if (REGISTERED != 0) begin : g_reg
        reg [NODES-1:0] stage_valid_q;
        reg [NODES*KEY_W-1:0] stage_key_q;
        reg [NODES*HVF_QUEUE_W-1:0] stage_idx_q;
        reg [NODES-1:0] stage_tag_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            stage_valid_q <= {NODES{1'b0}};
          end else begin
            stage_valid_q <= pick_valid;
          end
        end

        always @(posedge clk) begin
          stage_key_q <= pick_key;
          stage_idx_q <= pick_idx;
          stage_tag_q <= pick_tag;
        end

        assign out_valid = stage_valid_q;
        assign out_key   = stage_key_q;
        assign out_idx   = stage_idx_q;
        assign out_tag   = stage_tag_q;
      end else begin : g_comb
        assign out_valid = pick_valid;
        assign out_key   = pick_key;
        assign out_idx   = pick_idx;
        assign out_tag   = pick_tag;
      end
    end
  endgenerate

  assign best_valid = g_level[LEVELS-1].out_valid[0];
  assign best_idx   = g_level[LEVELS-1].out_idx[HVF_QUEUE_W-1:0];
  assign best_tag   = g_level[LEVELS-1].out_tag[0];

endmodule
