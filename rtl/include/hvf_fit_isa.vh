// each module uses only some of these constants
/* verilator lint_off UNUSEDPARAM */
// float format of the solve engine
localparam integer MANT_W = 32;
localparam integer FEXP_W = 12;
localparam integer FP_W = 1 + FEXP_W + MANT_W;

// instruction word
localparam integer OPND_W = 6;
localparam integer OP_W = 4;
localparam integer INSTR_W = OP_W + 3 * OPND_W;

// operations
localparam [OP_W-1:0] OP_END = 4'd0;
localparam [OP_W-1:0] OP_MUL = 4'd1;
localparam [OP_W-1:0] OP_ADD = 4'd2;
localparam [OP_W-1:0] OP_SUB = 4'd3;
localparam [OP_W-1:0] OP_DIV = 4'd4;
localparam [OP_W-1:0] OP_LDM = 4'd5;
localparam [OP_W-1:0] OP_CVT = 4'd6;
localparam [OP_W-1:0] OP_ERR = 4'd7;
localparam [OP_W-1:0] OP_CHKP = 4'd8;
localparam [OP_W-1:0] OP_CHKN = 4'd9;
/* verilator lint_on UNUSEDPARAM */
