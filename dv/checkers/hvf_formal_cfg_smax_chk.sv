module hvf_formal_cfg_smax_chk #(
    parameter int SB_MAX = 4,
    parameter int SCALE_W = 17
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        smax_bank,
    input logic [2*SB_MAX*SCALE_W-1:0] smax_scale,
    input logic [        2*SB_MAX-1:0] smax_enable,
    input logic [       2*SCALE_W-1:0] smax_value
);

  // largest enabled scale of each bank as presented this cycle
  logic [SCALE_W-1:0] largest[2];

  for (genvar b = 0; b < 2; b++) begin : g_largest
    always_comb begin
      largest[b] = '0;
      for (int j = 0; j < SB_MAX; j++) begin
        if (smax_enable[b*SB_MAX+j] && smax_scale[(b*SB_MAX+j)*SCALE_W+:SCALE_W] > largest[b]) begin
          largest[b] = smax_scale[(b*SB_MAX+j)*SCALE_W+:SCALE_W];
        end
      end
    end
  end

  // the selected bank and its largest scale, three edges back; reset reads as bank 0 with
  // an empty table
  logic               bank_q     [3];
  logic [SCALE_W-1:0] expected_q [3];
  logic [SCALE_W-1:0] value_q    [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int age = 0; age < 3; age++) begin
        bank_q[age]     <= 1'b0;
        expected_q[age] <= '0;
      end
      value_q[0] <= '0;
      value_q[1] <= '0;
    end else begin
      bank_q[0]     <= smax_bank;
      expected_q[0] <= smax_bank ? largest[1] : largest[0];
      for (int age = 1; age < 3; age++) begin
        bank_q[age]     <= bank_q[age-1];
        expected_q[age] <= expected_q[age-1];
      end
      value_q[0] <= smax_value[0+:SCALE_W];
      value_q[1] <= smax_value[SCALE_W+:SCALE_W];
    end
  end

  wire [SCALE_W-1:0] value0 = smax_value[0+:SCALE_W];
  wire [SCALE_W-1:0] value1 = smax_value[SCALE_W+:SCALE_W];
  wire [SCALE_W-1:0] landed = bank_q[2] ? value1 : value0;
  wire [SCALE_W-1:0] kept_before = bank_q[2] ? value_q[0] : value_q[1];
  wire [SCALE_W-1:0] kept_now = bank_q[2] ? value0 : value1;

`ifdef FORMAL

  // reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init_q);
  end

  always_comb begin
    if (!init_q) begin
      p_tree_value : assert (landed == expected_q[2]);
      p_tree_hold : assert (kept_now == kept_before);
    end
  end

`else

  a_tree_value :
  assert property (@(posedge clk) disable iff (!rst_n) landed == expected_q[2])
  else $error("%m: SCALE_max of bank %0d is %h, its table three edges ago gives %h", bank_q[2], landed,
              expected_q[2]);

  a_tree_hold :
  assert property (@(posedge clk) disable iff (!rst_n) kept_now == kept_before)
  else $error("%m: SCALE_max of bank %0d changed while the tree carried the other bank", !bank_q[2]);

`endif

endmodule
