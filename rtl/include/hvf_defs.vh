// each module uses only some of these constants
/* verilator lint_off UNUSEDPARAM */
// record types
localparam [3:0] HVF_REC_RESULT = 4'd1;
localparam [3:0] HVF_REC_DROP = 4'd2;
localparam [3:0] HVF_REC_VECTOR = 4'd3;

// drop reasons
localparam integer HVF_REASON_W = 4;
localparam [3:0] HVF_DROP_NONE = 4'd0;
localparam [3:0] HVF_DROP_DISABLED = 4'd1;
localparam [3:0] HVF_DROP_BAD_PARAM = 4'd2;
localparam [3:0] HVF_DROP_BAD_DM = 4'd3;
localparam [3:0] HVF_DROP_TOO_LONG = 4'd4;
localparam [3:0] HVF_DROP_EXPIRED = 4'd5;
localparam [3:0] HVF_DROP_FUTURE = 4'd6;
localparam [3:0] HVF_DROP_GENERATION = 4'd7;
localparam [3:0] HVF_DROP_QUEUE_FULL = 4'd8;
localparam [3:0] HVF_DROP_EVICTED = 4'd9;
localparam [3:0] HVF_DROP_TIMEOUT = 4'd10;

// result and subband flags
localparam integer HVF_FLAGS_W = 8;
localparam integer HVF_FLAG_GAP = 0;
localparam integer HVF_FLAG_RACE = 1;
localparam integer HVF_FLAG_RDERR = 2;
localparam integer HVF_FLAG_MASKED = 3;
localparam integer HVF_FLAG_NEG = 4;
localparam integer HVF_FLAG_TABLE = 5;
localparam integer HVF_FLAG_SINGULAR = 6;
localparam integer HVF_FLAG_ARRIVAL = 7;

// fit modes
localparam HVF_FIT_POWER_LAW = 1'b0;
localparam HVF_FIT_RUNNING = 1'b1;

// delay modes
localparam HVF_DELAY_NEAREST = 1'b0;
localparam HVF_DELAY_LINEAR = 1'b1;

// delay RAM entry: fraction in the low bits, whole rows above
localparam integer HVF_DENT_FRAC_LSB = 0;
localparam integer HVF_DENT_ROWS_LSB = HVF_DFRAC_W;

// record word 1 and the subband words of a fluence vector
localparam integer HVF_REC_W1_DMODE = 22;
localparam integer HVF_REC_W1_DM_SINGULAR = 21;
localparam integer HVF_VEC_QHI_LSB = 48;
localparam integer HVF_VEC_FLAGS_LSB = 40;
localparam integer HVF_VEC_COUNT_LSB = 16;
localparam integer HVF_VEC_X_LSB = 0;
localparam integer HVF_VEC_THI_LSB = 48;

// candidate beat fields
localparam integer HVF_CAND_SEQ_LSB = 0;
localparam integer HVF_CAND_DM_LSB = 32;
localparam integer HVF_CAND_WCODE_LSB = 48;
localparam integer HVF_CAND_BEAM_LSB = 52;
localparam integer HVF_CAND_BEAM_W = 6;
localparam integer HVF_CAND_SNR_LSB = 64;
localparam integer HVF_CAND_TAG_LSB = 80;

// spectrum header fields
localparam integer HVF_SPEC_BEAM_LSB = 0;
localparam integer HVF_SPEC_BEAM_W = 6;
localparam integer HVF_SPEC_TYPE_LSB = 28;
localparam [3:0] HVF_SPEC_TYPE = 4'hA;

// window entry: on, pre, post, guard, tail
localparam integer HVF_WENT_ON_LSB = 0;
localparam integer HVF_WENT_PRE_LSB = HVF_WENT_ON_LSB + HVF_WIN_W;
localparam integer HVF_WENT_POST_LSB = HVF_WENT_PRE_LSB + HVF_WIN_W;
localparam integer HVF_WENT_GUARD_LSB = HVF_WENT_POST_LSB + HVF_WIN_W;
localparam integer HVF_WENT_TAIL_LSB = HVF_WENT_GUARD_LSB + HVF_GUARD_W;
localparam integer HVF_WENT_W = HVF_WENT_TAIL_LSB + HVF_WIN_W;

