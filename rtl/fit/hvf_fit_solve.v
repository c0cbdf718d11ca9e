module hvf_fit_solve (
    clk,
    rst_n,
    job_start,
    start,
    prog_select,
    sum_w,
    sum_wx,
    sum_wx2,
    sum_wx3,
    sum_wx4,
    sum_wr,
    sum_wxr,
    sum_wx2r,
    sum_wr2,
    det_thresh,
    weight_max,
    dx_shift,
    done,
    singular,
    centre_x,
    centre_y,
    coef_alpha,
    coef_beta,
    coef_gamma,
    res_index,
    res_err,
    res_curv,
    res_amp,
    res_chi2
);

  // shared include files, not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  `include "hvf_fit_isa.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SUM_W = 96;
  localparam integer PC_W = 8;
  localparam integer FIX_W = 32;
  localparam integer FIX_TAG_W = 4;
  localparam integer PROGRAM_W = 2;

  // programs
  localparam [PROGRAM_W-1:0] PROG_MEANS = 2'd0;
  localparam [PROGRAM_W-1:0] PROG_SOLVE2 = 2'd1;
  localparam [PROGRAM_W-1:0] PROG_SOLVE3 = 2'd2;
  localparam [PROGRAM_W-1:0] PROG_CHI = 2'd3;

  // operands above the register file
  localparam [OPND_W-1:0] K_ONE = 6'd32;
  localparam [OPND_W-1:0] K_TWO = 6'd33;
  localparam [OPND_W-1:0] K_FOUR = 6'd34;
  localparam [OPND_W-1:0] S_VAR = 6'd35;
  localparam [OPND_W-1:0] S_CHI = 6'd36;
  localparam [OPND_W-1:0] S_X1 = 6'd37;
  localparam [OPND_W-1:0] S_X2 = 6'd38;
  localparam [OPND_W-1:0] NONE = 6'd0;

  // moment sources of OP_LDM
  localparam [OPND_W-1:0] M_W = 6'd0;
  localparam [OPND_W-1:0] M_WX = 6'd1;
  localparam [OPND_W-1:0] M_WX2 = 6'd2;
  localparam [OPND_W-1:0] M_WX3 = 6'd3;
  localparam [OPND_W-1:0] M_WX4 = 6'd4;
  localparam [OPND_W-1:0] M_WR = 6'd5;
  localparam [OPND_W-1:0] M_WXR = 6'd6;
  localparam [OPND_W-1:0] M_WX2R = 6'd7;
  localparam [OPND_W-1:0] M_WR2 = 6'd8;
  localparam [OPND_W-1:0] M_DET = 6'd9;
  localparam [OPND_W-1:0] M_MX = 6'd10;
  localparam [OPND_W-1:0] M_MY = 6'd11;

  // fixed-point results of OP_CVT
  localparam [OPND_W-1:0] F_MX = 6'd0;
  localparam [OPND_W-1:0] F_MY = 6'd1;
  localparam [OPND_W-1:0] F_ALPHA = 6'd2;
  localparam [OPND_W-1:0] F_BETA = 6'd3;
  localparam [OPND_W-1:0] F_GAMMA = 6'd4;
  localparam [OPND_W-1:0] F_INDEX = 6'd5;
  localparam [OPND_W-1:0] F_CURV = 6'd6;
  localparam [OPND_W-1:0] F_AMP = 6'd7;
  localparam [OPND_W-1:0] F_CHI2 = 6'd8;
  localparam [FIX_TAG_W-1:0] FIX_ERR = 4'd9;
  localparam integer FIXED = 10;

  // registers
  localparam [OPND_W-1:0] R0 = 6'd0;
  localparam [OPND_W-1:0] R1 = 6'd1;
  localparam [OPND_W-1:0] R2 = 6'd2;
  localparam [OPND_W-1:0] R3 = 6'd3;
  localparam [OPND_W-1:0] R4 = 6'd4;
  localparam [OPND_W-1:0] R5 = 6'd5;
  localparam [OPND_W-1:0] R6 = 6'd6;
  localparam [OPND_W-1:0] R7 = 6'd7;
  localparam [OPND_W-1:0] R8 = 6'd8;
  localparam [OPND_W-1:0] R9 = 6'd9;
  localparam [OPND_W-1:0] R10 = 6'd10;
  localparam [OPND_W-1:0] R11 = 6'd11;
  localparam [OPND_W-1:0] R12 = 6'd12;
  localparam [OPND_W-1:0] R13 = 6'd13;
  localparam [OPND_W-1:0] R14 = 6'd14;
  localparam [OPND_W-1:0] R15 = 6'd15;
  localparam [OPND_W-1:0] R16 = 6'd16;
  localparam [OPND_W-1:0] R17 = 6'd17;
  localparam [OPND_W-1:0] R18 = 6'd18;
  localparam [OPND_W-1:0] R19 = 6'd19;
  localparam [OPND_W-1:0] R20 = 6'd20;
  localparam [OPND_W-1:0] R21 = 6'd21;
  localparam [OPND_W-1:0] R22 = 6'd22;
  localparam [OPND_W-1:0] R23 = 6'd23;
  localparam [OPND_W-1:0] R24 = 6'd24;
  localparam [OPND_W-1:0] R25 = 6'd25;
  localparam [OPND_W-1:0] R26 = 6'd26;
  localparam [OPND_W-1:0] R27 = 6'd27;
  localparam [OPND_W-1:0] R28 = 6'd28;
  localparam [OPND_W-1:0] R29 = 6'd29;
  localparam [OPND_W-1:0] R30 = 6'd30;
  localparam [OPND_W-1:0] R31 = 6'd31;

  // prog_select entry points
  localparam [PC_W-1:0] PC_MEANS = 8'd0;
  localparam [PC_W-1:0] PC_SOLVE2 = 8'd9;
  localparam [PC_W-1:0] PC_SOLVE3 = 8'd46;
  localparam [PC_W-1:0] PC_CHI = 8'd131;

  input wire clk;
  input wire rst_n;
  input wire job_start;
  input wire start;
  input wire [PROGRAM_W-1:0] prog_select;
  input wire [SUM_W-1:0] sum_w;
  input wire [SUM_W-1:0] sum_wx;
  input wire [SUM_W-1:0] sum_wx2;
  input wire [SUM_W-1:0] sum_wx3;
  input wire [SUM_W-1:0] sum_wx4;
  input wire [SUM_W-1:0] sum_wr;
  input wire [SUM_W-1:0] sum_wxr;
  input wire [SUM_W-1:0] sum_wx2r;
  input wire [SUM_W-1:0] sum_wr2;
  input wire [HVF_DET_W-1:0] det_thresh;
  input wire [HVF_WE_W-1:0] weight_max;
  input wire [3:0] dx_shift;
  output wire done;
  output wire singular;
  output wire [FIX_W-1:0] centre_x;
  output wire [FIX_W-1:0] centre_y;
  output wire [FIX_W-1:0] coef_alpha;
  output wire [FIX_W-1:0] coef_beta;
  output wire [FIX_W-1:0] coef_gamma;
  output wire [FIX_W-1:0] res_index;
  output wire [FIX_W-1:0] res_err;
  output wire [FIX_W-1:0] res_curv;
  output wire [FIX_W-1:0] res_amp;
  output wire [FIX_W-1:0] res_chi2;

  function [INSTR_W-1:0] instr;
    input [OP_W-1:0] op;
    input [OPND_W-1:0] dst;
    input [OPND_W-1:0] src_a;
    input [OPND_W-1:0] src_b;
    begin
      instr = {op, dst, src_a, src_b};
    end
  endfunction

  // engine state seen by the program and its selects
  wire [PC_W-1:0] slv_pc;
  wire [OPND_W-1:0] slv_dst;
  wire [OPND_W-1:0] slv_src_a;
  wire [OPND_W-1:0] slv_src_b;
  wire [FP_W-1:0] slv_reg_a;
  wire [FP_W-1:0] slv_reg_b;
  reg [FIX_W-1:0] slv_fixed[0:FIXED-1];

  // program store; a register is written again only after every reader of
  // its old value has issued, so issue waits on true dependences alone
  reg [INSTR_W-1:0] slv_rom;
  always @(*) begin
    case (slv_pc)
      // means
      8'd0: slv_rom = instr(OP_LDM, R0, M_W, NONE);
      8'd1: slv_rom = instr(OP_LDM, R1, M_WX, NONE);
      8'd2: slv_rom = instr(OP_LDM, R2, M_WR, NONE);
      8'd3: slv_rom = instr(OP_DIV, R3, K_ONE, R0);
      8'd4: slv_rom = instr(OP_MUL, R4, R1, R3);
      8'd5: slv_rom = instr(OP_MUL, R5, R2, R3);
      8'd6: slv_rom = instr(OP_CVT, F_MX, R4, NONE);
      8'd7: slv_rom = instr(OP_CVT, F_MY, R5, NONE);
      8'd8: slv_rom = instr(OP_END, NONE, NONE, NONE);

      // power law: moments, determinant and threshold
      8'd9:  slv_rom = instr(OP_LDM, R0, M_W, NONE);
      8'd10: slv_rom = instr(OP_LDM, R1, M_WX, NONE);
      8'd11: slv_rom = instr(OP_LDM, R2, M_WX2, NONE);
      8'd12: slv_rom = instr(OP_LDM, R5, M_WR, NONE);
      8'd13: slv_rom = instr(OP_LDM, R6, M_WXR, NONE);
      8'd14: slv_rom = instr(OP_LDM, R8, M_DET, NONE);
      8'd15: slv_rom = instr(OP_LDM, R9, M_MX, NONE);
      8'd16: slv_rom = instr(OP_LDM, R10, M_MY, NONE);
      8'd17: slv_rom = instr(OP_MUL, R11, R0, R2);
      8'd18: slv_rom = instr(OP_MUL, R12, R1, R1);
      8'd19: slv_rom = instr(OP_SUB, R13, R11, R12);
      8'd20: slv_rom = instr(OP_CHKP, NONE, R13, NONE);
      8'd21: slv_rom = instr(OP_MUL, R14, R8, R0);
      8'd22: slv_rom = instr(OP_MUL, R15, R14, R0);
      8'd23: slv_rom = instr(OP_SUB, R16, R13, R15);
      8'd24: slv_rom = instr(OP_CHKN, NONE, R16, NONE);
      // power law: solution, index, amplitude and variance
      8'd25: slv_rom = instr(OP_DIV, R17, K_ONE, R13);
      8'd26: slv_rom = instr(OP_MUL, R18, R2, R5);
      8'd27: slv_rom = instr(OP_MUL, R19, R1, R6);
      8'd28: slv_rom = instr(OP_SUB, R20, R18, R19);
      8'd29: slv_rom = instr(OP_MUL, R21, R0, R6);
      8'd30: slv_rom = instr(OP_MUL, R22, R1, R5);
      8'd31: slv_rom = instr(OP_SUB, R23, R21, R22);
      8'd32: slv_rom = instr(OP_MUL, R24, R20, R17);
      8'd33: slv_rom = instr(OP_MUL, R25, R23, R17);
      8'd34: slv_rom = instr(OP_MUL, R31, R25, S_X1);
      8'd35: slv_rom = instr(OP_CVT, F_ALPHA, R24, NONE);
      8'd36: slv_rom = instr(OP_CVT, F_BETA, R31, NONE);
      8'd37: slv_rom = instr(OP_CVT, F_INDEX, R25, NONE);
      8'd38: slv_rom = instr(OP_MUL, R26, R25, R9);
      8'd39: slv_rom = instr(OP_SUB, R27, R24, R26);
      8'd40: slv_rom = instr(OP_ADD, R28, R27, R10);
      8'd41: slv_rom = instr(OP_CVT, F_AMP, R28, NONE);
      8'd42: slv_rom = instr(OP_MUL, R29, R0, R17);
      8'd43: slv_rom = instr(OP_MUL, R30, R29, S_VAR);
      8'd44: slv_rom = instr(OP_ERR, NONE, R30, NONE);
      8'd45: slv_rom = instr(OP_END, NONE, NONE, NONE);

      // running power law: moments and cofactors
      8'd46:  slv_rom = instr(OP_LDM, R0, M_W, NONE);
      8'd47:  slv_rom = instr(OP_LDM, R1, M_WX, NONE);
      8'd48:  slv_rom = instr(OP_LDM, R2, M_WX2, NONE);
      8'd49:  slv_rom = instr(OP_LDM, R3, M_WX3, NONE);
      8'd50:  slv_rom = instr(OP_LDM, R4, M_WX4, NONE);
      8'd51:  slv_rom = instr(OP_LDM, R5, M_WR, NONE);
      8'd52:  slv_rom = instr(OP_LDM, R6, M_WXR, NONE);
      8'd53:  slv_rom = instr(OP_LDM, R7, M_WX2R, NONE);
      8'd54:  slv_rom = instr(OP_LDM, R8, M_DET, NONE);
      8'd55:  slv_rom = instr(OP_LDM, R9, M_MX, NONE);
      8'd56:  slv_rom = instr(OP_MUL, R10, R2, R4);
      8'd57:  slv_rom = instr(OP_MUL, R11, R3, R3);
      8'd58:  slv_rom = instr(OP_SUB, R12, R10, R11);
      8'd59:  slv_rom = instr(OP_MUL, R13, R2, R3);
      8'd60:  slv_rom = instr(OP_MUL, R14, R1, R4);
      8'd61:  slv_rom = instr(OP_SUB, R15, R13, R14);
      8'd62:  slv_rom = instr(OP_MUL, R16, R1, R3);
      8'd63:  slv_rom = instr(OP_MUL, R17, R2, R2);
      8'd64:  slv_rom = instr(OP_SUB, R18, R16, R17);
      8'd65:  slv_rom = instr(OP_MUL, R19, R0, R4);
      8'd66:  slv_rom = instr(OP_SUB, R20, R19, R17);
      8'd67:  slv_rom = instr(OP_MUL, R21, R1, R2);
      8'd68:  slv_rom = instr(OP_MUL, R22, R0, R3);
      8'd69:  slv_rom = instr(OP_SUB, R23, R21, R22);
      8'd70:  slv_rom = instr(OP_MUL, R24, R0, R2);
      8'd71:  slv_rom = instr(OP_MUL, R25, R1, R1);
      8'd72:  slv_rom = instr(OP_SUB, R26, R24, R25);
      // determinant and threshold
      8'd73:  slv_rom = instr(OP_MUL, R10, R0, R12);
      8'd74:  slv_rom = instr(OP_MUL, R11, R1, R15);
      8'd75:  slv_rom = instr(OP_MUL, R13, R2, R18);
      8'd76:  slv_rom = instr(OP_ADD, R14, R10, R11);
      8'd77:  slv_rom = instr(OP_ADD, R16, R14, R13);
      8'd78:  slv_rom = instr(OP_CHKP, NONE, R16, NONE);
      8'd79:  slv_rom = instr(OP_MUL, R19, R8, R0);
      8'd80:  slv_rom = instr(OP_MUL, R21, R19, R0);
      8'd81:  slv_rom = instr(OP_MUL, R22, R21, R0);
      8'd82:  slv_rom = instr(OP_SUB, R24, R16, R22);
      8'd83:  slv_rom = instr(OP_CHKN, NONE, R24, NONE);
      8'd84:  slv_rom = instr(OP_DIV, R25, K_ONE, R16);
      // numerators
      8'd85:  slv_rom = instr(OP_MUL, R10, R12, R5);
      8'd86:  slv_rom = instr(OP_MUL, R11, R15, R6);
      8'd87:  slv_rom = instr(OP_MUL, R13, R18, R7);
      8'd88:  slv_rom = instr(OP_ADD, R14, R10, R11);
      8'd89:  slv_rom = instr(OP_ADD, R17, R14, R13);
      8'd90:  slv_rom = instr(OP_MUL, R10, R15, R5);
      8'd91:  slv_rom = instr(OP_MUL, R11, R20, R6);
      8'd92:  slv_rom = instr(OP_MUL, R13, R23, R7);
      8'd93:  slv_rom = instr(OP_ADD, R14, R10, R11);
      8'd94:  slv_rom = instr(OP_ADD, R19, R14, R13);
      8'd95:  slv_rom = instr(OP_MUL, R10, R18, R5);
      8'd96:  slv_rom = instr(OP_MUL, R11, R23, R6);
      8'd97:  slv_rom = instr(OP_MUL, R13, R26, R7);
      8'd98:  slv_rom = instr(OP_ADD, R14, R10, R11);
      8'd99:  slv_rom = instr(OP_ADD, R21, R14, R13);
      // solution and index at x = 0
      8'd100: slv_rom = instr(OP_MUL, R22, R17, R25);
      8'd101: slv_rom = instr(OP_MUL, R24, R19, R25);
      8'd102: slv_rom = instr(OP_MUL, R27, R21, R25);
      8'd103: slv_rom = instr(OP_MUL, R30, R24, S_X1);
      8'd104: slv_rom = instr(OP_MUL, R29, R27, S_X2);
      8'd105: slv_rom = instr(OP_CVT, F_ALPHA, R22, NONE);
      8'd106: slv_rom = instr(OP_CVT, F_BETA, R30, NONE);
      8'd107: slv_rom = instr(OP_CVT, F_GAMMA, R29, NONE);
      8'd108: slv_rom = instr(OP_CVT, F_CURV, R27, NONE);
      8'd109: slv_rom = instr(OP_MUL, R10, R27, R9);
      8'd110: slv_rom = instr(OP_MUL, R11, R10, K_TWO);
      8'd111: slv_rom = instr(OP_SUB, R13, R24, R11);
      8'd112: slv_rom = instr(OP_CVT, F_INDEX, R13, NONE);
      // amplitude at x = 0
      8'd113: slv_rom = instr(OP_LDM, R31, M_MY, NONE);
      8'd114: slv_rom = instr(OP_MUL, R10, R24, R9);
      8'd115: slv_rom = instr(OP_MUL, R11, R9, R9);
      8'd116: slv_rom = instr(OP_MUL, R14, R27, R11);
      8'd117: slv_rom = instr(OP_SUB, R17, R22, R10);
      8'd118: slv_rom = instr(OP_ADD, R19, R17, R14);
      8'd119: slv_rom = instr(OP_ADD, R28, R19, R31);
      8'd120: slv_rom = instr(OP_CVT, F_AMP, R28, NONE);
      // variance of the index at x = 0
      8'd121: slv_rom = instr(OP_MUL, R29, R9, K_FOUR);
      8'd122: slv_rom = instr(OP_MUL, R30, R29, R23);
      8'd123: slv_rom = instr(OP_SUB, R31, R20, R30);
      8'd124: slv_rom = instr(OP_MUL, R10, R29, R9);
      8'd125: slv_rom = instr(OP_MUL, R11, R10, R26);
      8'd126: slv_rom = instr(OP_ADD, R13, R31, R11);
      8'd127: slv_rom = instr(OP_MUL, R14, R13, R25);
      8'd128: slv_rom = instr(OP_MUL, R30, R14, S_VAR);
      8'd129: slv_rom = instr(OP_ERR, NONE, R30, NONE);
      8'd130: slv_rom = instr(OP_END, NONE, NONE, NONE);

      // chi-square
      8'd131: slv_rom = instr(OP_LDM, R0, M_WR2, NONE);
      8'd132: slv_rom = instr(OP_MUL, R1, R0, S_CHI);
      8'd133: slv_rom = instr(OP_CVT, F_CHI2, R1, NONE);

      default: slv_rom = instr(OP_END, NONE, NONE, NONE);
    endcase
  end

  // constants and job scales, each a power of two
  wire signed [FEXP_W-1:0] slv_weight_max = {
    {(FEXP_W - HVF_WE_W) {weight_max[HVF_WE_W-1]}}, weight_max
  };
  wire signed [FEXP_W-1:0] slv_weight_shift = slv_weight_max - 12'sd31;
  wire [MANT_W-1:0] slv_unit = {1'b1, {(MANT_W - 1) {1'b0}}};

  // moments of the scaled distance carry 2^(k s) for power k
  wire [FEXP_W-1:0] slv_shift_once = {{(FEXP_W - 4) {1'b0}}, dx_shift};
  wire [FEXP_W-1:0] slv_shift_twice = {{(FEXP_W - 5) {1'b0}}, dx_shift, 1'b0};
  wire [FEXP_W-1:0] slv_shift_thrice = slv_shift_once + slv_shift_twice;
  wire [FEXP_W-1:0] slv_shift_four = {{(FEXP_W - 6) {1'b0}}, dx_shift, 2'b0};

  // read ports, the constants above the register file
  reg [FP_W-1:0] slv_value_a;
  reg [FP_W-1:0] slv_value_b;
  always @(*) begin
    case (slv_src_a)
      K_ONE: slv_value_a = {1'b0, 12'sd0, slv_unit};
      K_TWO: slv_value_a = {1'b0, 12'sd1, slv_unit};
      K_FOUR: slv_value_a = {1'b0, 12'sd2, slv_unit};
      S_VAR: slv_value_a = {1'b0, -slv_weight_shift, slv_unit};
      S_CHI: slv_value_a = {1'b0, slv_weight_shift, slv_unit};
      S_X1: slv_value_a = {1'b0, -slv_shift_once, slv_unit};
      S_X2: slv_value_a = {1'b0, -slv_shift_twice, slv_unit};
      default: slv_value_a = slv_reg_a;
    endcase
    case (slv_src_b)
      K_ONE: slv_value_b = {1'b0, 12'sd0, slv_unit};
      K_TWO: slv_value_b = {1'b0, 12'sd1, slv_unit};
      K_FOUR: slv_value_b = {1'b0, 12'sd2, slv_unit};
      S_VAR: slv_value_b = {1'b0, -slv_weight_shift, slv_unit};
      S_CHI: slv_value_b = {1'b0, slv_weight_shift, slv_unit};
      S_X1: slv_value_b = {1'b0, -slv_shift_once, slv_unit};
      S_X2: slv_value_b = {1'b0, -slv_shift_twice, slv_unit};
      default: slv_value_b = slv_reg_b;
    endcase
  end

  reg [PC_W-1:0] slv_entry;
  always @(*) begin
    case (prog_select)
      PROG_MEANS: slv_entry = PC_MEANS;
      PROG_SOLVE2: slv_entry = PC_SOLVE2;
      PROG_SOLVE3: slv_entry = PC_SOLVE3;
      PROG_CHI: slv_entry = PC_CHI;
      default: slv_entry = PC_CHI;
    endcase
  end

  // moment sources with the weight of their lowest bit
  reg [ SUM_W-1:0] slv_load_value;
  reg [FEXP_W-1:0] slv_load_lsb;
  always @(*) begin
    case (slv_src_a)
      M_W: begin
        slv_load_value = sum_w;
        slv_load_lsb   = 12'd0;
      end
      M_WX: begin
        slv_load_value = sum_wx;
        slv_load_lsb   = -12'sd14 - slv_shift_once;
      end
      M_WX2: begin
        slv_load_value = sum_wx2;
        slv_load_lsb   = -12'sd28 - slv_shift_twice;
      end
      M_WX3: begin
        slv_load_value = sum_wx3;
        slv_load_lsb   = -12'sd32 - slv_shift_thrice;
      end
      M_WX4: begin
        slv_load_value = sum_wx4;
        slv_load_lsb   = -12'sd32 - slv_shift_four;
      end
      M_WR: begin
        slv_load_value = sum_wr;
        slv_load_lsb   = -12'sd20;
      end
      M_WXR: begin
        slv_load_value = sum_wxr;
        slv_load_lsb   = -12'sd32 - slv_shift_once;
      end
      M_WX2R: begin
        slv_load_value = sum_wx2r;
        slv_load_lsb   = -12'sd32 - slv_shift_twice;
      end
      M_WR2: begin
        slv_load_value = sum_wr2;
        slv_load_lsb   = -12'sd32;
      end
      M_DET: begin
        slv_load_value = {{(SUM_W - HVF_DET_W) {1'b0}}, det_thresh};
        slv_load_lsb   = -12'sd32;
      end
      M_MX: begin
        slv_load_value = {{(SUM_W - FIX_W) {slv_fixed[0][FIX_W-1]}}, slv_fixed[0]};
        slv_load_lsb   = -12'sd14;
      end
      default: begin
        slv_load_value = {{(SUM_W - FIX_W) {slv_fixed[1][FIX_W-1]}}, slv_fixed[1]};
        slv_load_lsb   = -12'sd20;
      end
    endcase
  end

  // fraction bits of each fixed-point result
  reg [4:0] slv_cvt_frac;
  always @(*) begin
    case (slv_dst)
      F_MX: slv_cvt_frac = 5'd14;
      F_INDEX, F_CURV, F_AMP: slv_cvt_frac = 5'd16;
      F_CHI2: slv_cvt_frac = 5'd8;
      default: slv_cvt_frac = 5'd20;
    endcase
  end

  wire slv_cvt_valid;
  wire [FIX_TAG_W-1:0] slv_cvt_tag;
  wire [FIX_W-1:0] slv_cvt_value;
  wire slv_root_valid;
  wire [FIX_W-1:0] slv_root_value;

  hvf_fit_engine #(
      .SUM_W    (SUM_W),
      .PC_W     (PC_W),
      .FIX_W    (FIX_W),
      .FIX_TAG_W(FIX_TAG_W),
      .ROOT_W   (FIX_W)
  ) u_engine (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_start   (job_start),
      .start       (start),
      .entry       (slv_entry),
      .pc          (slv_pc),
      .program_word(slv_rom),
      .dst         (slv_dst),
      .src_a       (slv_src_a),
      .src_b       (slv_src_b),
      .reg_a       (slv_reg_a),
      .reg_b       (slv_reg_b),
      .value_a     (slv_value_a),
      .value_b     (slv_value_b),
      .load_value  (slv_load_value),
      .load_lsb    (slv_load_lsb),
      .cvt_frac    (slv_cvt_frac),
      .cvt_unsigned(slv_dst == F_CHI2),
      .done        (done),
      .singular    (singular),
      .cvt_valid   (slv_cvt_valid),
      .cvt_tag     (slv_cvt_tag),
      .cvt_value   (slv_cvt_value),
      .root_valid  (slv_root_valid),
      .root_value  (slv_root_value)
  );

  // fixed-point results, cleared for every job
  integer fixed_index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (fixed_index = 0; fixed_index < FIXED; fixed_index = fixed_index + 1) begin
        slv_fixed[fixed_index] <= {FIX_W{1'b0}};
      end
    end else if (job_start) begin
      for (fixed_index = 0; fixed_index < FIXED; fixed_index = fixed_index + 1) begin
        slv_fixed[fixed_index] <= {FIX_W{1'b0}};
      end
    end else begin
      if (slv_cvt_valid) slv_fixed[slv_cvt_tag] <= slv_cvt_value;
      if (slv_root_valid) slv_fixed[FIX_ERR] <= slv_root_value;
    end
  end

  assign centre_x   = slv_fixed[F_MX[FIX_TAG_W-1:0]];
  assign centre_y   = slv_fixed[F_MY[FIX_TAG_W-1:0]];
  assign coef_alpha = slv_fixed[F_ALPHA[FIX_TAG_W-1:0]];
  assign coef_beta  = slv_fixed[F_BETA[FIX_TAG_W-1:0]];
  assign coef_gamma = slv_fixed[F_GAMMA[FIX_TAG_W-1:0]];
  assign res_index  = slv_fixed[F_INDEX[FIX_TAG_W-1:0]];
  assign res_curv   = slv_fixed[F_CURV[FIX_TAG_W-1:0]];
  assign res_amp    = slv_fixed[F_AMP[FIX_TAG_W-1:0]];
  assign res_chi2   = slv_fixed[F_CHI2[FIX_TAG_W-1:0]];
  assign res_err    = slv_fixed[FIX_ERR];

endmodule
