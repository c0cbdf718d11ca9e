module hvf_mask_delay #(
    parameter integer WIDTH  = 1,
    parameter integer STAGES = 1,
    parameter integer RESET  = 0
) (
    clk,
    rst_n,
    d,
    q
);

  input wire clk;
  input wire rst_n;
  input wire [WIDTH-1:0] d;
  output wire [WIDTH-1:0] q;

  reg [WIDTH-1:0] dly_q[0:STAGES-1];
  integer stage;

  generate
    if (RESET != 0) begin : g_reset
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (stage = 0; stage < STAGES; stage = stage + 1) begin
            dly_q[stage] <= {WIDTH{1'b0}};
          end
        end else begin
          dly_q[0] <= d;
          for (stage = 1; stage < STAGES; stage = stage + 1) begin
            dly_q[stage] <= dly_q[stage-1];
          end
        end
      end
    end else begin : g_plain
      // datapath only, rst_n is not used
      /* verilator lint_off UNUSEDSIGNAL */
      wire dly_unused = rst_n;
      /* verilator lint_on UNUSEDSIGNAL */
      always @(posedge clk) begin
        dly_q[0] <= d;
        for (stage = 1; stage < STAGES; stage = stage + 1) begin
          dly_q[stage] <= dly_q[stage-1];
        end
      end
    end
  endgenerate

  assign q = dly_q[STAGES-1];

endmodule
