module hvf_fit_engine #(
    parameter integer SUM_W = 96,
    parameter integer PC_W = 8,
    parameter integer FIX_W = 32,
    parameter integer FIX_TAG_W = 4,
    parameter integer ROOT_W = 32
) (
    clk,
    rst_n,
    job_start,
    start,
    entry,
    pc,
    program_word,
    dst,
    src_a,
    src_b,
    reg_a,
    reg_b,
    value_a,
    value_b,
    load_value,
    load_lsb,
    cvt_frac,
    cvt_unsigned,
    done,
    singular,
    cvt_valid,
    cvt_tag,
    cvt_value,
    root_valid,
    root_value
);

  `include "hvf_fit_isa.vh"

  localparam integer REGS = 32;
  localparam integer REG_W = 5;
  localparam integer OUTSTANDING_W = 5;

  input wire clk;
  input wire rst_n;
  input wire job_start;
  input wire start;
  input wire [PC_W-1:0] entry;
  output wire [PC_W-1:0] pc;
  input wire [INSTR_W-1:0] program_word;
  output wire [OPND_W-1:0] dst;
  output wire [OPND_W-1:0] src_a;
  output wire [OPND_W-1:0] src_b;
  output wire [FP_W-1:0] reg_a;
  output wire [FP_W-1:0] reg_b;
  input wire [FP_W-1:0] value_a;
  input wire [FP_W-1:0] value_b;
  input wire [SUM_W-1:0] load_value;
  input wire [FEXP_W-1:0] load_lsb;
  input wire [4:0] cvt_frac;
  input wire cvt_unsigned;
  output wire done;
  output wire singular;
  output wire cvt_valid;
  output wire [FIX_TAG_W-1:0] cvt_tag;
  output wire [FIX_W-1:0] cvt_value;
  output wire root_valid;
  output wire [ROOT_W-1:0] root_value;

  // fetched instruction
  reg [PC_W-1:0] eng_pc_q;
  reg eng_run_q;
  reg eng_fetched_q;
  reg eng_abort_q;
  reg eng_done_q;
  reg eng_singular_q;
  reg [INSTR_W-1:0] eng_instr_q;
  reg [REGS-1:0] eng_pending_q;
  reg [OUTSTANDING_W-1:0] eng_outstanding_q;
  reg [FP_W-1:0] eng_reg[0:REGS-1];

  wire [OP_W-1:0] eng_op = eng_instr_q[INSTR_W-1-:OP_W];
  wire [OPND_W-1:0] eng_dst = eng_instr_q[3*OPND_W-1-:OPND_W];
  wire [OPND_W-1:0] eng_src_a = eng_instr_q[2*OPND_W-1-:OPND_W];
  wire [OPND_W-1:0] eng_src_b = eng_instr_q[OPND_W-1:0];

  wire eng_op_mul = (eng_op == OP_MUL);
  wire eng_op_add = (eng_op == OP_ADD) | (eng_op == OP_SUB);
  wire eng_op_div = (eng_op == OP_DIV);
  wire eng_op_ldm = (eng_op == OP_LDM);
  wire eng_op_cvt = (eng_op == OP_CVT);
  wire eng_op_err = (eng_op == OP_ERR);
  wire eng_op_chk = (eng_op == OP_CHKP) | (eng_op == OP_CHKN);
  wire eng_op_end = (eng_op == OP_END);
  wire eng_reads_a = eng_op_mul | eng_op_add | eng_op_div | eng_op_cvt | eng_op_err | eng_op_chk;
  wire eng_reads_b = eng_op_mul | eng_op_add | eng_op_div;
  wire eng_writes = eng_op_mul | eng_op_add | eng_op_div | eng_op_ldm;

  // operands at or above 32 are the program's constants
  wire eng_a_pending = ~eng_src_a[OPND_W-1] & eng_pending_q[eng_src_a[REG_W-1:0]];
  wire eng_b_pending = ~eng_src_b[OPND_W-1] & eng_pending_q[eng_src_b[REG_W-1:0]];
  wire eng_dst_pending = eng_pending_q[eng_dst[REG_W-1:0]];
  wire eng_div_busy;
  wire eng_idle = ~|eng_pending_q & ~|eng_outstanding_q;

  // issue in order
  wire eng_blocked = (eng_reads_a & eng_a_pending) | (eng_reads_b & eng_b_pending) |
      (eng_writes & eng_dst_pending) | (eng_op_div & eng_div_busy);
  wire eng_issue = eng_run_q & eng_fetched_q & ~eng_abort_q & ~eng_op_end & ~eng_blocked;
  wire eng_finish = eng_run_q & eng_fetched_q & (eng_abort_q | eng_op_end) & eng_idle;

  // singular when the checked value is negative, or also zero for CHKP
  wire eng_value_zero = ~|value_a[MANT_W-1:0];
  wire eng_value_negative = value_a[FP_W-1] & ~eng_value_zero;
  wire eng_check_fails = eng_issue & eng_op_chk &
      (eng_value_negative | ((eng_op == OP_CHKP) & eng_value_zero));

  // units
  wire eng_mul_valid;
  wire [REG_W-1:0] eng_mul_tag;
  wire [FP_W-1:0] eng_mul_value;
  wire eng_add_valid;
  wire [REG_W-1:0] eng_add_tag;
  wire [FP_W-1:0] eng_add_value;
  wire eng_div_valid;
  wire [REG_W-1:0] eng_div_tag;
  wire [FP_W-1:0] eng_div_value;
  wire eng_load_valid;
  wire [REG_W-1:0] eng_load_tag;
  wire [FP_W-1:0] eng_load_fp;

  hvf_fit_fpmul #(
      .MANT_W(MANT_W),
      .EXP_W (FEXP_W),
      .TAG_W (REG_W)
  ) u_fpmul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (eng_issue & eng_op_mul),
      .in_tag   (eng_dst[REG_W-1:0]),
      .in_a     (value_a),
      .in_b     (value_b),
      .out_valid(eng_mul_valid),
      .out_tag  (eng_mul_tag),
      .out_value(eng_mul_value)
  );

  hvf_fit_fpadd #(
      .MANT_W(MANT_W),
      .EXP_W (FEXP_W),
      .TAG_W (REG_W)
  ) u_fpadd (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (eng_issue & eng_op_add),
      .in_tag     (eng_dst[REG_W-1:0]),
      .in_subtract(eng_op == OP_SUB),
      .in_a       (value_a),
      .in_b       (value_b),
      .out_valid  (eng_add_valid),
      .out_tag    (eng_add_tag),
      .out_value  (eng_add_value)
  );

  hvf_fit_fpdiv #(
      .MANT_W(MANT_W),
      .EXP_W (FEXP_W),
      .TAG_W (REG_W)
  ) u_fpdiv (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (eng_issue & eng_op_div),
      .in_tag   (eng_dst[REG_W-1:0]),
      .in_a     (value_a),
      .in_b     (value_b),
      .busy     (eng_div_busy),
      .out_valid(eng_div_valid),
      .out_tag  (eng_div_tag),
      .out_value(eng_div_value)
  );

  hvf_fit_tofp #(
      .IN_W  (SUM_W),
      .MANT_W(MANT_W),
      .EXP_W (FEXP_W),
      .TAG_W (REG_W)
  ) u_tofp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (eng_issue & eng_op_ldm),
      .in_tag   (eng_dst[REG_W-1:0]),
      .in_value (load_value),
      .in_lsb   (load_lsb),
      .out_valid(eng_load_valid),
      .out_tag  (eng_load_tag),
      .out_value(eng_load_fp)
  );

  hvf_fit_fromfp #(
      .MANT_W(MANT_W),
      .EXP_W (FEXP_W),
      .OUT_W (FIX_W),
      .TAG_W (FIX_TAG_W)
  ) u_fromfp (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (eng_issue & eng_op_cvt),
      .in_tag     (eng_dst[FIX_TAG_W-1:0]),
      .in_value   (value_a),
      .in_frac    (cvt_frac),
      .in_unsigned(cvt_unsigned),
      .out_valid  (cvt_valid),
      .out_tag    (cvt_tag),
      .out_value  (cvt_value)
  );

  hvf_fit_root #(
      .MANT_W(MANT_W),
      .EXP_W (FEXP_W),
      .OUT_W (ROOT_W)
  ) u_root (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (eng_issue & eng_op_err),
      .in_value (value_a),
      .out_valid(root_valid),
      .out_value(root_value)
  );

  // scoreboard
  reg [REGS-1:0] eng_set_mask;
  reg [REGS-1:0] eng_clear_mask;
  always @(*) begin
    eng_set_mask   = {REGS{1'b0}};
    eng_clear_mask = {REGS{1'b0}};
    if (eng_issue & eng_writes) eng_set_mask[eng_dst[REG_W-1:0]] = 1'b1;
    if (eng_mul_valid) eng_clear_mask[eng_mul_tag] = 1'b1;
    if (eng_add_valid) eng_clear_mask[eng_add_tag] = 1'b1;
    if (eng_div_valid) eng_clear_mask[eng_div_tag] = 1'b1;
    if (eng_load_valid) eng_clear_mask[eng_load_tag] = 1'b1;
  end

  // conversions and roots in flight
  wire eng_out_start = eng_issue & (eng_op_cvt | eng_op_err);
  wire [OUTSTANDING_W-1:0] eng_outstanding_next = eng_outstanding_q +
      {{(OUTSTANDING_W - 1) {1'b0}}, eng_out_start} -
      {{(OUTSTANDING_W - 1) {1'b0}}, cvt_valid} -
      {{(OUTSTANDING_W - 1) {1'b0}}, root_valid};

  // control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_pc_q          <= {PC_W{1'b0}};
      eng_run_q         <= 1'b0;
      eng_fetched_q     <= 1'b0;
      eng_abort_q       <= 1'b0;
      eng_done_q        <= 1'b0;
      eng_singular_q    <= 1'b0;
      eng_instr_q       <= {INSTR_W{1'b0}};
      eng_pending_q     <= {REGS{1'b0}};
      eng_outstanding_q <= {OUTSTANDING_W{1'b0}};
    end else begin
      eng_done_q        <= eng_finish;
      eng_pending_q     <= (eng_pending_q & ~eng_clear_mask) | eng_set_mask;
      eng_outstanding_q <= eng_outstanding_next;
      if (job_start) begin
        eng_singular_q <= 1'b0;
      end else if (eng_check_fails) begin
        eng_singular_q <= 1'b1;
      end
      if (start) begin
        eng_run_q     <= 1'b1;
        eng_fetched_q <= 1'b0;
        eng_abort_q   <= 1'b0;
        eng_pc_q      <= entry;
      end else if (eng_finish) begin
        eng_run_q     <= 1'b0;
        eng_fetched_q <= 1'b0;
      end else begin
        if (eng_check_fails) begin
          eng_abort_q <= 1'b1;
        end
        if (eng_run_q & (~eng_fetched_q | eng_issue)) begin
          eng_instr_q   <= program_word;
          eng_pc_q      <= eng_pc_q + 1'b1;
          eng_fetched_q <= 1'b1;
        end
      end
    end
  end

  // register file, read only after the scoreboard clears
  always @(posedge clk) begin
    if (eng_mul_valid) eng_reg[eng_mul_tag] <= eng_mul_value;
    if (eng_add_valid) eng_reg[eng_add_tag] <= eng_add_value;
    if (eng_div_valid) eng_reg[eng_div_tag] <= eng_div_value;
    if (eng_load_valid) eng_reg[eng_load_tag] <= eng_load_fp;
  end

  assign pc       = eng_pc_q;
  assign dst      = eng_dst;
  assign src_a    = eng_src_a;
  assign src_b    = eng_src_b;
  assign reg_a    = eng_reg[eng_src_a[REG_W-1:0]];
  assign reg_b    = eng_reg[eng_src_b[REG_W-1:0]];
  assign done     = eng_done_q;
  assign singular = eng_singular_q;

endmodule
