module hvf_fit_dm_solve (
    clk,
    rst_n,
    job_start,
    start,
    prog_select,
    sum_w,
    sum_wr,
    sum_wr2,
    sum_wt,
    sum_wrt,
    sum_wt2,
    det_thresh,
    weight_max,
    window,
    done,
    singular,
    centre_ref,
    centre_tau,
    coef_alpha,
    coef_beta,
    res_dm,
    res_dm_err,
    res_arr,
    res_arr_err,
    res_chi2
);

  // shared include files, not every constant is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  `include "hvf_fit_isa.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SUM_W = 104;
  localparam integer PC_W = 6;
  localparam integer FIX_W = 48;
  localparam integer FIX_TAG_W = 3;
  localparam integer PROGRAM_W = 2;
  localparam integer DR_W = HVF_CONST_W + 1;
  localparam integer DT_W = HVF_TAU_W + 1;
  localparam integer ALPHA_W = 40;

  // programs
  localparam [PROGRAM_W-1:0] PROG_MEANS = 2'd0;
  localparam [PROGRAM_W-1:0] PROG_SOLVE = 2'd1;

  // operands above the register file
  localparam [OPND_W-1:0] K_ONE = 6'd32;
  localparam [OPND_W-1:0] K_TWO = 6'd33;
  localparam [OPND_W-1:0] S_VAR = 6'd35;
  localparam [OPND_W-1:0] S_CHI = 6'd36;
  localparam [OPND_W-1:0] NONE = 6'd0;

  // moment sources of OP_LDM
  localparam [OPND_W-1:0] M_W = 6'd0;
  localparam [OPND_W-1:0] M_WR = 6'd1;
  localparam [OPND_W-1:0] M_WR2 = 6'd2;
  localparam [OPND_W-1:0] M_WT = 6'd3;
  localparam [OPND_W-1:0] M_WRT = 6'd4;
  localparam [OPND_W-1:0] M_WT2 = 6'd5;
  localparam [OPND_W-1:0] M_DET = 6'd6;
  localparam [OPND_W-1:0] M_MR = 6'd7;
  localparam [OPND_W-1:0] M_MT = 6'd8;
  localparam [OPND_W-1:0] M_HALF = 6'd9;

  // fixed-point results of OP_CVT
  localparam [OPND_W-1:0] F_MR = 6'd0;
  localparam [OPND_W-1:0] F_MT = 6'd1;
  localparam [OPND_W-1:0] F_ALPHA = 6'd2;
  localparam [OPND_W-1:0] F_BETA = 6'd3;
  localparam [OPND_W-1:0] F_DM = 6'd4;
  localparam [OPND_W-1:0] F_ARR = 6'd5;
  localparam [OPND_W-1:0] F_CHI2 = 6'd6;
  localparam integer FIXED = 7;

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

  // entry points
  localparam [PC_W-1:0] PC_MEANS = 6'd0;
  localparam [PC_W-1:0] PC_SOLVE = 6'd9;
  localparam [PC_W-1:0] PC_CHI = 6'd56;

  localparam [FIX_W-1:0] RES_TOP = {{(FIX_W - HVF_RES_W + 1) {1'b0}}, {(HVF_RES_W - 1) {1'b1}}};
  localparam [FIX_W-1:0] RES_BOTTOM = ~RES_TOP + 1'b1;

  input wire clk;
  input wire rst_n;
  input wire job_start;
  input wire start;
  input wire [PROGRAM_W-1:0] prog_select;
  input wire [SUM_W-1:0] sum_w;
  input wire [SUM_W-1:0] sum_wr;
  input wire [SUM_W-1:0] sum_wr2;
  input wire [SUM_W-1:0] sum_wt;
  input wire [SUM_W-1:0] sum_wrt;
  input wire [SUM_W-1:0] sum_wt2;
  input wire [HVF_DET_W-1:0] det_thresh;
  input wire [HVF_WE_W-1:0] weight_max;
  input wire [HVF_WIN_W-1:0] window;
  output wire done;
  output wire singular;
  output wire [DR_W-1:0] centre_ref;
  output wire [DT_W-1:0] centre_tau;
  output wire [ALPHA_W-1:0] coef_alpha;
  output wire [FIX_W-1:0] coef_beta;
  output wire [HVF_RES_W-1:0] res_dm;
  output wire [HVF_RES_W-1:0] res_dm_err;
  output wire [HVF_RES_W-1:0] res_arr;
  output wire [HVF_RES_W-1:0] res_arr_err;
  output wire [HVF_DMCHI_W-1:0] res_chi2;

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
  wire [PC_W-1:0] dms_pc;
  wire [OPND_W-1:0] dms_dst;
  wire [OPND_W-1:0] dms_src_a;
  wire [OPND_W-1:0] dms_src_b;
  wire [FP_W-1:0] dms_reg_a;
  wire [FP_W-1:0] dms_reg_b;
  reg [FIX_W-1:0] dms_fixed[0:FIXED-1];

  // program store; as in the spectral solve, a register is written again only
  // after every reader of its old value has issued
  reg [INSTR_W-1:0] dms_rom;
  always @(*) begin
    case (dms_pc)
      // means of r and tau
      6'd0: dms_rom = instr(OP_LDM, R0, M_W, NONE);
      6'd1: dms_rom = instr(OP_LDM, R1, M_WR, NONE);
      6'd2: dms_rom = instr(OP_LDM, R2, M_WT, NONE);
      6'd3: dms_rom = instr(OP_DIV, R3, K_ONE, R0);
      6'd4: dms_rom = instr(OP_MUL, R4, R1, R3);
      6'd5: dms_rom = instr(OP_MUL, R5, R2, R3);
      6'd6: dms_rom = instr(OP_CVT, F_MR, R4, NONE);
      6'd7: dms_rom = instr(OP_CVT, F_MT, R5, NONE);
      6'd8: dms_rom = instr(OP_END, NONE, NONE, NONE);

      // moments, determinant and threshold
      6'd9:  dms_rom = instr(OP_LDM, R0, M_W, NONE);
      6'd10: dms_rom = instr(OP_LDM, R1, M_WR, NONE);
      6'd11: dms_rom = instr(OP_LDM, R2, M_WR2, NONE);
      6'd12: dms_rom = instr(OP_LDM, R5, M_WT, NONE);
      6'd13: dms_rom = instr(OP_LDM, R6, M_WRT, NONE);
      6'd14: dms_rom = instr(OP_LDM, R8, M_DET, NONE);
      6'd15: dms_rom = instr(OP_LDM, R9, M_MR, NONE);
      6'd16: dms_rom = instr(OP_LDM, R10, M_MT, NONE);
      6'd17: dms_rom = instr(OP_MUL, R11, R0, R2);
      6'd18: dms_rom = instr(OP_MUL, R12, R1, R1);
      6'd19: dms_rom = instr(OP_SUB, R13, R11, R12);
      6'd20: dms_rom = instr(OP_CHKP, NONE, R13, NONE);
      6'd21: dms_rom = instr(OP_MUL, R14, R8, R0);
      6'd22: dms_rom = instr(OP_MUL, R15, R14, R0);
      6'd23: dms_rom = instr(OP_SUB, R16, R13, R15);
      6'd24: dms_rom = instr(OP_CHKN, NONE, R16, NONE);
      // numerators of the slope and the centred intercept
      6'd25: dms_rom = instr(OP_DIV, R17, K_ONE, R13);
      6'd26: dms_rom = instr(OP_MUL, R18, R2, R5);
      6'd27: dms_rom = instr(OP_MUL, R19, R1, R6);
      6'd28: dms_rom = instr(OP_SUB, R20, R18, R19);
      6'd29: dms_rom = instr(OP_MUL, R21, R0, R6);
      6'd30: dms_rom = instr(OP_MUL, R22, R1, R5);
      6'd31: dms_rom = instr(OP_SUB, R23, R21, R22);
      // intercept variance at r = 0 times the determinant
      6'd32: dms_rom = instr(OP_MUL, R31, R9, K_TWO);
      6'd33: dms_rom = instr(OP_MUL, R7, R31, R1);
      6'd34: dms_rom = instr(OP_ADD, R11, R2, R7);
      6'd35: dms_rom = instr(OP_MUL, R12, R9, R9);
      6'd36: dms_rom = instr(OP_MUL, R14, R12, R0);
      6'd37: dms_rom = instr(OP_ADD, R15, R11, R14);
      6'd38: dms_rom = instr(OP_LDM, R3, M_HALF, NONE);
      // both errors first, so the roots overlap the rest
      6'd39: dms_rom = instr(OP_MUL, R29, R0, R17);
      6'd40: dms_rom = instr(OP_MUL, R16, R15, R17);
      6'd41: dms_rom = instr(OP_MUL, R30, R29, S_VAR);
      6'd42: dms_rom = instr(OP_MUL, R26, R16, S_VAR);
      6'd43: dms_rom = instr(OP_ERR, NONE, R30, NONE);
      6'd44: dms_rom = instr(OP_ERR, NONE, R26, NONE);
      // slope, centred intercept and the arrival at r = 0
      6'd45: dms_rom = instr(OP_MUL, R24, R20, R17);
      6'd46: dms_rom = instr(OP_MUL, R25, R23, R17);
      6'd47: dms_rom = instr(OP_CVT, F_ALPHA, R24, NONE);
      6'd48: dms_rom = instr(OP_CVT, F_BETA, R25, NONE);
      6'd49: dms_rom = instr(OP_CVT, F_DM, R25, NONE);
      6'd50: dms_rom = instr(OP_MUL, R27, R25, R9);
      6'd51: dms_rom = instr(OP_SUB, R28, R24, R27);
      6'd52: dms_rom = instr(OP_ADD, R4, R28, R10);
      6'd53: dms_rom = instr(OP_ADD, R5, R4, R3);
      6'd54: dms_rom = instr(OP_CVT, F_ARR, R5, NONE);
      6'd55: dms_rom = instr(OP_END, NONE, NONE, NONE);

      // chi-square
      6'd56: dms_rom = instr(OP_LDM, R0, M_WT2, NONE);
      6'd57: dms_rom = instr(OP_MUL, R1, R0, S_CHI);
      6'd58: dms_rom = instr(OP_CVT, F_CHI2, R1, NONE);

      default: dms_rom = instr(OP_END, NONE, NONE, NONE);
    endcase
  end

  // constants and the job's weight scale, each a power of two
  wire signed [FEXP_W-1:0] dms_weight_max = {
    {(FEXP_W - HVF_WE_W) {weight_max[HVF_WE_W-1]}}, weight_max
  };
  wire signed [FEXP_W-1:0] dms_weight_shift = dms_weight_max - 12'sd31;
  wire [MANT_W-1:0] dms_unit = {1'b1, {(MANT_W - 1) {1'b0}}};

  // read ports, the constants above the register file
  reg [FP_W-1:0] dms_value_a;
  reg [FP_W-1:0] dms_value_b;
  always @(*) begin
    case (dms_src_a)
      K_ONE:   dms_value_a = {1'b0, 12'sd0, dms_unit};
      K_TWO:   dms_value_a = {1'b0, 12'sd1, dms_unit};
      S_VAR:   dms_value_a = {1'b0, -dms_weight_shift, dms_unit};
      S_CHI:   dms_value_a = {1'b0, dms_weight_shift, dms_unit};
      default: dms_value_a = dms_reg_a;
    endcase
    case (dms_src_b)
      K_ONE:   dms_value_b = {1'b0, 12'sd0, dms_unit};
      K_TWO:   dms_value_b = {1'b0, 12'sd1, dms_unit};
      S_VAR:   dms_value_b = {1'b0, -dms_weight_shift, dms_unit};
      S_CHI:   dms_value_b = {1'b0, dms_weight_shift, dms_unit};
      default: dms_value_b = dms_reg_b;
    endcase
  end

  reg [PC_W-1:0] dms_entry;
  always @(*) begin
    case (prog_select)
      PROG_MEANS: dms_entry = PC_MEANS;
      PROG_SOLVE: dms_entry = PC_SOLVE;
      default: dms_entry = PC_CHI;
    endcase
  end

  // moment sources with the weight of their lowest bit
  reg [ SUM_W-1:0] dms_load_value;
  reg [FEXP_W-1:0] dms_load_lsb;
  always @(*) begin
    case (dms_src_a)
      M_W: begin
        dms_load_value = sum_w;
        dms_load_lsb   = 12'd0;
      end
      M_WR: begin
        dms_load_value = sum_wr;
        dms_load_lsb   = -12'sd20;
      end
      M_WR2: begin
        dms_load_value = sum_wr2;
        dms_load_lsb   = -12'sd40;
      end
      M_WT: begin
        dms_load_value = sum_wt;
        dms_load_lsb   = -12'sd24;
      end
      M_WRT: begin
        dms_load_value = sum_wrt;
        dms_load_lsb   = -12'sd32;
      end
      M_WT2: begin
        dms_load_value = sum_wt2;
        dms_load_lsb   = -12'sd36;
      end
      M_DET: begin
        dms_load_value = {{(SUM_W - HVF_DET_W) {1'b0}}, det_thresh};
        dms_load_lsb   = -12'sd32;
      end
      M_MR: begin
        dms_load_value = {{(SUM_W - FIX_W) {dms_fixed[0][FIX_W-1]}}, dms_fixed[0]};
        dms_load_lsb   = -12'sd20;
      end
      M_MT: begin
        dms_load_value = {{(SUM_W - FIX_W) {dms_fixed[1][FIX_W-1]}}, dms_fixed[1]};
        dms_load_lsb   = -12'sd16;
      end
      default: begin
        dms_load_value = {{(SUM_W - HVF_WIN_W) {1'b0}}, window};
        dms_load_lsb   = -12'sd1;
      end
    endcase
  end

  // fraction bits of each fixed-point result
  reg [4:0] dms_cvt_frac;
  always @(*) begin
    case (dms_dst)
      F_MR: dms_cvt_frac = 5'd20;
      F_ALPHA: dms_cvt_frac = 5'd24;
      F_BETA: dms_cvt_frac = 5'd28;
      F_CHI2: dms_cvt_frac = 5'd8;
      default: dms_cvt_frac = 5'd16;
    endcase
  end

  wire dms_cvt_valid;
  wire [FIX_TAG_W-1:0] dms_cvt_tag;
  wire [FIX_W-1:0] dms_cvt_value;
  wire dms_root_valid;
  wire [HVF_RES_W-1:0] dms_root_value;

  hvf_fit_engine #(
      .SUM_W    (SUM_W),
      .PC_W     (PC_W),
      .FIX_W    (FIX_W),
      .FIX_TAG_W(FIX_TAG_W),
      .ROOT_W   (HVF_RES_W)
  ) u_engine (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_start   (job_start),
      .start       (start),
      .entry       (dms_entry),
      .pc          (dms_pc),
      .program_word(dms_rom),
      .dst         (dms_dst),
      .src_a       (dms_src_a),
      .src_b       (dms_src_b),
      .reg_a       (dms_reg_a),
      .reg_b       (dms_reg_b),
      .value_a     (dms_value_a),
      .value_b     (dms_value_b),
      .load_value  (dms_load_value),
      .load_lsb    (dms_load_lsb),
      .cvt_frac    (dms_cvt_frac),
      .cvt_unsigned(dms_dst == F_CHI2),
      .done        (done),
      .singular    (singular),
      .cvt_valid   (dms_cvt_valid),
      .cvt_tag     (dms_cvt_tag),
      .cvt_value   (dms_cvt_value),
      .root_valid  (dms_root_valid),
      .root_value  (dms_root_value)
  );

  // fixed-point results, cleared for every job; the roots come back in
  // issue order, the slope's first
  reg dms_root_second_q;
  reg [HVF_RES_W-1:0] dms_dm_err_q;
  reg [HVF_RES_W-1:0] dms_arr_err_q;
  integer fixed_index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (fixed_index = 0; fixed_index < FIXED; fixed_index = fixed_index + 1) begin
        dms_fixed[fixed_index] <= {FIX_W{1'b0}};
      end
      dms_dm_err_q      <= {HVF_RES_W{1'b0}};
      dms_arr_err_q     <= {HVF_RES_W{1'b0}};
      dms_root_second_q <= 1'b0;
    end else if (job_start) begin
      for (fixed_index = 0; fixed_index < FIXED; fixed_index = fixed_index + 1) begin
        dms_fixed[fixed_index] <= {FIX_W{1'b0}};
      end
      dms_dm_err_q      <= {HVF_RES_W{1'b0}};
      dms_arr_err_q     <= {HVF_RES_W{1'b0}};
      dms_root_second_q <= 1'b0;
    end else begin
      if (dms_cvt_valid) dms_fixed[dms_cvt_tag] <= dms_cvt_value;
      if (dms_root_valid) begin
        dms_root_second_q <= ~dms_root_second_q;
        if (dms_root_second_q) begin
          dms_arr_err_q <= dms_root_value;
        end else begin
          dms_dm_err_q <= dms_root_value;
        end
      end
    end
  end

  // record formats: offsets held to 32 bits, chi-square to 24
  function [HVF_RES_W-1:0] held_signed;
    input [FIX_W-1:0] value;
    begin
      if ($signed(value) > $signed(RES_TOP)) begin
        held_signed = RES_TOP[HVF_RES_W-1:0];
      end else if ($signed(value) < $signed(RES_BOTTOM)) begin
        held_signed = RES_BOTTOM[HVF_RES_W-1:0];
      end else begin
        held_signed = value[HVF_RES_W-1:0];
      end
    end
  endfunction

  wire [FIX_W-1:0] dms_chi2_fixed = dms_fixed[F_CHI2[FIX_TAG_W-1:0]];
  wire dms_chi2_over = |dms_chi2_fixed[FIX_W-1:HVF_DMCHI_W];

  // the centres and coefficients lie well inside their fields
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FIX_W-1:0] dms_centre_ref_fixed = dms_fixed[F_MR[FIX_TAG_W-1:0]];
  wire [FIX_W-1:0] dms_centre_tau_fixed = dms_fixed[F_MT[FIX_TAG_W-1:0]];
  wire [FIX_W-1:0] dms_alpha_fixed = dms_fixed[F_ALPHA[FIX_TAG_W-1:0]];
  /* verilator lint_on UNUSEDSIGNAL */

  assign centre_ref  = dms_centre_ref_fixed[DR_W-1:0];
  assign centre_tau  = dms_centre_tau_fixed[DT_W-1:0];
  assign coef_alpha  = dms_alpha_fixed[ALPHA_W-1:0];
  assign coef_beta   = dms_fixed[F_BETA[FIX_TAG_W-1:0]];
  assign res_dm      = held_signed(dms_fixed[F_DM[FIX_TAG_W-1:0]]);
  assign res_arr     = held_signed(dms_fixed[F_ARR[FIX_TAG_W-1:0]]);
  assign res_dm_err  = dms_dm_err_q;
  assign res_arr_err = dms_arr_err_q;
  assign res_chi2    = dms_chi2_over ? {HVF_DMCHI_W{1'b1}} : dms_chi2_fixed[HVF_DMCHI_W-1:0];

endmodule
