// each module uses only some of these constants
/* verilator lint_off UNUSEDPARAM */
// control registers
localparam [17:0] HVF_REG_ID = 18'h00000;
localparam [17:0] HVF_REG_BUILD = 18'h00004;
localparam [17:0] HVF_REG_BUILD2 = 18'h00008;
localparam [17:0] HVF_REG_CTRL = 18'h00010;
localparam [17:0] HVF_REG_STATUS = 18'h00014;
localparam [17:0] HVF_REG_SWITCH = 18'h00018;
localparam [17:0] HVF_REG_BANK_REFS = 18'h0001C;
localparam [17:0] HVF_REG_RING_BASE_LO = 18'h00020;
localparam [17:0] HVF_REG_RING_BASE_HI = 18'h00024;
localparam [17:0] HVF_REG_BEAM_STRIDE_LO = 18'h00028;
localparam [17:0] HVF_REG_BEAM_STRIDE_HI = 18'h0002C;
localparam [17:0] HVF_REG_RING_DEPTH = 18'h00030;
localparam [17:0] HVF_REG_MARGIN = 18'h00034;
localparam [17:0] HVF_REG_AGE_TICK = 18'h00038;
localparam [17:0] HVF_REG_TIMEOUT = 18'h0003C;
localparam [17:0] HVF_REG_IRQ_STATUS = 18'h00040;
localparam [17:0] HVF_REG_IRQ_ENABLE = 18'h00044;
localparam [17:0] HVF_REG_IRQ_COUNT = 18'h00048;
localparam [17:0] HVF_REG_IRQ_TIME = 18'h0004C;
localparam [17:0] HVF_REG_COUNTER_CLEAR = 18'h00080;
localparam [17:0] HVF_REG_COUNTER0 = 18'h00100;

localparam [31:0] HVF_ID_VALUE = 32'h4856_4601;

// control fields
localparam integer HVF_CTRL_ENABLE = 0;
localparam integer HVF_CTRL_INGEST_EN = 1;
localparam integer HVF_CTRL_VECTOR_EN = 2;

// interrupt causes
localparam integer HVF_IRQ_W = 3;
localparam integer HVF_IRQ_RECORDS = 0;
localparam integer HVF_IRQ_ERROR = 1;
localparam integer HVF_IRQ_SWITCH_DONE = 2;

// table banks
localparam [17:0] HVF_BANK0_BASE = 18'h20000;
localparam [17:0] HVF_BANK1_BASE = 18'h30000;
localparam [15:0] HVF_TBL_DELAY = 16'h0000;
localparam [15:0] HVF_TBL_LOGFREQ = 16'h8000;
localparam [15:0] HVF_TBL_GAIN = 16'hC000;
localparam [15:0] HVF_TBL_MASK = 16'hE000;
localparam [15:0] HVF_TBL_CHANNELS = 16'hF000;
localparam [15:0] HVF_TBL_SUBBANDS = 16'hF004;
localparam [15:0] HVF_TBL_SB_CHANNELS = 16'hF008;
localparam [15:0] HVF_TBL_C_MAX = 16'hF00C;
localparam [15:0] HVF_TBL_FIT_MODE = 16'hF010;
localparam [15:0] HVF_TBL_MASK_MULT = 16'hF014;
localparam [15:0] HVF_TBL_DET_THRESH = 16'hF018;
localparam [15:0] HVF_TBL_DELAY_MODE = 16'hF01C;
localparam [15:0] HVF_TBL_WINDOW = 16'hF080;
localparam [15:0] HVF_TBL_EDGE = 16'hF100;
localparam [15:0] HVF_TBL_TAIL = 16'hF180;
localparam [15:0] HVF_TBL_REF_DELAY = 16'hF200;
localparam [15:0] HVF_TBL_SCALE = 16'hF300;
/* verilator lint_on UNUSEDPARAM */
