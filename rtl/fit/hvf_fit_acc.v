module hvf_fit_acc #(
    parameter integer WIDTH = 96,
    parameter integer LOW_W = 48
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             add,
    input  wire [WIDTH-1:0] addend,
    output wire             busy,
    output wire [WIDTH-1:0] sum
);

  localparam integer HIGH_W = WIDTH - LOW_W;

  // the upper half adds one cycle later with the carry of the lower half
  reg [LOW_W-1:0] acc_low_q;
  reg [HIGH_W-1:0] acc_high_q;
  reg [HIGH_W-1:0] acc_high_addend_q;
  reg acc_carry_q;
  reg acc_high_pending_q;

  wire [LOW_W:0] acc_low_sum = {1'b0, acc_low_q} + {1'b0, addend[LOW_W-1:0]};
  wire [HIGH_W-1:0] acc_high_sum = acc_high_q + acc_high_addend_q + {{(HIGH_W - 1) {1'b0}}, acc_carry_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_low_q          <= {LOW_W{1'b0}};
      acc_high_q         <= {HIGH_W{1'b0}};
      acc_high_addend_q  <= {HIGH_W{1'b0}};
      acc_carry_q        <= 1'b0;
      acc_high_pending_q <= 1'b0;
    end else if (clear) begin
      acc_low_q          <= {LOW_W{1'b0}};
      acc_high_q         <= {HIGH_W{1'b0}};
      acc_high_addend_q  <= {HIGH_W{1'b0}};
      acc_carry_q        <= 1'b0;
      acc_high_pending_q <= 1'b0;
    end else begin
      acc_high_pending_q <= add;
      if (acc_high_pending_q) begin
        acc_high_q <= acc_high_sum;
      end
      if (add) begin
        acc_low_q         <= acc_low_sum[LOW_W-1:0];
        acc_carry_q       <= acc_low_sum[LOW_W];
        acc_high_addend_q <= addend[WIDTH-1:LOW_W];
      end
    end
  end

  assign busy = acc_high_pending_q;
  assign sum  = {acc_high_q, acc_low_q};

endmodule
