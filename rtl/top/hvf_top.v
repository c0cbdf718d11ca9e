`include "hvf_build.vh"

module hvf_top (
    input wire clk,
    input wire rst_n,

    input  wire        s_axis_spec_tvalid,
    output wire        s_axis_spec_tready,
    input  wire [31:0] s_axis_spec_tdata,
    input  wire        s_axis_spec_tlast,

    input  wire         s_axis_cand_tvalid,
    output wire         s_axis_cand_tready,
    input  wire [127:0] s_axis_cand_tdata,

    output wire [                    1:0] m_axi_awid,
    output wire [`HVF_AXI_ADDR_WIDTH-1:0] m_axi_awaddr,
    output wire [                    7:0] m_axi_awlen,
    output wire [                    2:0] m_axi_awsize,
    output wire [                    1:0] m_axi_awburst,
    output wire                           m_axi_awlock,
    output wire [                    3:0] m_axi_awcache,
    output wire [                    2:0] m_axi_awprot,
    output wire [                    3:0] m_axi_awqos,
    output wire                           m_axi_awvalid,
    input  wire                           m_axi_awready,
    output wire [                  255:0] m_axi_wdata,
    output wire [                   31:0] m_axi_wstrb,
    output wire                           m_axi_wlast,
    output wire                           m_axi_wvalid,
    input  wire                           m_axi_wready,
    input  wire [                    1:0] m_axi_bid,
    input  wire [                    1:0] m_axi_bresp,
    input  wire                           m_axi_bvalid,
    output wire                           m_axi_bready,
    output wire [                    1:0] m_axi_arid,
    output wire [`HVF_AXI_ADDR_WIDTH-1:0] m_axi_araddr,
    output wire [                    7:0] m_axi_arlen,
    output wire [                    2:0] m_axi_arsize,
    output wire [                    1:0] m_axi_arburst,
    output wire                           m_axi_arlock,
    output wire [                    3:0] m_axi_arcache,
    output wire [                    2:0] m_axi_arprot,
    output wire [                    3:0] m_axi_arqos,
    output wire                           m_axi_arvalid,
    input  wire                           m_axi_arready,
    input  wire [                    1:0] m_axi_rid,
    input  wire [                  255:0] m_axi_rdata,
    input  wire [                    1:0] m_axi_rresp,
    input  wire                           m_axi_rlast,
    input  wire                           m_axi_rvalid,
    output wire                           m_axi_rready,

    output wire        m_axis_rec_tvalid,
    input  wire        m_axis_rec_tready,
    output wire [63:0] m_axis_rec_tdata,
    output wire        m_axis_rec_tlast,

    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [17:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    output wire irq
);

  `include "hvf_params.vh"
  `include "hvf_defs.vh"

  // reset
  wire                                rst_sync_n;
  wire                                port_rdy;

  // configuration
  wire                                cfg_enable;
  wire                                cfg_ingest_en;
  wire                                cfg_vector_en;
  wire [              HVF_AXI_AW-1:0] cfg_ring_base;
  wire [              HVF_AXI_AW-1:0] cfg_beam_stride;
  wire [             HVF_DEPTH_W-1:0] cfg_ring_depth;
  wire [                        15:0] cfg_margin;
  wire [                        31:0] cfg_age_tick;
  wire [                        31:0] cfg_timeout;
  wire                                cfg_active_valid;
  wire                                cfg_active_bank;
  wire [              2*HVF_BP_W-1:0] cfg_bank_param;
  wire [ 2*HVF_WCODES*HVF_WENT_W-1:0] cfg_bank_win;
  wire [ 2*HVF_WCODES*HVF_EDGE_W-1:0] cfg_bank_edge;
  wire [2*HVF_SB_MAX*HVF_CONST_W-1:0] cfg_bank_ref;
  wire [2*HVF_SB_MAX*HVF_SCALE_W-1:0] cfg_bank_scale;
  wire                                cfg_gen_bump;
  wire                                cfg_intake_hold;
  wire [           4*HVF_CONST_W-1:0] cfg_const_rd_data;
  wire [              8*HVF_LF_W-1:0] cfg_lf_rd_data;
  wire [                         7:0] cfg_mask_rd_data;
  wire [              HVF_GAIN_W-1:0] cfg_gain_rd_data;
  wire                                cfg_ob_wr;
  wire                                cfg_ob_rd;
  wire [                         6:0] cfg_ob_addr;
  wire [                        31:0] cfg_ob_wdata;
  wire [                        31:0] out_ob_rdata;
  wire [               HVF_EVT_W-1:0] cfg_evt;

  // ring broadcast
  wire                                ing_bc_valid;
  wire [              HVF_BEAM_W-1:0] ing_bc_beam;
  wire                                ing_bc_started;
  wire [               HVF_SEQ_W-1:0] ing_bc_issued;
  wire [               HVF_SEQ_W-1:0] ing_bc_committed;
  wire [               HVF_SEQ_W-1:0] ing_bc_oldest;
  wire [               HVF_SEQ_W-1:0] ing_bc_gen_start;
  wire [             HVF_DEPTH_W-1:0] ing_bc_issued_slot;
  wire [               HVF_GEN_W-1:0] ing_bc_gen;
  wire [          HVF_RANGE_OP_W-1:0] ing_bc_range_op;
  wire [             HVF_RANGE_W-1:0] ing_bc_range_idx;
  wire [               HVF_SEQ_W-1:0] ing_bc_range_first;
  wire [               HVF_SEQ_W-1:0] ing_bc_range_last;
  wire                                ing_bc_range_clear;
  wire                                ing_bump_busy;
  wire [               HVF_EVT_W-1:0] ing_evt;

  // candidates and jobs
  wire                                cnd_ref_take;
  wire [               HVF_EVT_W-1:0] cnd_evt;
  wire                                cnd_job_valid;
  wire                                cnd_job_ready;
  wire [               HVF_JOB_W-1:0] cnd_job;
  wire                                cnd_job_stale;
  wire                                cnd_drop_valid;
  wire                                cnd_drop_ready;
  wire [               HVF_JOB_W-1:0] cnd_drop_job;

  // delays and spans
  wire                                dly_const_rd_en;
  wire                                dly_const_rd_bank;
  wire [                HVF_CH_W-3:0] dly_const_rd_addr;
  wire [             HVF_DWORD_W-1:0] dly_rd_data;
  wire [             2*HVF_JOB_W-1:0] dly_slot_job;
  wire [               HVF_SLOTS-1:0] dly_slot_stale;
  wire                                dly_span_valid;
  wire                                dly_span_ready;
  wire                                dly_span_slot;
  wire [                HVF_SB_W-1:0] dly_span_sb;
  wire [            HVF_ROWOFF_W-1:0] dly_span_first;
  wire [            HVF_ROWOFF_W-1:0] dly_span_last;
  wire [               HVF_WIN_W-1:0] dly_span_tail;
  wire [             HVF_FLAGS_W-1:0] dly_span_flags;
  wire                                dly_span_sb_last;
  wire [               HVF_JOB_W-1:0] dly_span_job;

  // beats
  wire                                fch_bt_valid;
  wire                                fch_bt_slot;
  wire [                HVF_SB_W-1:0] fch_bt_sb;
  wire [            HVF_ROWOFF_W-1:0] fch_bt_row;
  wire [             HVF_SBGRP_W-1:0] fch_bt_group;
  wire [             HVF_GROUP_W-1:0] fch_bt_chgroup;
  wire                                fch_bt_first;
  wire                                fch_bt_last;
  wire                                fch_bt_sb_end;
  wire                                fch_bt_token;
  wire [             HVF_FLAGS_W-1:0] fch_bt_flags;
  wire [               HVF_WIN_W-1:0] fch_bt_tail;
  wire [            HVF_REASON_W-1:0] fch_bt_drop;
  wire                                fch_bt_job_end;
  wire [              HVF_BEAT_W-1:0] fch_bt_data;
  wire [               HVF_EVT_W-1:0] fch_evt;

  // integration
  wire                                int_dly_rd_en;
  wire                                int_dly_rd_slot;
  wire [             HVF_GROUP_W-1:0] int_dly_rd_group;
  wire                                int_slot_free;
  wire                                int_slot_free_id;
  wire                                int_fw_valid;
  wire [             HVF_FWORD_W-1:0] int_fw_data;
  wire [                HVF_SB_W-1:0] int_fw_sb;
  wire [             HVF_SBGRP_W-1:0] int_fw_group;
  wire                                int_fw_sb_end;
  wire                                int_fw_token;
  wire [             HVF_FLAGS_W-1:0] int_fw_flags;
  wire [               HVF_WIN_W-1:0] int_fw_tail;
  wire [            HVF_REASON_W-1:0] int_fw_drop;
  wire                                int_fw_job_end;
  wire [               HVF_JOB_W-1:0] int_fw_job;

  // masking
  wire                                msk_tbl_rd_en;
  wire                                msk_tbl_rd_bank;
  wire [                HVF_CH_W-4:0] msk_tbl_rd_addr;
  wire [              HVF_BEAM_W-1:0] msk_tbl_rd_beam;
  wire                                msk_credit_valid;
  wire [           HVF_POOLCNT_W-1:0] msk_credit_words;
  wire                                msk_sb_valid;
  wire                                msk_sb_ready;
  wire [                 HVF_F_W-1:0] msk_sb_f;
  wire [                 HVF_Q_W-1:0] msk_sb_q;
  wire [                 HVF_P_W-1:0] msk_sb_p;
  wire [                 HVF_T_W-1:0] msk_sb_t;
  wire [                HVF_LF_W-1:0] msk_sb_x;
  wire [              HVF_SBCH_W-1:0] msk_sb_count;
  wire [             HVF_FLAGS_W-1:0] msk_sb_flags;
  wire [               HVF_WIN_W-1:0] msk_sb_tail;
  wire [            HVF_REASON_W-1:0] msk_sb_drop;
  wire [                HVF_SB_W-1:0] msk_sb_idx;
  wire                                msk_sb_last;
  wire [               HVF_JOB_W-1:0] msk_sb_job;

  // logarithms
  wire                                log_sb_valid;
  wire                                log_sb_ready;
  wire [                 HVF_Y_W-1:0] log_sb_y;
  wire [                HVF_WM_W-1:0] log_sb_wm;
  wire [                HVF_WE_W-1:0] log_sb_we;
  wire [                 HVF_F_W-1:0] log_sb_f;
  wire [                 HVF_Q_W-1:0] log_sb_q;
  wire [                 HVF_P_W-1:0] log_sb_p;
  wire [                 HVF_T_W-1:0] log_sb_t;
  wire [               HVF_TAU_W-1:0] log_sb_tau;
  wire [                HVF_WM_W-1:0] log_sb_twm;
  wire [                HVF_WE_W-1:0] log_sb_twe;
  wire [               HVF_RES_W-1:0] log_sb_terr;
  wire [                HVF_LF_W-1:0] log_sb_x;
  wire [              HVF_SBCH_W-1:0] log_sb_count;
  wire [             HVF_FLAGS_W-1:0] log_sb_flags;
  wire [               HVF_WIN_W-1:0] log_sb_tail;
  wire [            HVF_REASON_W-1:0] log_sb_drop;
  wire [                HVF_SB_W-1:0] log_sb_idx;
  wire                                log_sb_last;
  wire [               HVF_JOB_W-1:0] log_sb_job;

  // fit
  wire                                fit_res_valid;
  wire                                fit_res_ready;
  wire [               HVF_JOB_W-1:0] fit_res_job;
  wire [               HVF_RES_W-1:0] fit_res_index;
  wire [               HVF_RES_W-1:0] fit_res_err;
  wire [               HVF_RES_W-1:0] fit_res_curv;
  wire [               HVF_RES_W-1:0] fit_res_amp;
  wire [               HVF_RES_W-1:0] fit_res_chi2;
  wire [                         6:0] fit_res_count;
  wire [             HVF_FLAGS_W-1:0] fit_res_flags;
  wire [            HVF_REASON_W-1:0] fit_res_drop;
  wire                                fit_res_vec;
  wire [               HVF_RES_W-1:0] fit_res_dm;
  wire [               HVF_RES_W-1:0] fit_res_dm_err;
  wire [               HVF_RES_W-1:0] fit_res_arr;
  wire [               HVF_RES_W-1:0] fit_res_arr_err;
  wire [             HVF_DMCHI_W-1:0] fit_res_dm_chi2;
  wire [                         6:0] fit_res_dm_count;
  wire                                fit_res_dm_singular;
  wire                                fit_vec_valid;
  wire                                fit_vec_ready;
  wire [                        63:0] fit_vec_data;
  wire                                fit_vec_last;

  // output
  wire                                out_ref_release;
  wire                                out_ref_bank;
  wire [               HVF_EVT_W-1:0] evt_all;

  assign evt_all = ing_evt | cnd_evt | fch_evt | cfg_evt;

  // fixed axi attributes
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;
  assign m_axi_awqos = 4'b0000;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'b000;
  assign m_axi_arqos = 4'b0000;

  hvf_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n),
      .port_rdy  (port_rdy)
  );

  hvf_cfg u_cfg (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .cfg_enable       (cfg_enable),
      .cfg_ingest_en    (cfg_ingest_en),
      .cfg_vector_en    (cfg_vector_en),
      .cfg_ring_base    (cfg_ring_base),
      .cfg_beam_stride  (cfg_beam_stride),
      .cfg_ring_depth   (cfg_ring_depth),
      .cfg_margin       (cfg_margin),
      .cfg_age_tick     (cfg_age_tick),
      .cfg_timeout      (cfg_timeout),
      .cfg_active_valid (cfg_active_valid),
      .cfg_active_bank  (cfg_active_bank),
      .cfg_bank_param   (cfg_bank_param),
      .cfg_bank_win     (cfg_bank_win),
      .cfg_bank_edge    (cfg_bank_edge),
      .cfg_bank_ref     (cfg_bank_ref),
      .cfg_bank_scale   (cfg_bank_scale),
      .cfg_gen_bump     (cfg_gen_bump),
      .cfg_intake_hold  (cfg_intake_hold),
      .ing_bump_busy    (ing_bump_busy),
      .cnd_ref_take     (cnd_ref_take),
      .out_ref_release  (out_ref_release),
      .out_ref_bank     (out_ref_bank),
      .dly_const_rd_en  (dly_const_rd_en),
      .dly_const_rd_bank(dly_const_rd_bank),
      .dly_const_rd_addr(dly_const_rd_addr),
      .cfg_const_rd_data(cfg_const_rd_data),
      .msk_tbl_rd_en    (msk_tbl_rd_en),
      .msk_tbl_rd_bank  (msk_tbl_rd_bank),
      .msk_tbl_rd_addr  (msk_tbl_rd_addr),
      .msk_tbl_rd_beam  (msk_tbl_rd_beam),
      .cfg_lf_rd_data   (cfg_lf_rd_data),
      .cfg_mask_rd_data (cfg_mask_rd_data),
      .cfg_gain_rd_data (cfg_gain_rd_data),
      .cfg_ob_wr        (cfg_ob_wr),
      .cfg_ob_rd        (cfg_ob_rd),
      .cfg_ob_addr      (cfg_ob_addr),
      .cfg_ob_wdata     (cfg_ob_wdata),
      .out_ob_rdata     (out_ob_rdata),
      .cfg_evt          (cfg_evt)
  );

  hvf_ingest u_ingest (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .port_rdy          (port_rdy),
      .s_axis_spec_tvalid(s_axis_spec_tvalid),
      .s_axis_spec_tready(s_axis_spec_tready),
      .s_axis_spec_tdata (s_axis_spec_tdata),
      .s_axis_spec_tlast (s_axis_spec_tlast),
      .cfg_ingest_en     (cfg_ingest_en),
      .cfg_ring_base     (cfg_ring_base),
      .cfg_beam_stride   (cfg_beam_stride),
      .cfg_ring_depth    (cfg_ring_depth),
      .cfg_active_bank   (cfg_active_bank),
      .cfg_bank_param    (cfg_bank_param),
      .cfg_gen_bump      (cfg_gen_bump),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .ing_bc_valid      (ing_bc_valid),
      .ing_bc_beam       (ing_bc_beam),
      .ing_bc_started    (ing_bc_started),
      .ing_bc_issued     (ing_bc_issued),
      .ing_bc_committed  (ing_bc_committed),
      .ing_bc_oldest     (ing_bc_oldest),
      .ing_bc_gen_start  (ing_bc_gen_start),
      .ing_bc_issued_slot(ing_bc_issued_slot),
      .ing_bc_gen        (ing_bc_gen),
      .ing_bc_range_op   (ing_bc_range_op),
      .ing_bc_range_idx  (ing_bc_range_idx),
      .ing_bc_range_first(ing_bc_range_first),
      .ing_bc_range_last (ing_bc_range_last),
      .ing_bc_range_clear(ing_bc_range_clear),
      .ing_bump_busy     (ing_bump_busy),
      .ing_evt           (ing_evt)
  );

  hvf_cand u_cand (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .s_axis_cand_tvalid(s_axis_cand_tvalid),
      .s_axis_cand_tready(s_axis_cand_tready),
      .s_axis_cand_tdata (s_axis_cand_tdata),
      .cfg_enable        (cfg_enable),
      .cfg_active_valid  (cfg_active_valid),
      .cfg_active_bank   (cfg_active_bank),
      .cfg_bank_param    (cfg_bank_param),
      .cfg_bank_win      (cfg_bank_win),
      .cfg_ring_depth    (cfg_ring_depth),
      .cfg_margin        (cfg_margin),
      .cfg_age_tick      (cfg_age_tick),
      .cfg_timeout       (cfg_timeout),
      .cfg_intake_hold   (cfg_intake_hold),
      .cfg_gen_bump      (cfg_gen_bump),
      .ing_bc_valid      (ing_bc_valid),
      .ing_bc_beam       (ing_bc_beam),
      .ing_bc_started    (ing_bc_started),
      .ing_bc_issued     (ing_bc_issued),
      .ing_bc_committed  (ing_bc_committed),
      .ing_bc_oldest     (ing_bc_oldest),
      .ing_bc_gen_start  (ing_bc_gen_start),
      .ing_bc_issued_slot(ing_bc_issued_slot),
      .ing_bc_gen        (ing_bc_gen),
      .ing_bc_range_op   (ing_bc_range_op),
      .ing_bc_range_idx  (ing_bc_range_idx),
      .ing_bc_range_first(ing_bc_range_first),
      .ing_bc_range_last (ing_bc_range_last),
      .ing_bc_range_clear(ing_bc_range_clear),
      .cnd_ref_take      (cnd_ref_take),
      .cnd_evt           (cnd_evt),
      .cnd_job_valid     (cnd_job_valid),
      .cnd_job_ready     (cnd_job_ready),
      .cnd_job           (cnd_job),
      .cnd_job_stale     (cnd_job_stale),
      .cnd_drop_valid    (cnd_drop_valid),
      .cnd_drop_ready    (cnd_drop_ready),
      .cnd_drop_job      (cnd_drop_job)
  );

  hvf_delay u_delay (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .cnd_job_valid    (cnd_job_valid),
      .cnd_job_ready    (cnd_job_ready),
      .cnd_job          (cnd_job),
      .cnd_job_stale    (cnd_job_stale),
      .ing_bc_valid     (ing_bc_valid),
      .ing_bc_beam      (ing_bc_beam),
      .ing_bc_gen       (ing_bc_gen),
      .cfg_gen_bump     (cfg_gen_bump),
      .cfg_bank_param   (cfg_bank_param),
      .cfg_bank_scale   (cfg_bank_scale),
      .dly_const_rd_en  (dly_const_rd_en),
      .dly_const_rd_bank(dly_const_rd_bank),
      .dly_const_rd_addr(dly_const_rd_addr),
      .cfg_const_rd_data(cfg_const_rd_data),
      .int_dly_rd_en    (int_dly_rd_en),
      .int_dly_rd_slot  (int_dly_rd_slot),
      .int_dly_rd_group (int_dly_rd_group),
      .dly_rd_data      (dly_rd_data),
      .int_slot_free    (int_slot_free),
      .int_slot_free_id (int_slot_free_id),
      .dly_slot_job     (dly_slot_job),
      .dly_slot_stale   (dly_slot_stale),
      .dly_span_valid   (dly_span_valid),
      .dly_span_ready   (dly_span_ready),
      .dly_span_slot    (dly_span_slot),
      .dly_span_sb      (dly_span_sb),
      .dly_span_first   (dly_span_first),
      .dly_span_last    (dly_span_last),
      .dly_span_tail    (dly_span_tail),
      .dly_span_flags   (dly_span_flags),
      .dly_span_sb_last (dly_span_sb_last),
      .dly_span_job     (dly_span_job)
  );

  hvf_fetch u_fetch (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .port_rdy          (port_rdy),
      .dly_span_valid    (dly_span_valid),
      .dly_span_ready    (dly_span_ready),
      .dly_span_slot     (dly_span_slot),
      .dly_span_sb       (dly_span_sb),
      .dly_span_first    (dly_span_first),
      .dly_span_last     (dly_span_last),
      .dly_span_tail     (dly_span_tail),
      .dly_span_flags    (dly_span_flags),
      .dly_span_sb_last  (dly_span_sb_last),
      .dly_span_job      (dly_span_job),
      .dly_slot_stale    (dly_slot_stale),
      .ing_bc_valid      (ing_bc_valid),
      .ing_bc_beam       (ing_bc_beam),
      .ing_bc_started    (ing_bc_started),
      .ing_bc_issued     (ing_bc_issued),
      .ing_bc_committed  (ing_bc_committed),
      .ing_bc_oldest     (ing_bc_oldest),
      .ing_bc_gen_start  (ing_bc_gen_start),
      .ing_bc_issued_slot(ing_bc_issued_slot),
      .ing_bc_gen        (ing_bc_gen),
      .ing_bc_range_op   (ing_bc_range_op),
      .ing_bc_range_idx  (ing_bc_range_idx),
      .ing_bc_range_first(ing_bc_range_first),
      .ing_bc_range_last (ing_bc_range_last),
      .ing_bc_range_clear(ing_bc_range_clear),
      .ing_bump_busy     (ing_bump_busy),
      .cfg_ring_base     (cfg_ring_base),
      .cfg_beam_stride   (cfg_beam_stride),
      .cfg_ring_depth    (cfg_ring_depth),
      .cfg_bank_param    (cfg_bank_param),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .msk_credit_valid  (msk_credit_valid),
      .msk_credit_words  (msk_credit_words),
      .fch_bt_valid      (fch_bt_valid),
      .fch_bt_slot       (fch_bt_slot),
      .fch_bt_sb         (fch_bt_sb),
      .fch_bt_row        (fch_bt_row),
      .fch_bt_group      (fch_bt_group),
      .fch_bt_chgroup    (fch_bt_chgroup),
      .fch_bt_first      (fch_bt_first),
      .fch_bt_last       (fch_bt_last),
      .fch_bt_sb_end     (fch_bt_sb_end),
      .fch_bt_token      (fch_bt_token),
      .fch_bt_flags      (fch_bt_flags),
      .fch_bt_tail       (fch_bt_tail),
      .fch_bt_drop       (fch_bt_drop),
      .fch_bt_job_end    (fch_bt_job_end),
      .fch_bt_data       (fch_bt_data),
      .fch_evt           (fch_evt)
  );

  hvf_integ u_integ (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .fch_bt_valid    (fch_bt_valid),
      .fch_bt_slot     (fch_bt_slot),
      .fch_bt_sb       (fch_bt_sb),
      .fch_bt_row      (fch_bt_row),
      .fch_bt_group    (fch_bt_group),
      .fch_bt_chgroup  (fch_bt_chgroup),
      .fch_bt_first    (fch_bt_first),
      .fch_bt_last     (fch_bt_last),
      .fch_bt_sb_end   (fch_bt_sb_end),
      .fch_bt_token    (fch_bt_token),
      .fch_bt_flags    (fch_bt_flags),
      .fch_bt_tail     (fch_bt_tail),
      .fch_bt_drop     (fch_bt_drop),
      .fch_bt_job_end  (fch_bt_job_end),
      .fch_bt_data     (fch_bt_data),
      .dly_rd_data     (dly_rd_data),
      .dly_slot_job    (dly_slot_job),
      .int_dly_rd_en   (int_dly_rd_en),
      .int_dly_rd_slot (int_dly_rd_slot),
      .int_dly_rd_group(int_dly_rd_group),
      .int_slot_free   (int_slot_free),
      .int_slot_free_id(int_slot_free_id),
      .int_fw_valid    (int_fw_valid),
      .int_fw_data     (int_fw_data),
      .int_fw_sb       (int_fw_sb),
      .int_fw_group    (int_fw_group),
      .int_fw_sb_end   (int_fw_sb_end),
      .int_fw_token    (int_fw_token),
      .int_fw_flags    (int_fw_flags),
      .int_fw_tail     (int_fw_tail),
      .int_fw_drop     (int_fw_drop),
      .int_fw_job_end  (int_fw_job_end),
      .int_fw_job      (int_fw_job)
  );

  hvf_mask u_mask (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .int_fw_valid    (int_fw_valid),
      .int_fw_data     (int_fw_data),
      .int_fw_sb       (int_fw_sb),
      .int_fw_group    (int_fw_group),
      .int_fw_sb_end   (int_fw_sb_end),
      .int_fw_token    (int_fw_token),
      .int_fw_flags    (int_fw_flags),
      .int_fw_tail     (int_fw_tail),
      .int_fw_drop     (int_fw_drop),
      .int_fw_job_end  (int_fw_job_end),
      .int_fw_job      (int_fw_job),
      .cfg_bank_param  (cfg_bank_param),
      .cfg_bank_edge   (cfg_bank_edge),
      .msk_tbl_rd_en   (msk_tbl_rd_en),
      .msk_tbl_rd_bank (msk_tbl_rd_bank),
      .msk_tbl_rd_addr (msk_tbl_rd_addr),
      .msk_tbl_rd_beam (msk_tbl_rd_beam),
      .cfg_lf_rd_data  (cfg_lf_rd_data),
      .cfg_mask_rd_data(cfg_mask_rd_data),
      .cfg_gain_rd_data(cfg_gain_rd_data),
      .msk_credit_valid(msk_credit_valid),
      .msk_credit_words(msk_credit_words),
      .msk_sb_valid    (msk_sb_valid),
      .msk_sb_ready    (msk_sb_ready),
      .msk_sb_f        (msk_sb_f),
      .msk_sb_q        (msk_sb_q),
      .msk_sb_p        (msk_sb_p),
      .msk_sb_t        (msk_sb_t),
      .msk_sb_x        (msk_sb_x),
      .msk_sb_count    (msk_sb_count),
      .msk_sb_flags    (msk_sb_flags),
      .msk_sb_tail     (msk_sb_tail),
      .msk_sb_drop     (msk_sb_drop),
      .msk_sb_idx      (msk_sb_idx),
      .msk_sb_last     (msk_sb_last),
      .msk_sb_job      (msk_sb_job)
  );

  hvf_log u_log (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .msk_sb_valid(msk_sb_valid),
      .msk_sb_ready(msk_sb_ready),
      .msk_sb_f    (msk_sb_f),
      .msk_sb_q    (msk_sb_q),
      .msk_sb_p    (msk_sb_p),
      .msk_sb_t    (msk_sb_t),
      .msk_sb_x    (msk_sb_x),
      .msk_sb_count(msk_sb_count),
      .msk_sb_flags(msk_sb_flags),
      .msk_sb_tail (msk_sb_tail),
      .msk_sb_drop (msk_sb_drop),
      .msk_sb_idx  (msk_sb_idx),
      .msk_sb_last (msk_sb_last),
      .msk_sb_job  (msk_sb_job),
      .log_sb_valid(log_sb_valid),
      .log_sb_ready(log_sb_ready),
      .log_sb_y    (log_sb_y),
      .log_sb_wm   (log_sb_wm),
      .log_sb_we   (log_sb_we),
      .log_sb_f    (log_sb_f),
      .log_sb_q    (log_sb_q),
      .log_sb_p    (log_sb_p),
      .log_sb_t    (log_sb_t),
      .log_sb_tau  (log_sb_tau),
      .log_sb_twm  (log_sb_twm),
      .log_sb_twe  (log_sb_twe),
      .log_sb_terr (log_sb_terr),
      .log_sb_x    (log_sb_x),
      .log_sb_count(log_sb_count),
      .log_sb_flags(log_sb_flags),
      .log_sb_tail (log_sb_tail),
      .log_sb_drop (log_sb_drop),
      .log_sb_idx  (log_sb_idx),
      .log_sb_last (log_sb_last),
      .log_sb_job  (log_sb_job)
  );

  hvf_fit u_fit (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .log_sb_valid       (log_sb_valid),
      .log_sb_ready       (log_sb_ready),
      .log_sb_y           (log_sb_y),
      .log_sb_wm          (log_sb_wm),
      .log_sb_we          (log_sb_we),
      .log_sb_f           (log_sb_f),
      .log_sb_q           (log_sb_q),
      .log_sb_p           (log_sb_p),
      .log_sb_t           (log_sb_t),
      .log_sb_tau         (log_sb_tau),
      .log_sb_twm         (log_sb_twm),
      .log_sb_twe         (log_sb_twe),
      .log_sb_terr        (log_sb_terr),
      .log_sb_x           (log_sb_x),
      .log_sb_count       (log_sb_count),
      .log_sb_flags       (log_sb_flags),
      .log_sb_tail        (log_sb_tail),
      .log_sb_drop        (log_sb_drop),
      .log_sb_idx         (log_sb_idx),
      .log_sb_last        (log_sb_last),
      .log_sb_job         (log_sb_job),
      .cfg_bank_param     (cfg_bank_param),
      .cfg_bank_ref       (cfg_bank_ref),
      .cfg_vector_en      (cfg_vector_en),
      .fit_res_valid      (fit_res_valid),
      .fit_res_ready      (fit_res_ready),
      .fit_res_job        (fit_res_job),
      .fit_res_index      (fit_res_index),
      .fit_res_err        (fit_res_err),
      .fit_res_curv       (fit_res_curv),
      .fit_res_amp        (fit_res_amp),
      .fit_res_chi2       (fit_res_chi2),
      .fit_res_count      (fit_res_count),
      .fit_res_flags      (fit_res_flags),
      .fit_res_drop       (fit_res_drop),
      .fit_res_vec        (fit_res_vec),
      .fit_res_dm         (fit_res_dm),
      .fit_res_dm_err     (fit_res_dm_err),
      .fit_res_arr        (fit_res_arr),
      .fit_res_arr_err    (fit_res_arr_err),
      .fit_res_dm_chi2    (fit_res_dm_chi2),
      .fit_res_dm_count   (fit_res_dm_count),
      .fit_res_dm_singular(fit_res_dm_singular),
      .fit_vec_valid      (fit_vec_valid),
      .fit_vec_ready      (fit_vec_ready),
      .fit_vec_data       (fit_vec_data),
      .fit_vec_last       (fit_vec_last)
  );

  hvf_out u_out (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .cnd_drop_valid     (cnd_drop_valid),
      .cnd_drop_ready     (cnd_drop_ready),
      .cnd_drop_job       (cnd_drop_job),
      .fit_res_valid      (fit_res_valid),
      .fit_res_ready      (fit_res_ready),
      .fit_res_job        (fit_res_job),
      .fit_res_index      (fit_res_index),
      .fit_res_err        (fit_res_err),
      .fit_res_curv       (fit_res_curv),
      .fit_res_amp        (fit_res_amp),
      .fit_res_chi2       (fit_res_chi2),
      .fit_res_count      (fit_res_count),
      .fit_res_flags      (fit_res_flags),
      .fit_res_drop       (fit_res_drop),
      .fit_res_vec        (fit_res_vec),
      .fit_res_dm         (fit_res_dm),
      .fit_res_dm_err     (fit_res_dm_err),
      .fit_res_arr        (fit_res_arr),
      .fit_res_arr_err    (fit_res_arr_err),
      .fit_res_dm_chi2    (fit_res_dm_chi2),
      .fit_res_dm_count   (fit_res_dm_count),
      .fit_res_dm_singular(fit_res_dm_singular),
      .fit_vec_valid      (fit_vec_valid),
      .fit_vec_ready      (fit_vec_ready),
      .fit_vec_data       (fit_vec_data),
      .fit_vec_last       (fit_vec_last),
      .evt_in             (evt_all),
      .cfg_ob_wr          (cfg_ob_wr),
      .cfg_ob_rd          (cfg_ob_rd),
      .cfg_ob_addr        (cfg_ob_addr),
      .cfg_ob_wdata       (cfg_ob_wdata),
      .out_ob_rdata       (out_ob_rdata),
      .m_axis_rec_tvalid  (m_axis_rec_tvalid),
      .m_axis_rec_tready  (m_axis_rec_tready),
      .m_axis_rec_tdata   (m_axis_rec_tdata),
      .m_axis_rec_tlast   (m_axis_rec_tlast),
      .out_ref_release    (out_ref_release),
      .out_ref_bank       (out_ref_bank),
      .irq                (irq)
  );

endmodule
