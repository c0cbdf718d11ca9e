module hvf_mask_div #(
    parameter integer PAY_W = 1
) (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_sum,
    in_count,
    in_skip,
    in_payload,
    out_valid,
    out_x,
    out_payload
);

  // shared include files, not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CNT_W = HVF_SBCH_W;
  localparam integer SUM_W = HVF_LF_W + $clog2(HVF_SBCH_MAX);
  localparam integer NUM_W = SUM_W + 2;
  localparam integer DEN_W = CNT_W + 1;
  localparam integer REM_W = DEN_W + 1;
  localparam integer QUO_W = HVF_LF_W;
  localparam integer STEPS = QUO_W / 2;
  localparam integer STEP_W = $clog2(STEPS + 1);

  localparam [2:0] DIV_IDLE = 3'd0;
  localparam [2:0] DIV_NUM = 3'd1;
  localparam [2:0] DIV_PREP = 3'd2;
  localparam [2:0] DIV_ITER = 3'd3;
  localparam [2:0] DIV_DONE = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  output wire in_ready;
  input wire [SUM_W-1:0] in_sum;
  input wire [CNT_W-1:0] in_count;
  input wire in_skip;
  input wire [PAY_W-1:0] in_payload;
  output wire out_valid;
  output wire [HVF_LF_W-1:0] out_x;
  output wire [PAY_W-1:0] out_payload;

  reg  [         2:0] div_state_q;
  reg  [  STEP_W-1:0] div_step_q;
  reg                 div_out_valid_q;
  reg  [HVF_LF_W-1:0] div_x_q;
  reg  [   PAY_W-1:0] div_payload_q;
  reg  [   SUM_W-1:0] div_sum_q;
  reg  [   DEN_W-1:0] div_den_q;
  reg  [   NUM_W-1:0] div_num_q;
  reg                 div_neg_q;
  reg  [   DEN_W-1:0] div_rem_q;
  reg  [   QUO_W-1:0] div_bits_q;
  reg  [   QUO_W-1:0] div_quo_q;

  wire                div_start = in_valid & (div_state_q == DIV_IDLE);
  wire                div_zero = in_skip | (in_count == {CNT_W{1'b0}});

  // two restoring steps per cycle
  reg  [   REM_W-1:0] div_rem_a;
  reg  [   REM_W-1:0] div_rem_b;
  reg                 div_q_a;
  reg                 div_q_b;
  wire [   REM_W-1:0] div_den_ext = {1'b0, div_den_q};

  always @(*) begin
    div_rem_a = {div_rem_q, div_bits_q[QUO_W-1]};
    div_q_a   = (div_rem_a >= div_den_ext);
    if (div_q_a) div_rem_a = div_rem_a - div_den_ext;
    div_rem_b = {div_rem_a[REM_W-2:0], div_bits_q[QUO_W-2]};
    div_q_b   = (div_rem_b >= div_den_ext);
    if (div_q_b) div_rem_b = div_rem_b - div_den_ext;
  end

  // floor((2L + n) / 2n) on the magnitude: a negative numerator rounds away from zero
  wire [NUM_W-1:0] div_mag = div_num_q[NUM_W-1] ?
      ({{(NUM_W - DEN_W) {1'b0}}, div_den_q} - {{(NUM_W - 1) {1'b0}}, 1'b1} - div_num_q) :
      div_num_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_state_q     <= DIV_IDLE;
      div_step_q      <= {STEP_W{1'b0}};
      div_out_valid_q <= 1'b0;
    end else begin
      div_out_valid_q <= 1'b0;
      case (div_state_q)
        DIV_IDLE: begin
          if (div_start) begin
            if (div_zero) begin
              div_out_valid_q <= 1'b1;
            end else begin
              div_state_q <= DIV_NUM;
            end
          end
        end
        DIV_NUM: begin
          div_state_q <= DIV_PREP;
        end
        DIV_PREP: begin
          div_state_q <= DIV_ITER;
          div_step_q  <= {STEP_W{1'b0}};
        end
        DIV_ITER: begin
          div_step_q <= div_step_q + 1'b1;
          if (div_step_q == STEPS[STEP_W-1:0] - 1'b1) div_state_q <= DIV_DONE;
        end
        DIV_DONE: begin
          div_state_q     <= DIV_IDLE;
          div_out_valid_q <= 1'b1;
        end
        default: div_state_q <= DIV_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    case (div_state_q)
      DIV_IDLE: begin
        if (div_start) begin
          div_payload_q <= in_payload;
          div_sum_q     <= in_sum;
          div_den_q     <= {in_count, 1'b0};
          div_x_q       <= {HVF_LF_W{1'b0}};
        end
      end
      DIV_NUM: begin
        div_num_q <= {div_sum_q[SUM_W-1], div_sum_q, 1'b0} +
            {{(NUM_W - DEN_W) {1'b0}}, 1'b0, div_den_q[DEN_W-1:1]};
      end
      DIV_PREP: begin
        div_neg_q  <= div_num_q[NUM_W-1];
        div_rem_q  <= div_mag[NUM_W-1:QUO_W];
        div_bits_q <= div_mag[QUO_W-1:0];
      end
      DIV_ITER: begin
        div_rem_q  <= div_rem_b[DEN_W-1:0];
        div_bits_q <= {div_bits_q[QUO_W-3:0], 2'b00};
        div_quo_q  <= {div_quo_q[QUO_W-3:0], div_q_a, div_q_b};
      end
      DIV_DONE: begin
        div_x_q <= div_neg_q ? (~div_quo_q + 1'b1) : div_quo_q;
      end
      default: ;
    endcase
  end

  assign in_ready    = (div_state_q == DIV_IDLE);
  assign out_valid   = div_out_valid_q;
  assign out_x       = div_x_q;
  assign out_payload = div_payload_q;

endmodule