// bank parameters, one bundle per bank
localparam integer HVF_BP_VALID_LSB = 0;
localparam integer HVF_BP_EPOCH_LSB = 1;
localparam integer HVF_BP_CHANNELS_LSB = HVF_BP_EPOCH_LSB + HVF_EPOCH_W;
localparam integer HVF_BP_SUBBANDS_LSB = HVF_BP_CHANNELS_LSB + HVF_CHCNT_W;
localparam integer HVF_BP_SBCH_LSB = HVF_BP_SUBBANDS_LSB + HVF_SBCNT_W;
localparam integer HVF_BP_CMAX_LSB = HVF_BP_SBCH_LSB + HVF_SBCH_W;
localparam integer HVF_BP_MODE_LSB = HVF_BP_CMAX_LSB + HVF_CONST_W;
localparam integer HVF_BP_DMODE_LSB = HVF_BP_MODE_LSB + 1;
localparam integer HVF_BP_MULT_LSB = HVF_BP_DMODE_LSB + 1;
localparam integer HVF_BP_DET_LSB = HVF_BP_MULT_LSB + HVF_MULT_W;
localparam integer HVF_BP_SMAX_LSB = HVF_BP_DET_LSB + HVF_DET_W;
localparam integer HVF_BP_W = HVF_BP_SMAX_LSB + HVF_SCALE_W;

// job descriptor
localparam integer HVF_JOB_BEAM_LSB = 0;
localparam integer HVF_JOB_BEAM_W = HVF_CAND_BEAM_W;
localparam integer HVF_JOB_SEQ_LSB = HVF_JOB_BEAM_LSB + HVF_JOB_BEAM_W;
localparam integer HVF_JOB_DM_LSB = HVF_JOB_SEQ_LSB + HVF_SEQ_W;
localparam integer HVF_JOB_WCODE_LSB = HVF_JOB_DM_LSB + HVF_DM_W;
localparam integer HVF_JOB_TAG_LSB = HVF_JOB_WCODE_LSB + HVF_WCODE_W;
localparam integer HVF_JOB_SNR_LSB = HVF_JOB_TAG_LSB + HVF_TAG_W;
localparam integer HVF_JOB_EPOCH_LSB = HVF_JOB_SNR_LSB + HVF_SNR_W;
localparam integer HVF_JOB_BANK_LSB = HVF_JOB_EPOCH_LSB + HVF_EPOCH_W;
localparam integer HVF_JOB_GEN_LSB = HVF_JOB_BANK_LSB + 1;
localparam integer HVF_JOB_WIN_LSB = HVF_JOB_GEN_LSB + HVF_GEN_W;
localparam integer HVF_JOB_FIRST_LSB = HVF_JOB_WIN_LSB + HVF_WENT_W;
localparam integer HVF_JOB_LAST_LSB = HVF_JOB_FIRST_LSB + HVF_SEQ_W;
localparam integer HVF_JOB_FLAGS_LSB = HVF_JOB_LAST_LSB + HVF_SEQ_W;
localparam integer HVF_JOB_DROP_LSB = HVF_JOB_FLAGS_LSB + HVF_FLAGS_W;
localparam integer HVF_JOB_REF_LSB = HVF_JOB_DROP_LSB + HVF_REASON_W;
localparam integer HVF_JOB_DMODE_LSB = HVF_JOB_REF_LSB + 1;
localparam integer HVF_JOB_W = HVF_JOB_DMODE_LSB + 1;

// event lines, one counter each
localparam integer HVF_EVT_W = 32;
localparam integer HVF_EVT_ROW_OK = 0;
localparam integer HVF_EVT_ROW_INVALID = 1;
localparam integer HVF_EVT_PKT_SHORT = 2;
localparam integer HVF_EVT_PKT_LONG = 3;
localparam integer HVF_EVT_PKT_NOBUF = 4;
localparam integer HVF_EVT_PKT_BACKWARD = 5;
localparam integer HVF_EVT_RESTART = 6;
localparam integer HVF_EVT_WR_ERROR = 7;
localparam integer HVF_EVT_PKT_DISCARD = 8;
localparam integer HVF_EVT_CAND_IN = 9;
localparam integer HVF_EVT_CAND_ADMIT = 10;
localparam integer HVF_EVT_DISPATCH = 11;
localparam integer HVF_EVT_RESULT = 12;
localparam integer HVF_EVT_DROP = 13;
localparam integer HVF_EVT_RD_ERROR = 14;
localparam integer HVF_EVT_APB_REFUSED = 15;
localparam integer HVF_EVT_SWITCH_REFUSED = 16;
localparam integer HVF_EVT_SWITCH_DONE = 17;
localparam integer HVF_EVT_RACE = 18;
localparam integer HVF_EVT_GAP = 19;
localparam integer HVF_EVT_GEN_BUMP = 20;
localparam integer HVF_EVT_DROP_REASON0 = 21;
/* verilator lint_on UNUSEDPARAM */
