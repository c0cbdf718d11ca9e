module hvf_mask_tree #(
    parameter integer WIDTH = 16
) (
    clk,
    in,
    sum
);

  // eight inputs, each already extended to the width of the sum, so signed sums work too
  input wire clk;
  input wire [8*WIDTH-1:0] in;
  output wire [WIDTH-1:0] sum;

  reg [4*WIDTH-1:0] tree_l1_q;
  reg [2*WIDTH-1:0] tree_l2_q;
  reg [WIDTH-1:0] tree_l3_q;
  integer pair;

  always @(posedge clk) begin
    for (pair = 0; pair < 4; pair = pair + 1) begin
      tree_l1_q[pair*WIDTH+:WIDTH] <= in[2*pair*WIDTH+:WIDTH] + in[(2*pair+1)*WIDTH+:WIDTH];
    end
    for (pair = 0; pair < 2; pair = pair + 1) begin
      tree_l2_q[pair*WIDTH+:WIDTH] <= tree_l1_q[2*pair*WIDTH+:WIDTH] +
          tree_l1_q[(2*pair+1)*WIDTH+:WIDTH];
    end
    tree_l3_q <= tree_l2_q[0+:WIDTH] + tree_l2_q[WIDTH+:WIDTH];
  end

  assign sum = tree_l3_q;

endmodule
