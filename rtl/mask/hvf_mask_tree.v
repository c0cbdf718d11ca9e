module hvf_mask_tree #(
    parameter integer WIDTH = 16,
    parameter integer LO_W  = WIDTH / 2
) (
    clk,
    in,
    sum
);

  localparam integer HI_W = WIDTH - LO_W;

  // eight inputs, each already extended to the width of the sum, so signed sums work too
  input wire clk;
  input wire [8*WIDTH-1:0] in;
  output wire [WIDTH-1:0] sum;

  // low halves first, each carry joins the high halves a cycle later
  reg     [4*LO_W-1:0] tree_l1_lo_q;
  reg     [       3:0] tree_l1_cy_q;
  reg     [8*HI_W-1:0] tree_in_hi_q;
  reg     [2*LO_W-1:0] tree_l2_lo_q;
  reg     [       1:0] tree_l2_cy_q;
  reg     [4*HI_W-1:0] tree_l1_hi_q;
  reg     [  LO_W-1:0] tree_l3_lo_q;
  reg                  tree_l3_cy_q;
  reg     [2*HI_W-1:0] tree_l2_hi_q;
  reg     [  LO_W-1:0] tree_lo_q;
  reg     [  HI_W-1:0] tree_l3_hi_q;
  integer              pair;

  always @(posedge clk) begin : p_tree
    reg [LO_W:0] tree_lo_sum;
    for (pair = 0; pair < 4; pair = pair + 1) begin
      tree_lo_sum = {1'b0, in[2*pair*WIDTH+:LO_W]} + {1'b0, in[(2*pair+1)*WIDTH+:LO_W]};
      tree_l1_lo_q[pair*LO_W+:LO_W] <= tree_lo_sum[LO_W-1:0];
      tree_l1_cy_q[pair] <= tree_lo_sum[LO_W];
    end
    for (pair = 0; pair < 8; pair = pair + 1) begin
      tree_in_hi_q[pair*HI_W+:HI_W] <= in[pair*WIDTH+LO_W+:HI_W];
    end
    for (pair = 0; pair < 2; pair = pair + 1) begin
      tree_lo_sum = {1'b0, tree_l1_lo_q[2*pair*LO_W+:LO_W]} +
          {1'b0, tree_l1_lo_q[(2*pair+1)*LO_W+:LO_W]};
      tree_l2_lo_q[pair*LO_W+:LO_W] <= tree_lo_sum[LO_W-1:0];
      tree_l2_cy_q[pair] <= tree_lo_sum[LO_W];
    end
    for (pair = 0; pair < 4; pair = pair + 1) begin
      tree_l1_hi_q[pair*HI_W+:HI_W] <= tree_in_hi_q[2*pair*HI_W+:HI_W] +
          tree_in_hi_q[(2*pair+1)*HI_W+:HI_W] + {{(HI_W - 1) {1'b0}}, tree_l1_cy_q[pair]};
    end
    tree_lo_sum = {1'b0, tree_l2_lo_q[0+:LO_W]} + {1'b0, tree_l2_lo_q[LO_W+:LO_W]};
    tree_l3_lo_q <= tree_lo_sum[LO_W-1:0];
    tree_l3_cy_q <= tree_lo_sum[LO_W];
    for (pair = 0; pair < 2; pair = pair + 1) begin
      tree_l2_hi_q[pair*HI_W+:HI_W] <= tree_l1_hi_q[2*pair*HI_W+:HI_W] +
          tree_l1_hi_q[(2*pair+1)*HI_W+:HI_W] + {{(HI_W - 1) {1'b0}}, tree_l2_cy_q[pair]};
    end
    tree_lo_q <= tree_l3_lo_q;
    tree_l3_hi_q <= tree_l2_hi_q[0+:HI_W] + tree_l2_hi_q[HI_W+:HI_W] +
        {{(HI_W - 1) {1'b0}}, tree_l3_cy_q};
  end

  assign sum = {tree_l3_hi_q, tree_lo_q};

endmodule
