module hvf_fit_acc #(
    parameter integer WIDTH = 96,
    parameter integer LOW_W = (WIDTH + 2) / 3,
    parameter integer MID_W = (WIDTH + 2) / 3
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             add,
    input  wire [WIDTH-1:0] addend,
    output wire             busy,
    output wire [WIDTH-1:0] sum
);

  localparam integer HIGH_W = WIDTH - LOW_W - MID_W;
  localparam integer MID_LSB = LOW_W;
  localparam integer HIGH_LSB = LOW_W + MID_W;

  // each part adds one cycle after the part below it, with that part's carry
  reg [LOW_W-1:0] acc_low_q;
  reg [MID_W-1:0] acc_mid_q;
  reg [HIGH_W-1:0] acc_high_q;
  reg [MID_W-1:0] acc_mid_addend_q;
  reg [HIGH_W-1:0] acc_high_addend_d1;
  reg [HIGH_W-1:0] acc_high_addend_q;
  reg acc_low_carry_q;
  reg acc_mid_carry_q;
  reg acc_mid_pending_q;
  reg acc_high_pending_q;

  wire [LOW_W:0] acc_low_sum = {1'b0, acc_low_q} + {1'b0, addend[LOW_W-1:0]};
  wire [MID_W:0] acc_mid_sum = {1'b0, acc_mid_q} + {1'b0, acc_mid_addend_q} +
      {{MID_W{1'b0}}, acc_low_carry_q};
  wire [HIGH_W-1:0] acc_high_sum = acc_high_q + acc_high_addend_q +
      {{(HIGH_W - 1) {1'b0}}, acc_mid_carry_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_low_q          <= {LOW_W{1'b0}};
      acc_mid_q          <= {MID_W{1'b0}};
      acc_high_q         <= {HIGH_W{1'b0}};
      acc_mid_addend_q   <= {MID_W{1'b0}};
      acc_high_addend_d1 <= {HIGH_W{1'b0}};
      acc_high_addend_q  <= {HIGH_W{1'b0}};
      acc_low_carry_q    <= 1'b0;
      acc_mid_carry_q    <= 1'b0;
      acc_mid_pending_q  <= 1'b0;
      acc_high_pending_q <= 1'b0;
    end else if (clear) begin
      acc_low_q          <= {LOW_W{1'b0}};
      acc_mid_q          <= {MID_W{1'b0}};
      acc_high_q         <= {HIGH_W{1'b0}};
      acc_mid_addend_q   <= {MID_W{1'b0}};
      acc_high_addend_d1 <= {HIGH_W{1'b0}};
      acc_high_addend_q  <= {HIGH_W{1'b0}};
      acc_low_carry_q    <= 1'b0;
      acc_mid_carry_q    <= 1'b0;
      acc_mid_pending_q  <= 1'b0;
      acc_high_pending_q <= 1'b0;
    end else begin
      acc_mid_pending_q  <= add;
      acc_high_pending_q <= acc_mid_pending_q;
      if (add) begin
        acc_low_q          <= acc_low_sum[LOW_W-1:0];
        acc_low_carry_q    <= acc_low_sum[LOW_W];
        acc_mid_addend_q   <= addend[MID_LSB+:MID_W];
        acc_high_addend_d1 <= addend[HIGH_LSB+:HIGH_W];
      end
      if (acc_mid_pending_q) begin
        acc_mid_q         <= acc_mid_sum[MID_W-1:0];
        acc_mid_carry_q   <= acc_mid_sum[MID_W];
        acc_high_addend_q <= acc_high_addend_d1;
      end
      if (acc_high_pending_q) begin
        acc_high_q <= acc_high_sum;
      end
    end
  end

  assign busy = acc_mid_pending_q | acc_high_pending_q;
  assign sum  = {acc_high_q, acc_mid_q, acc_low_q};

endmodule
