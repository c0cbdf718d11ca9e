module hvf_mask_acc #(
    parameter integer WIDTH = 80,
    parameter integer LO_W  = 27,
    parameter integer MID_W = 27
) (
    clk,
    rst_n,
    in_valid,
    in_first,
    in_last,
    in_data,
    out_valid,
    out_data
);

  localparam integer HI_W = WIDTH - LO_W - MID_W;
  localparam integer MID_LSB = LO_W;
  localparam integer HI_LSB = LO_W + MID_W;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire in_first;
  input wire in_last;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  output wire [WIDTH-1:0] out_data;

  // each part adds one cycle after the part below, with its carry
  reg [LO_W-1:0] acc_lo_q;
  reg [LO_W-1:0] acc_lo_cap_d1;
  reg [LO_W-1:0] acc_lo_cap_d2;
  reg [MID_W-1:0] acc_mid_in_d1;
  reg [MID_W-1:0] acc_mid_q;
  reg [MID_W-1:0] acc_mid_cap_d2;
  reg [HI_W-1:0] acc_hi_in_d1;
  reg [HI_W-1:0] acc_hi_in_d2;
  reg [HI_W-1:0] acc_hi_q;
  reg acc_lo_carry_d1;
  reg acc_mid_carry_d2;
  reg acc_first_d1;
  reg acc_first_d2;
  reg acc_last_d1;
  reg acc_last_d2;
  reg acc_valid_d1;
  reg acc_valid_d2;
  reg acc_out_valid_q;
  reg [WIDTH-1:0] acc_out_q;

  wire [LO_W:0] acc_lo_sum = (in_first ? {(LO_W + 1) {1'b0}} : {1'b0, acc_lo_q}) +
      {1'b0, in_data[LO_W-1:0]};
  wire [MID_W:0] acc_mid_sum = (acc_first_d1 ? {(MID_W + 1) {1'b0}} : {1'b0, acc_mid_q}) +
      {1'b0, acc_mid_in_d1} + {{MID_W{1'b0}}, acc_lo_carry_d1};
  wire [HI_W-1:0] acc_hi_sum = (acc_first_d2 ? {HI_W{1'b0}} : acc_hi_q) + acc_hi_in_d2 +
      {{(HI_W - 1) {1'b0}}, acc_mid_carry_d2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_d1    <= 1'b0;
      acc_valid_d2    <= 1'b0;
      acc_out_valid_q <= 1'b0;
    end else begin
      acc_valid_d1    <= in_valid;
      acc_valid_d2    <= acc_valid_d1;
      acc_out_valid_q <= acc_valid_d2 & acc_last_d2;
    end
  end

  // low part
  always @(posedge clk) begin
    acc_lo_carry_d1 <= acc_lo_sum[LO_W];
    acc_mid_in_d1   <= in_data[MID_LSB+:MID_W];
    acc_hi_in_d1    <= in_data[HI_LSB+:HI_W];
    acc_first_d1    <= in_first;
    acc_last_d1     <= in_last;
    if (in_valid) acc_lo_q <= acc_lo_sum[LO_W-1:0];
    if (in_valid && in_last) acc_lo_cap_d1 <= acc_lo_sum[LO_W-1:0];
  end

  // middle part
  always @(posedge clk) begin
    acc_mid_carry_d2 <= acc_mid_sum[MID_W];
    acc_hi_in_d2     <= acc_hi_in_d1;
    acc_first_d2     <= acc_first_d1;
    acc_last_d2      <= acc_last_d1;
    if (acc_valid_d1) acc_mid_q <= acc_mid_sum[MID_W-1:0];
    if (acc_valid_d1 && acc_last_d1) begin
      acc_mid_cap_d2 <= acc_mid_sum[MID_W-1:0];
      acc_lo_cap_d2  <= acc_lo_cap_d1;
    end
  end

  // high part
  always @(posedge clk) begin
    if (acc_valid_d2) acc_hi_q <= acc_hi_sum;
    if (acc_valid_d2 && acc_last_d2) acc_out_q <= {acc_hi_sum, acc_mid_cap_d2, acc_lo_cap_d2};
  end

  assign out_valid = acc_out_valid_q;
  assign out_data  = acc_out_q;

endmodule
