// each module uses only some of these constants
/* verilator lint_off UNUSEDPARAM */
`include "hvf_build.vh"

// build maximums
localparam integer HVF_CH_MAX = `HVF_CHANNELS;
localparam integer HVF_SB_MAX = `HVF_SUBBANDS;
localparam integer HVF_WIN_MAX = `HVF_MAX_WINDOW;
localparam integer HVF_AXI_AW = `HVF_AXI_ADDR_WIDTH;

// fixed sizes
localparam integer HVF_BEAMS = 32;
localparam integer HVF_BEAM_W = 5;
localparam integer HVF_QUEUE = 64;
localparam integer HVF_QUEUE_W = 6;
localparam integer HVF_LANES = 32;
localparam integer HVF_SBCH_MIN = 32;
localparam integer HVF_SBCH_MAX = 1024;
localparam integer HVF_GAIN_GRP = 64;
localparam integer HVF_WCODES = 16;
localparam integer HVF_WCODE_W = 4;
localparam integer HVF_SLOTS = 2;
localparam integer HVF_POOL_WORDS = 64;
localparam integer HVF_HIST_BINS = 64;
localparam integer HVF_HIST_OFFSET = 12;
localparam integer HVF_INVALID_RANGES = 32;
localparam integer HVF_TBL_LAT = 2;

// channel, group and subband indices
localparam integer HVF_GROUPS_MAX = HVF_CH_MAX / HVF_LANES;
localparam integer HVF_GROUP_W = $clog2(HVF_GROUPS_MAX);
localparam integer HVF_CH_W = $clog2(HVF_CH_MAX);
localparam integer HVF_CHCNT_W = $clog2(HVF_CH_MAX + 1);
localparam integer HVF_SB_W = $clog2(HVF_SB_MAX);
localparam integer HVF_SBCNT_W = $clog2(HVF_SB_MAX + 1);
localparam integer HVF_SBCH_W = $clog2(HVF_SBCH_MAX + 1);
localparam integer HVF_SBGRP_MAX = HVF_SBCH_MAX / HVF_LANES;
localparam integer HVF_SBGRP_W = $clog2(HVF_SBGRP_MAX);
localparam integer HVF_SBGRPCNT_W = $clog2(HVF_SBGRP_MAX + 1);
localparam integer HVF_POOL_W = $clog2(HVF_POOL_WORDS);
localparam integer HVF_POOLCNT_W = $clog2(HVF_POOL_WORDS + 1);
localparam integer HVF_GAINS_PER_BEAM = (HVF_CH_MAX + HVF_GAIN_GRP - 1) / HVF_GAIN_GRP;

// sequence numbers, ring and generation
localparam integer HVF_SEQ_W = 32;
localparam integer HVF_DEPTH_W = 16;
localparam integer HVF_DEPTH_MAX = 32768;
localparam integer HVF_GEN_W = 8;
localparam integer HVF_RANGE_W = 5;
localparam integer HVF_RANGE_OP_W = 2;
localparam integer HVF_RANGE_NONE = 0;
localparam integer HVF_RANGE_ADD = 1;
localparam integer HVF_RANGE_RETIRE = 2;

// candidate and delay
localparam integer HVF_DM_W = 16;
localparam integer HVF_SNR_W = 16;
localparam integer HVF_TAG_W = 16;
localparam integer HVF_EPOCH_W = 8;
localparam integer HVF_CONST_W = 24;
localparam integer HVF_CONST_FRAC = 20;
localparam integer HVF_DELAY_W = 16;
localparam integer HVF_DFRAC_W = 8;
localparam integer HVF_DENTRY_W = HVF_DELAY_W + HVF_DFRAC_W;
localparam integer HVF_WEIGHT_W = HVF_DFRAC_W + 1;
localparam integer HVF_H_W = 2 * HVF_DFRAC_W - 1;
localparam integer HVF_WIN_W = $clog2(HVF_WIN_MAX + 1);
localparam integer HVF_GUARD_W = 10;
localparam integer HVF_ROWOFF_W = 18;
localparam integer HVF_PRIO_W = 16;
localparam integer HVF_AGE_W = 16;

// integration state per channel
localparam integer HVF_SAMPLE_W = 8;
localparam integer HVF_ONS_W = HVF_SAMPLE_W + HVF_DFRAC_W + $clog2(HVF_WIN_MAX);
localparam integer HVF_OFS_W = HVF_SAMPLE_W + $clog2(2 * HVF_WIN_MAX);
localparam integer HVF_SQS_W = 2 * HVF_SAMPLE_W + $clog2(2 * HVF_WIN_MAX);
localparam integer HVF_MOM_W = HVF_SAMPLE_W + HVF_DFRAC_W + 2 * $clog2(HVF_WIN_MAX) + 1;
localparam integer HVF_TWT_W = HVF_DFRAC_W + $clog2(HVF_WIN_MAX) + 1;
localparam integer HVF_STATE_W = HVF_ONS_W + HVF_OFS_W + HVF_SQS_W + HVF_MOM_W;
localparam integer HVF_WORD_W = HVF_LANES * HVF_STATE_W;
localparam integer HVF_FW_LANE_W = HVF_STATE_W + HVF_H_W;
localparam integer HVF_FWORD_W = HVF_LANES * HVF_FW_LANE_W;
localparam integer HVF_BEAT_W = HVF_LANES * HVF_SAMPLE_W;
localparam integer HVF_DWORD_W = HVF_LANES * HVF_DENTRY_W;

// subband sums
localparam integer HVF_N_W = $clog2(2 * HVF_WIN_MAX + 1);
localparam integer HVF_V_W = HVF_SQS_W + $clog2(2 * HVF_WIN_MAX);
localparam integer HVF_X_W = HVF_ONS_W + $clog2(2 * HVF_WIN_MAX) + 1;
localparam integer HVF_GAIN_W = 16;
localparam integer HVF_F_W = HVF_X_W + HVF_GAIN_W + $clog2(HVF_SBCH_MAX);
localparam integer HVF_Q_W = HVF_V_W + 2 * HVF_GAIN_W + $clog2(HVF_SBCH_MAX);
localparam integer HVF_P_W = HVF_V_W + 2 * HVF_GAIN_W + HVF_H_W - 1 + $clog2(HVF_SBCH_MAX);
localparam integer HVF_U_W = HVF_Q_W + HVF_H_W + $clog2(HVF_WIN_MAX) + $clog2(3 * HVF_WIN_MAX);
localparam integer HVF_T_W = HVF_MOM_W + HVF_GAIN_W + $clog2(HVF_SBCH_MAX) + HVF_N_W;
localparam integer HVF_UT_W = HVF_Q_W + 15 + $clog2(HVF_WIN_MAX);
localparam integer HVF_EDGE_W = 16;
localparam integer HVF_EDGE_FRAC = 8;
localparam integer HVF_SCALE_W = 17;
localparam integer HVF_SCALE_FRAC = 16;
localparam [HVF_SCALE_W-1:0] HVF_SCALE_ONE = 17'h10000;
localparam integer HVF_LF_W = 16;
localparam integer HVF_LF_FRAC = 14;
localparam integer HVF_MULT_W = 16;
localparam integer HVF_MULT_FRAC = 8;

// log domain and fit
localparam integer HVF_LOG_W = 24;
localparam integer HVF_LOG_FRAC = 16;
localparam integer HVF_Y_W = 28;
localparam integer HVF_Y_FRAC = 20;
localparam integer HVF_WM_W = 18;
localparam integer HVF_WE_W = 8;
localparam integer HVF_RES_W = 32;
localparam integer HVF_RES_FRAC = 16;
localparam integer HVF_CHI_FRAC = 8;
localparam integer HVF_DET_W = 32;
localparam integer HVF_TAU_W = 32;
localparam integer HVF_TAU_FRAC = 16;
localparam integer HVF_DMCHI_W = 24;
localparam integer HVF_RES_WORDS = 7;
localparam integer HVF_VEC_SB_WORDS = 7;

// axi
localparam integer HVF_AXI_DW = 256;
localparam integer HVF_AXI_SW = HVF_AXI_DW / 8;
localparam integer HVF_AXI_IDW = 2;
localparam integer HVF_RD_IDS = 4;
localparam integer HVF_RD_OUTSTANDING = 32;
localparam integer HVF_WR_OUTSTANDING = 64;
localparam integer HVF_BURST_BYTES = 256;
localparam integer HVF_BURST_BEATS = 8;

// streams and apb
localparam integer HVF_SPEC_W = 32;
localparam integer HVF_CAND_W = 128;
localparam integer HVF_REC_W = 64;
localparam integer HVF_APB_AW = 18;
localparam integer HVF_APB_DW = 32;
/* verilator lint_on UNUSEDPARAM */
