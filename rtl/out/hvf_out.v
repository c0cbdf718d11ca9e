module hvf_out (
    clk,
    rst_n,
    cnd_drop_valid,
    cnd_drop_ready,
    cnd_drop_job,
    fit_res_valid,
    fit_res_ready,
    fit_res_job,
    fit_res_index,
    fit_res_err,
    fit_res_curv,
    fit_res_amp,
    fit_res_chi2,
    fit_res_count,
    fit_res_flags,
    fit_res_drop,
    fit_res_vec,
    fit_res_dm,
    fit_res_dm_err,
    fit_res_arr,
    fit_res_arr_err,
    fit_res_dm_chi2,
    fit_res_dm_count,
    fit_res_dm_singular,
    fit_vec_valid,
    fit_vec_ready,
    fit_vec_data,
    fit_vec_last,
    evt_in,
    cfg_ob_wr,
    cfg_ob_rd,
    cfg_ob_addr,
    cfg_ob_wdata,
    out_ob_rdata,
    m_axis_rec_tvalid,
    m_axis_rec_tready,
    m_axis_rec_tdata,
    m_axis_rec_tlast,
    out_ref_release,
    out_ref_bank,
    irq
);

  `include "hvf_params.vh"
  `include "hvf_defs.vh"

  localparam integer OB_AW = 7;
  localparam integer COUNT_W = 7;
  localparam integer WORD_IDX_W = 3;

  // record word 0 and 1 fields
  localparam integer W0_SEQ_LSB = 0;
  localparam integer W0_TAG_LSB = 32;
  localparam integer W0_WCODE_LSB = 48;
  localparam integer W0_EPOCH_LSB = 52;
  localparam integer W0_TYPE_LSB = 60;
  localparam integer W1_SNR_LSB = 0;
  localparam integer W1_COUNT_LSB = 23;
  localparam integer W1_FLAGS_LSB = 30;
  localparam integer W1_REASON_LSB = 38;
  localparam integer W1_BEAM_LSB = 42;
  localparam integer W1_DM_LSB = 48;
  localparam integer W4_COUNT_PAD = HVF_RES_W - HVF_DMCHI_W - COUNT_W;

  // last word index of each record
  localparam [WORD_IDX_W-1:0] DROP_LAST = 3'd1;
  localparam integer RESULT_WORDS_LAST = HVF_RES_WORDS - 1;
  localparam [WORD_IDX_W-1:0] RESULT_LAST = RESULT_WORDS_LAST[WORD_IDX_W-1:0];
  localparam [WORD_IDX_W-1:0] WORD_ONE = 3'd1;

  // engine states
  localparam [2:0] ENG_IDLE = 3'd0;
  localparam [2:0] ENG_RECORD = 3'd1;
  localparam [2:0] ENG_VEC_HEAD = 3'd2;
  localparam [2:0] ENG_VEC_DATA = 3'd3;
  localparam [2:0] ENG_VEC_SKIP = 3'd4;

  // skid payload: word, last, retire, reference, bank, drop, reason
  localparam integer SK_LAST = HVF_REC_W;
  localparam integer SK_RETIRE = SK_LAST + 1;
  localparam integer SK_REF = SK_RETIRE + 1;
  localparam integer SK_BANK = SK_REF + 1;
  localparam integer SK_DROP = SK_BANK + 1;
  localparam integer SK_REASON_LSB = SK_DROP + 1;
  localparam integer SK_W = SK_REASON_LSB + HVF_REASON_W;

  input wire clk;
  input wire rst_n;
  input wire cnd_drop_valid;
  output wire cnd_drop_ready;
  input wire [HVF_JOB_W-1:0] cnd_drop_job;
  input wire fit_res_valid;
  output wire fit_res_ready;
  input wire [HVF_JOB_W-1:0] fit_res_job;
  input wire [HVF_RES_W-1:0] fit_res_index;
  input wire [HVF_RES_W-1:0] fit_res_err;
  input wire [HVF_RES_W-1:0] fit_res_curv;
  input wire [HVF_RES_W-1:0] fit_res_amp;
  input wire [HVF_RES_W-1:0] fit_res_chi2;
  input wire [COUNT_W-1:0] fit_res_count;
  input wire [HVF_FLAGS_W-1:0] fit_res_flags;
  input wire [HVF_REASON_W-1:0] fit_res_drop;
  input wire fit_res_vec;
  input wire [HVF_RES_W-1:0] fit_res_dm;
  input wire [HVF_RES_W-1:0] fit_res_dm_err;
  input wire [HVF_RES_W-1:0] fit_res_arr;
  input wire [HVF_RES_W-1:0] fit_res_arr_err;
  input wire [HVF_DMCHI_W-1:0] fit_res_dm_chi2;
  input wire [COUNT_W-1:0] fit_res_dm_count;
  input wire fit_res_dm_singular;
  input wire fit_vec_valid;
  output wire fit_vec_ready;
  input wire [HVF_REC_W-1:0] fit_vec_data;
  input wire fit_vec_last;
  input wire [HVF_EVT_W-1:0] evt_in;
  input wire cfg_ob_wr;
  input wire cfg_ob_rd;
  input wire [OB_AW-1:0] cfg_ob_addr;
  input wire [HVF_APB_DW-1:0] cfg_ob_wdata;
  output wire [HVF_APB_DW-1:0] out_ob_rdata;
  output wire m_axis_rec_tvalid;
  input wire m_axis_rec_tready;
  output wire [HVF_REC_W-1:0] m_axis_rec_tdata;
  output wire m_axis_rec_tlast;
  output wire out_ref_release;
  output wire out_ref_bank;
  output wire irq;

  reg [2:0] oe_state_q;
  reg [WORD_IDX_W-1:0] oe_word_q;
  reg oe_prio_drop_q;
  reg oe_drop_q;
  reg oe_vec_q;
  reg oe_ref_q;
  reg oe_bank_q;
  reg [HVF_REASON_W-1:0] oe_reason_q;
  reg [HVF_REC_W-1:0] oe_word0_q;
  reg [HVF_REC_W-1:0] oe_word1_q;
  reg [HVF_REC_W-1:0] oe_word2_q;
  reg [HVF_REC_W-1:0] oe_word3_q;
  reg [HVF_REC_W-1:0] oe_word4_q;
  reg [HVF_REC_W-1:0] oe_word5_q;
  reg [HVF_REC_W-1:0] oe_word6_q;
  reg oe_release_q;
  reg oe_release_bank_q;

  wire sk_ready;
  wire sk_valid;
  wire [SK_W-1:0] sk_data;

  // arbitration at record boundaries, alternating when both wait
  wire oe_in_record = (oe_state_q == ENG_RECORD);
  wire [WORD_IDX_W-1:0] oe_last_word = oe_drop_q ? DROP_LAST : RESULT_LAST;
  wire oe_at_last = oe_in_record & (oe_word_q == oe_last_word);
  wire oe_unit_end = oe_at_last & sk_ready & ~oe_vec_q;
  wire oe_free = (oe_state_q == ENG_IDLE) | oe_unit_end;
  wire oe_pick_drop = cnd_drop_valid & (~fit_res_valid | oe_prio_drop_q);
  wire oe_pick_res = fit_res_valid & (~cnd_drop_valid | ~oe_prio_drop_q);
  wire oe_grant_drop = oe_free & oe_pick_drop;
  wire oe_grant_res = oe_free & oe_pick_res;
  wire oe_grant = oe_grant_drop | oe_grant_res;

  // record formatting at the grant
  wire [HVF_JOB_W-1:0] oe_job = oe_grant_drop ? cnd_drop_job : fit_res_job;
  wire [HVF_REASON_W-1:0] oe_reason = oe_grant_drop ? cnd_drop_job[HVF_JOB_DROP_LSB+:HVF_REASON_W] :
      fit_res_drop;
  wire oe_as_drop = oe_grant_drop | (fit_res_drop != {HVF_REASON_W{1'b0}});
  wire [3:0] oe_type = oe_as_drop ? HVF_REC_DROP : HVF_REC_RESULT;

  // drop records carry no flags and no subband count
  wire [HVF_FLAGS_W-1:0] oe_flags = oe_as_drop ? {HVF_FLAGS_W{1'b0}} : fit_res_flags;
  wire [COUNT_W-1:0] oe_count = oe_as_drop ? {COUNT_W{1'b0}} : fit_res_count;
  wire [HVF_REASON_W-1:0] oe_word_reason = oe_as_drop ? oe_reason : {HVF_REASON_W{1'b0}};

  reg [HVF_REC_W-1:0] oe_word0;
  reg [HVF_REC_W-1:0] oe_word1;
  always @(*) begin
    oe_word0 = {HVF_REC_W{1'b0}};
    oe_word0[W0_SEQ_LSB+:HVF_SEQ_W] = oe_job[HVF_JOB_SEQ_LSB+:HVF_SEQ_W];
    oe_word0[W0_TAG_LSB+:HVF_TAG_W] = oe_job[HVF_JOB_TAG_LSB+:HVF_TAG_W];
    oe_word0[W0_WCODE_LSB+:HVF_WCODE_W] = oe_job[HVF_JOB_WCODE_LSB+:HVF_WCODE_W];
    oe_word0[W0_EPOCH_LSB+:HVF_EPOCH_W] = oe_job[HVF_JOB_EPOCH_LSB+:HVF_EPOCH_W];
    oe_word0[W0_TYPE_LSB+:4] = oe_type;
    oe_word1 = {HVF_REC_W{1'b0}};
    oe_word1[W1_SNR_LSB+:HVF_SNR_W] = oe_job[HVF_JOB_SNR_LSB+:HVF_SNR_W];
    oe_word1[W1_COUNT_LSB+:COUNT_W] = oe_count;
    oe_word1[W1_FLAGS_LSB+:HVF_FLAGS_W] = oe_flags;
    oe_word1[W1_REASON_LSB+:HVF_REASON_W] = oe_word_reason;
    oe_word1[W1_BEAM_LSB+:HVF_JOB_BEAM_W] = oe_job[HVF_JOB_BEAM_LSB+:HVF_JOB_BEAM_W];
    oe_word1[W1_DM_LSB+:HVF_DM_W] = oe_job[HVF_JOB_DM_LSB+:HVF_DM_W];
    oe_word1[HVF_REC_W1_DMODE] = ~oe_as_drop & oe_job[HVF_JOB_DMODE_LSB];
    oe_word1[HVF_REC_W1_DM_SINGULAR] = ~oe_as_drop & fit_res_dm_singular;
  end

  // DM count and chi-square, low half of word 4
  wire [HVF_RES_W-1:0] oe_dm_fit = {{W4_COUNT_PAD{1'b0}}, fit_res_dm_count, fit_res_dm_chi2};

  // word sequencing
  reg oe_emit;
  reg [HVF_REC_W-1:0] oe_emit_word;
  reg oe_emit_last;
  reg oe_emit_retire;
  reg [2:0] oe_state_next;
  reg [WORD_IDX_W-1:0] oe_word_next;
  reg oe_vec_ready;

  always @(*) begin
    oe_emit        = 1'b0;
    oe_emit_word   = oe_word0_q;
    oe_emit_last   = 1'b0;
    oe_emit_retire = 1'b0;
    oe_state_next  = oe_state_q;
    oe_word_next   = oe_word_q;
    oe_vec_ready   = 1'b0;
    case (oe_state_q)
      ENG_RECORD: begin
        oe_emit = 1'b1;
        case (oe_word_q)
          3'd0: oe_emit_word = oe_word0_q;
          3'd1: oe_emit_word = oe_word1_q;
          3'd2: oe_emit_word = oe_word2_q;
          3'd3: oe_emit_word = oe_word3_q;
          3'd4: oe_emit_word = oe_word4_q;
          3'd5: oe_emit_word = oe_word5_q;
          default: oe_emit_word = oe_word6_q;
        endcase
        oe_emit_last   = oe_at_last;
        oe_emit_retire = oe_at_last & (~oe_vec_q | oe_drop_q);
        if (sk_ready) begin
          if (!oe_at_last) begin
            oe_word_next = oe_word_q + WORD_ONE;
          end else if (oe_vec_q && !oe_drop_q) begin
            oe_state_next = ENG_VEC_HEAD;
          end else if (oe_vec_q) begin
            oe_state_next = ENG_VEC_SKIP;
          end else begin
            oe_state_next = ENG_IDLE;
          end
        end
      end
      ENG_VEC_HEAD: begin
        oe_emit = 1'b1;
        oe_emit_word = oe_word0_q;
        oe_emit_word[W0_TYPE_LSB+:4] = HVF_REC_VECTOR;
        if (sk_ready) begin
          oe_state_next = ENG_VEC_DATA;
        end
      end
      ENG_VEC_DATA: begin
        oe_emit        = fit_vec_valid;
        oe_emit_word   = fit_vec_data;
        oe_emit_last   = fit_vec_last;
        oe_emit_retire = fit_vec_last;
        oe_vec_ready   = sk_ready;
        if (sk_ready && fit_vec_valid && fit_vec_last) begin
          oe_state_next = ENG_IDLE;
        end
      end
      ENG_VEC_SKIP: begin
        // a dropped job's vector is consumed and not sent
        oe_vec_ready = 1'b1;
        if (fit_vec_valid && fit_vec_last) begin
          oe_state_next = ENG_IDLE;
        end
      end
      default: ;
    endcase
    if (oe_grant) begin
      oe_state_next = ENG_RECORD;
      oe_word_next  = {WORD_IDX_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oe_state_q     <= ENG_IDLE;
      oe_word_q      <= {WORD_IDX_W{1'b0}};
      oe_prio_drop_q <= 1'b0;
      oe_drop_q      <= 1'b0;
      oe_vec_q       <= 1'b0;
      oe_ref_q       <= 1'b0;
      oe_bank_q      <= 1'b0;
      oe_reason_q    <= {HVF_REASON_W{1'b0}};
      oe_word0_q     <= {HVF_REC_W{1'b0}};
      oe_word1_q     <= {HVF_REC_W{1'b0}};
      oe_word2_q     <= {HVF_REC_W{1'b0}};
      oe_word3_q     <= {HVF_REC_W{1'b0}};
      oe_word4_q     <= {HVF_REC_W{1'b0}};
      oe_word5_q     <= {HVF_REC_W{1'b0}};
      oe_word6_q     <= {HVF_REC_W{1'b0}};
    end else begin
      oe_state_q <= oe_state_next;
      oe_word_q  <= oe_word_next;
      if (oe_grant) begin
        oe_prio_drop_q <= oe_grant_res;
        oe_drop_q      <= oe_as_drop;
        oe_vec_q       <= oe_grant_res & fit_res_vec;
        oe_ref_q       <= oe_job[HVF_JOB_REF_LSB];
        oe_bank_q      <= oe_job[HVF_JOB_BANK_LSB];
        oe_reason_q    <= oe_reason;
        oe_word0_q     <= oe_word0;
        oe_word1_q     <= oe_word1;
        oe_word2_q     <= {fit_res_index, fit_res_err};
        oe_word3_q     <= {fit_res_curv, fit_res_amp};
        oe_word4_q     <= {fit_res_chi2, oe_dm_fit};
        oe_word5_q     <= {fit_res_dm, fit_res_dm_err};
        oe_word6_q     <= {fit_res_arr, fit_res_arr_err};
      end
    end
  end

  // output register
  wire [SK_W-1:0] sk_push_data = {
    oe_reason_q, oe_drop_q, oe_bank_q, oe_ref_q, oe_emit_retire, oe_emit_last, oe_emit_word
  };

  hvf_skid #(
      .WIDTH(SK_W)
  ) u_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(oe_emit),
      .s_ready(sk_ready),
      .s_data (sk_push_data),
      .m_valid(sk_valid),
      .m_ready(m_axis_rec_tready),
      .m_data (sk_data)
  );

  // retirement at the sink
  wire                       oe_accept = sk_valid & m_axis_rec_tready;
  wire                       oe_retire = oe_accept & sk_data[SK_RETIRE];
  wire                       oe_retire_drop = oe_retire & sk_data[SK_DROP];
  wire    [HVF_REASON_W-1:0] oe_retire_reason = sk_data[SK_REASON_LSB+:HVF_REASON_W];

  reg     [   HVF_EVT_W-1:0] oe_rec_evt;
  integer                    reason;
  always @(*) begin
    oe_rec_evt = {HVF_EVT_W{1'b0}};
    oe_rec_evt[HVF_EVT_RESULT] = oe_retire & ~sk_data[SK_DROP];
    oe_rec_evt[HVF_EVT_DROP] = oe_retire_drop;
    for (reason = 1; reason <= HVF_DROP_TIMEOUT; reason = reason + 1) begin
      oe_rec_evt[HVF_EVT_DROP_REASON0+reason-1] = oe_retire_drop &
          (oe_retire_reason == reason[HVF_REASON_W-1:0]);
    end
  end

  // the reference retires at the edge after the last word, so the sink's ready
  // reaches no logic of the configuration unit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oe_release_q      <= 1'b0;
      oe_release_bank_q <= 1'b0;
    end else begin
      oe_release_q      <= oe_retire & sk_data[SK_REF];
      oe_release_bank_q <= sk_data[SK_BANK];
    end
  end

  // counters, interrupt and forwarded registers
  hvf_out_regs u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .evt_in      (evt_in),
      .rec_evt     (oe_rec_evt),
      .rec_retire  (oe_retire),
      .cfg_ob_wr   (cfg_ob_wr),
      .cfg_ob_rd   (cfg_ob_rd),
      .cfg_ob_addr (cfg_ob_addr),
      .cfg_ob_wdata(cfg_ob_wdata),
      .out_ob_rdata(out_ob_rdata),
      .irq         (irq)
  );

  assign cnd_drop_ready = oe_grant_drop;
  assign fit_res_ready = oe_grant_res;
  assign fit_vec_ready = oe_vec_ready;
  assign m_axis_rec_tvalid = sk_valid;
  assign m_axis_rec_tdata = sk_data[HVF_REC_W-1:0];
  // tlast is gated by tvalid, because the skid data has no reset value
  assign m_axis_rec_tlast = sk_data[SK_LAST] & sk_valid;
  assign out_ref_release = oe_release_q;
  assign out_ref_bank = oe_release_bank_q;

endmodule
