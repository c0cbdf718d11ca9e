module hvf_cand_pack (
    cfg_bank_param,
    cfg_bank_win,
    pack_beam,
    pack_seq,
    pack_dm,
    pack_wcode,
    pack_tag,
    pack_snr,
    pack_bank,
    pack_active,
    pack_gen,
    pack_first,
    pack_last,
    pack_drop,
    pack_job
);

  `include "hvf_params.vh"
  `include "hvf_defs.vh"

  input wire [2*HVF_BP_W-1:0] cfg_bank_param;
  input wire [2*HVF_WCODES*HVF_WENT_W-1:0] cfg_bank_win;
  input wire [HVF_JOB_BEAM_W-1:0] pack_beam;
  input wire [HVF_SEQ_W-1:0] pack_seq;
  input wire [HVF_DM_W-1:0] pack_dm;
  input wire [HVF_WCODE_W-1:0] pack_wcode;
  input wire [HVF_TAG_W-1:0] pack_tag;
  input wire [HVF_SNR_W-1:0] pack_snr;
  input wire pack_bank;
  input wire pack_active;
  input wire [HVF_GEN_W-1:0] pack_gen;
  input wire [HVF_SEQ_W-1:0] pack_first;
  input wire [HVF_SEQ_W-1:0] pack_last;
  input wire [HVF_REASON_W-1:0] pack_drop;
  output wire [HVF_JOB_W-1:0] pack_job;

  // the bank is referenced, so its epoch, window and delay mode cannot change under the job
  wire [HVF_WENT_W-1:0] pack_win = cfg_bank_win[{pack_bank, pack_wcode}*HVF_WENT_W+:HVF_WENT_W];
  wire [HVF_EPOCH_W-1:0] pack_epoch =
      cfg_bank_param[pack_bank*HVF_BP_W+HVF_BP_EPOCH_LSB+:HVF_EPOCH_W];
  wire pack_dmode = cfg_bank_param[pack_bank*HVF_BP_W+HVF_BP_DMODE_LSB];

  assign pack_job[HVF_JOB_BEAM_LSB+:HVF_JOB_BEAM_W] = pack_beam;
  assign pack_job[HVF_JOB_SEQ_LSB+:HVF_SEQ_W] = pack_seq;
  assign pack_job[HVF_JOB_DM_LSB+:HVF_DM_W] = pack_dm;
  assign pack_job[HVF_JOB_WCODE_LSB+:HVF_WCODE_W] = pack_wcode;
  assign pack_job[HVF_JOB_TAG_LSB+:HVF_TAG_W] = pack_tag;
  assign pack_job[HVF_JOB_SNR_LSB+:HVF_SNR_W] = pack_snr;
  assign pack_job[HVF_JOB_EPOCH_LSB+:HVF_EPOCH_W] = pack_active ? pack_epoch : {HVF_EPOCH_W{1'b0}};
  assign pack_job[HVF_JOB_BANK_LSB] = pack_bank;
  assign pack_job[HVF_JOB_GEN_LSB+:HVF_GEN_W] = pack_gen;
  assign pack_job[HVF_JOB_WIN_LSB+:HVF_WENT_W] = pack_active ? pack_win : {HVF_WENT_W{1'b0}};
  assign pack_job[HVF_JOB_FIRST_LSB+:HVF_SEQ_W] = pack_first;
  assign pack_job[HVF_JOB_LAST_LSB+:HVF_SEQ_W] = pack_last;
  assign pack_job[HVF_JOB_FLAGS_LSB+:HVF_FLAGS_W] = {HVF_FLAGS_W{1'b0}};
  assign pack_job[HVF_JOB_DROP_LSB+:HVF_REASON_W] = pack_drop;
  assign pack_job[HVF_JOB_REF_LSB] = pack_active;
  assign pack_job[HVF_JOB_DMODE_LSB] = pack_active & pack_dmode;

endmodule
