module hvf_mask_acc #(
    parameter integer WIDTH = 80,
    parameter integer LO_W  = 40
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

  localparam integer HI_W = WIDTH - LO_W;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire in_first;
  input wire in_last;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  output wire [WIDTH-1:0] out_data;

  // low half first, its carry joins the high half a cycle later
  reg [LO_W-1:0] acc_lo_q;
  reg [LO_W-1:0] acc_lo_cap_q;
  reg [HI_W-1:0] acc_hi_in_q;
  reg [HI_W-1:0] acc_hi_q;
  reg acc_carry_q;
  reg acc_first_q;
  reg acc_last_q;
  reg acc_valid_q;
  reg acc_out_valid_q;
  reg [WIDTH-1:0] acc_out_q;

  wire [LO_W:0] acc_lo_sum = (in_first ? {(LO_W + 1) {1'b0}} : {1'b0, acc_lo_q}) +
      {1'b0, in_data[LO_W-1:0]};
  wire [HI_W-1:0] acc_hi_sum = (acc_first_q ? {HI_W{1'b0}} : acc_hi_q) + acc_hi_in_q +
      {{(HI_W - 1) {1'b0}}, acc_carry_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_q     <= 1'b0;
      acc_out_valid_q <= 1'b0;
    end else begin
      acc_valid_q     <= in_valid;
      acc_out_valid_q <= acc_valid_q & acc_last_q;
    end
  end

  always @(posedge clk) begin
    acc_carry_q <= acc_lo_sum[LO_W];
    acc_hi_in_q <= in_data[WIDTH-1:LO_W];
    acc_first_q <= in_first;
    acc_last_q  <= in_last;
    if (in_valid) acc_lo_q <= acc_lo_sum[LO_W-1:0];
    if (in_valid && in_last) acc_lo_cap_q <= acc_lo_sum[LO_W-1:0];
    if (acc_valid_q) acc_hi_q <= acc_hi_sum;
    if (acc_valid_q && acc_last_q) acc_out_q <= {acc_hi_sum, acc_lo_cap_q};
  end

  assign out_valid = acc_out_valid_q;
  assign out_data  = acc_out_q;

endmodule
