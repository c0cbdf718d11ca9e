module hvf_cfg (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    cfg_enable,
    cfg_ingest_en,
    cfg_vector_en,
    cfg_ring_base,
    cfg_beam_stride,
    cfg_ring_depth,
    cfg_margin,
    cfg_age_tick,
    cfg_timeout,
    cfg_active_valid,
    cfg_active_bank,
    cfg_bank_param,
    cfg_bank_win,
    cfg_bank_edge,
    cfg_bank_ref,
    cfg_bank_scale,
    cfg_gen_bump,
    cfg_intake_hold,
    ing_bump_busy,
    cnd_ref_take,
    out_ref_release,
    out_ref_bank,
    dly_const_rd_en,
    dly_const_rd_bank,
    dly_const_rd_addr,
    cfg_const_rd_data,
    msk_tbl_rd_en,
    msk_tbl_rd_bank,
    msk_tbl_rd_addr,
    msk_tbl_rd_beam,
    cfg_lf_rd_data,
    cfg_mask_rd_data,
    cfg_gain_rd_data,
    cfg_ob_wr,
    cfg_ob_rd,
    cfg_ob_addr,
    cfg_ob_wdata,
    out_ob_rdata,
    cfg_evt
);

  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  `include "hvf_regs.vh"

  localparam integer BANKS = 2;
  localparam integer REFS_W = 16;
  localparam integer LAYOUT_W = 40;
  localparam integer BANK_INDEX_W = (HVF_SB_W > 5) ? HVF_SB_W : 5;
  localparam integer OB_AW = 7;
  localparam integer BASE_LSB = 8;
  localparam integer CTRL_W = 3;

  // apb sequencing
  localparam [1:0] APB_IDLE = 2'd0;
  localparam [1:0] APB_TABLE = 2'd1;
  localparam [1:0] APB_OB_ISSUE = 2'd2;
  localparam [1:0] APB_OB_DATA = 2'd3;

  // reset values and limits
  localparam [HVF_DEPTH_W-1:0] DEPTH_RESET = HVF_DEPTH_MAX[HVF_DEPTH_W-1:0];
  localparam [15:0] MARGIN_RESET = 16'd16;
  localparam [31:0] DEPTH_MIN = 32'd8;
  localparam [31:0] DEPTH_LIMIT = HVF_DEPTH_MAX;

  // table extents in a bank window
  localparam [31:0] DELAY_END = {16'd0, HVF_TBL_DELAY} + 4 * HVF_CH_MAX;
  localparam [31:0] LOGFREQ_END = {16'd0, HVF_TBL_LOGFREQ} + 2 * HVF_CH_MAX;
  localparam [31:0] GAIN_END = {16'd0, HVF_TBL_GAIN} + 2 * HVF_BEAMS * HVF_GAINS_PER_BEAM;
  localparam [31:0] MASK_END = {16'd0, HVF_TBL_MASK} + HVF_CH_MAX / 8;
  localparam [31:0] WINDOW_END = {16'd0, HVF_TBL_WINDOW} + 8 * HVF_WCODES;
  localparam [31:0] EDGE_END = {16'd0, HVF_TBL_EDGE} + 4 * HVF_WCODES;
  localparam [31:0] TAIL_END = {16'd0, HVF_TBL_TAIL} + 4 * HVF_WCODES;
  localparam [31:0] REF_END = {16'd0, HVF_TBL_REF_DELAY} + 4 * HVF_SB_MAX;
  localparam [31:0] SCALE_END = {16'd0, HVF_TBL_SCALE} + 4 * HVF_SB_MAX;
  localparam [31:0] SCALE_LIMIT = {15'd0, HVF_SCALE_ONE};

  // build registers
  localparam [15:0] BUILD_CHANNELS = HVF_CH_MAX[15:0];
  localparam [7:0] BUILD_SUBBANDS = HVF_SB_MAX[7:0];
  localparam [7:0] BUILD_AXI_AW = HVF_AXI_AW[7:0];
  localparam [15:0] BUILD_WINDOW = HVF_WIN_MAX[15:0];

  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [HVF_APB_AW-1:0] paddr;
  input wire [HVF_APB_DW-1:0] pwdata;
  input wire [HVF_APB_DW/8-1:0] pstrb;
  // protection attributes are accepted and not checked
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [HVF_APB_DW-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire cfg_enable;
  output wire cfg_ingest_en;
  output wire cfg_vector_en;
  output wire [HVF_AXI_AW-1:0] cfg_ring_base;
  output wire [HVF_AXI_AW-1:0] cfg_beam_stride;
  output wire [HVF_DEPTH_W-1:0] cfg_ring_depth;
  output wire [15:0] cfg_margin;
  output wire [31:0] cfg_age_tick;
  output wire [31:0] cfg_timeout;
  output wire cfg_active_valid;
  output wire cfg_active_bank;
  output wire [BANKS*HVF_BP_W-1:0] cfg_bank_param;
  output wire [BANKS*HVF_WCODES*HVF_WENT_W-1:0] cfg_bank_win;
  output wire [BANKS*HVF_WCODES*HVF_EDGE_W-1:0] cfg_bank_edge;
  output wire [BANKS*HVF_SB_MAX*HVF_CONST_W-1:0] cfg_bank_ref;
  output wire [BANKS*HVF_SB_MAX*HVF_SCALE_W-1:0] cfg_bank_scale;
  output wire cfg_gen_bump;
  output wire cfg_intake_hold;
  input wire ing_bump_busy;
  input wire cnd_ref_take;
  input wire out_ref_release;
  input wire out_ref_bank;
  input wire dly_const_rd_en;
  input wire dly_const_rd_bank;
  input wire [HVF_CH_W-3:0] dly_const_rd_addr;
  output wire [4*HVF_CONST_W-1:0] cfg_const_rd_data;
  input wire msk_tbl_rd_en;
  input wire msk_tbl_rd_bank;
  input wire [HVF_CH_W-4:0] msk_tbl_rd_addr;
  input wire [HVF_BEAM_W-1:0] msk_tbl_rd_beam;
  output wire [8*HVF_LF_W-1:0] cfg_lf_rd_data;
  output wire [7:0] cfg_mask_rd_data;
  output wire [HVF_GAIN_W-1:0] cfg_gain_rd_data;
  output wire cfg_ob_wr;
  output wire cfg_ob_rd;
  output wire [OB_AW-1:0] cfg_ob_addr;
  output wire [HVF_APB_DW-1:0] cfg_ob_wdata;
  input wire [HVF_APB_DW-1:0] out_ob_rdata;
  output wire [HVF_EVT_W-1:0] cfg_evt;

  // unit state
  reg [1:0] ap_state_q;
  reg ap_go_q;
  reg [OB_AW-1:0] ap_word_q;
  reg ap_bank_q;
  reg ap_write_q;
  reg [HVF_APB_DW-1:0] ap_wdata_q;
  reg ap_bad_q;
  reg ap_own_q;
  reg ap_fwd_q;
  reg ap_geo_q;
  reg ap_ctrl_q;
  reg ap_switch_q;
  reg ap_base_lo_q;
  reg ap_base_hi_q;
  reg ap_stride_lo_q;
  reg ap_stride_hi_q;
  reg ap_depth_q;
  reg ap_margin_q;
  reg ap_age_q;
  reg ap_timeout_q;
  reg ap_in_bank_q;
  reg ap_bank_reg_q;
  reg ap_window_q;
  reg ap_edge_q;
  reg ap_ref_q;
  reg ap_tail_q;
  reg ap_scale_q;
  reg ap_tbl_delay_q;
  reg ap_tbl_logfreq_q;
  reg ap_tbl_gain_q;
  reg ap_tbl_mask_q;
  reg [HVF_CH_W-1:0] ap_tbl_index_q;
  reg ap_pready_q;
  reg ap_pslverr_q;
  reg [HVF_APB_DW-1:0] ap_prdata_q;
  reg ap_ob_wr_q;
  reg ap_ob_rd_q;
  reg [OB_AW-1:0] ap_ob_addr_q;
  reg [HVF_APB_DW-1:0] ap_ob_wdata_q;
  reg ap_evt_refused_q;

  reg [CTRL_W-1:0] rg_ctrl_q;
  reg [HVF_AXI_AW-1:BASE_LSB] rg_ring_base_q;
  reg [HVF_AXI_AW-1:BASE_LSB] rg_beam_stride_q;
  reg [HVF_DEPTH_W-1:0] rg_depth_q;
  reg [15:0] rg_margin_q;
  reg [31:0] rg_age_tick_q;
  reg [31:0] rg_timeout_q;

  wire ep_active_valid;
  wire ep_active_bank;
  wire [HVF_EPOCH_W-1:0] ep_active_epoch;
  wire [BANKS*HVF_EPOCH_W-1:0] ep_bank_epoch;
  wire [BANKS*REFS_W-1:0] ep_bank_refs;
  wire [BANKS-1:0] ep_bank_free;
  wire ep_draining;
  wire ep_evt_switch_refused;
  wire ep_evt_switch_done;
  wire ep_evt_gen_bump;

  wire [BANKS-1:0] bk_written;
  wire [BANKS-1:0] bk_consistent;
  wire [BANKS-1:0] bk_settling;
  wire [BANKS*LAYOUT_W-1:0] bk_layout;
  wire [HVF_APB_DW-1:0] bk_rd_data;

  wire eng_done;
  wire [HVF_APB_DW-1:0] eng_rdata;

  // setup phase decode
  // an access whose setup phase fell in reset has no decode captured, so it is
  // decoded in its first access cycle and served one cycle later
  wire ap_idle = ~ap_pready_q & (ap_state_q == APB_IDLE);
  wire ap_setup = psel & ~penable;
  wire ap_late = psel & penable & ~ap_go_q & ap_idle;
  wire ap_capture = ap_setup | ap_late;
  wire ap_aligned = (paddr[1:0] == 2'b00);
  wire ap_strb_ok = ~pwrite | (&pstrb);

  wire ap_id = (paddr == HVF_REG_ID);
  wire ap_build = (paddr == HVF_REG_BUILD);
  wire ap_build2 = (paddr == HVF_REG_BUILD2);
  wire ap_ctrl = (paddr == HVF_REG_CTRL);
  wire ap_status = (paddr == HVF_REG_STATUS);
  wire ap_switch = (paddr == HVF_REG_SWITCH);
  wire ap_refs = (paddr == HVF_REG_BANK_REFS);
  wire ap_base_lo = (paddr == HVF_REG_RING_BASE_LO);
  wire ap_base_hi = (paddr == HVF_REG_RING_BASE_HI);
  wire ap_stride_lo = (paddr == HVF_REG_BEAM_STRIDE_LO);
  wire ap_stride_hi = (paddr == HVF_REG_BEAM_STRIDE_HI);
  wire ap_depth = (paddr == HVF_REG_RING_DEPTH);
  wire ap_margin = (paddr == HVF_REG_MARGIN);
  wire ap_age = (paddr == HVF_REG_AGE_TICK);
  wire ap_timeout = (paddr == HVF_REG_TIMEOUT);

  wire ap_own_ro = ap_id | ap_build | ap_build2 | ap_status | ap_refs;
  wire ap_geo = ap_base_lo | ap_base_hi | ap_stride_lo | ap_stride_hi | ap_depth;
  wire ap_own = ap_own_ro | ap_geo | ap_ctrl | ap_switch | ap_margin | ap_age | ap_timeout;

  // forwarded to the output unit
  wire ap_fwd_irq = (paddr[HVF_APB_AW-1:4] == HVF_REG_IRQ_STATUS[HVF_APB_AW-1:4]);
  wire ap_fwd_clear = (paddr == HVF_REG_COUNTER_CLEAR);
  wire ap_fwd_counter = (paddr[HVF_APB_AW-1:7] == HVF_REG_COUNTER0[HVF_APB_AW-1:7]);
  wire ap_fwd = ap_fwd_irq | ap_fwd_clear | ap_fwd_counter;

  // bank windows
  wire ap_in_bank = paddr[HVF_APB_AW-1];
  wire [31:0] ap_offset = {16'd0, paddr[15:0]};
  wire ap_t_delay = (ap_offset < DELAY_END);
  wire ap_t_logfreq = (ap_offset >= HVF_TBL_LOGFREQ) && (ap_offset < LOGFREQ_END);
  wire ap_t_gain = (ap_offset >= HVF_TBL_GAIN) && (ap_offset < GAIN_END);
  wire ap_t_mask = (ap_offset >= HVF_TBL_MASK) && (ap_offset < MASK_END);
  wire ap_t_param = (ap_offset >= HVF_TBL_CHANNELS) && (ap_offset <= HVF_TBL_DELAY_MODE);
  wire ap_t_window = (ap_offset >= HVF_TBL_WINDOW) && (ap_offset < WINDOW_END);
  wire ap_t_edge = (ap_offset >= HVF_TBL_EDGE) && (ap_offset < EDGE_END);
  wire ap_t_ref = (ap_offset >= HVF_TBL_REF_DELAY) && (ap_offset < REF_END);
  wire ap_t_tail = (ap_offset >= HVF_TBL_TAIL) && (ap_offset < TAIL_END);
  wire ap_t_scale = (ap_offset >= HVF_TBL_SCALE) && (ap_offset < SCALE_END);
  wire ap_t_table = ap_t_delay | ap_t_logfreq | ap_t_gain | ap_t_mask;
  wire ap_t_flops = ap_t_param | ap_t_window | ap_t_edge | ap_t_ref | ap_t_tail | ap_t_scale;
  wire ap_t_any = ap_t_table | ap_t_flops;

  wire [HVF_CH_W-1:0] ap_tbl_index = ap_t_delay ? paddr[HVF_CH_W+1:2] :
      ap_t_logfreq ? {1'b0, paddr[HVF_CH_W:2]} : ap_t_gain ? {2'b00, paddr[HVF_CH_W-1:2]} :
      {5'b00000, paddr[HVF_CH_W-4:2]};

  // refusals known from the setup phase
  wire ap_defined = ap_aligned & (ap_own | ap_fwd | (ap_in_bank & ap_t_any));
  wire ap_ro_write = pwrite & (ap_own_ro | ap_fwd_counter);
  wire ap_bad = ~ap_defined | ~ap_strb_ok | ap_ro_write;

  // decode registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_go_q          <= 1'b0;
      ap_word_q        <= {OB_AW{1'b0}};
      ap_write_q       <= 1'b0;
      ap_bad_q         <= 1'b0;
      ap_own_q         <= 1'b0;
      ap_fwd_q         <= 1'b0;
      ap_geo_q         <= 1'b0;
      ap_ctrl_q        <= 1'b0;
      ap_switch_q      <= 1'b0;
      ap_base_lo_q     <= 1'b0;
      ap_base_hi_q     <= 1'b0;
      ap_stride_lo_q   <= 1'b0;
      ap_stride_hi_q   <= 1'b0;
      ap_depth_q       <= 1'b0;
      ap_margin_q      <= 1'b0;
      ap_age_q         <= 1'b0;
      ap_timeout_q     <= 1'b0;
      ap_in_bank_q     <= 1'b0;
      ap_bank_reg_q    <= 1'b0;
      ap_window_q      <= 1'b0;
      ap_edge_q        <= 1'b0;
      ap_ref_q         <= 1'b0;
      ap_tail_q        <= 1'b0;
      ap_scale_q       <= 1'b0;
      ap_tbl_delay_q   <= 1'b0;
      ap_tbl_logfreq_q <= 1'b0;
      ap_tbl_gain_q    <= 1'b0;
      ap_tbl_mask_q    <= 1'b0;
    end else begin
      ap_go_q <= ap_capture;
      if (ap_capture) begin
        ap_word_q        <= paddr[OB_AW+1:2];
        ap_write_q       <= pwrite;
        ap_bad_q         <= ap_bad;
        ap_own_q         <= ap_own;
        ap_fwd_q         <= ap_fwd;
        ap_geo_q         <= ap_geo;
        ap_ctrl_q        <= ap_ctrl;
        ap_switch_q      <= ap_switch;
        ap_base_lo_q     <= ap_base_lo;
        ap_base_hi_q     <= ap_base_hi;
        ap_stride_lo_q   <= ap_stride_lo;
        ap_stride_hi_q   <= ap_stride_hi;
        ap_depth_q       <= ap_depth;
        ap_margin_q      <= ap_margin;
        ap_age_q         <= ap_age;
        ap_timeout_q     <= ap_timeout;
        ap_in_bank_q     <= ap_in_bank;
        ap_bank_reg_q    <= ap_in_bank & ap_t_flops;
        ap_window_q      <= ap_t_window;
        ap_edge_q        <= ap_t_edge;
        ap_ref_q         <= ap_t_ref;
        ap_tail_q        <= ap_t_tail;
        ap_scale_q       <= ap_t_scale;
        ap_tbl_delay_q   <= ap_in_bank & ap_t_delay;
        ap_tbl_logfreq_q <= ap_in_bank & ap_t_logfreq;
        ap_tbl_gain_q    <= ap_in_bank & ap_t_gain;
        ap_tbl_mask_q    <= ap_in_bank & ap_t_mask;
      end
    end
  end

  // bank, index and data of a table access carry no reset, so that a reset falling
  // in the cycle of a table write moves only the enables of the retained macros
  always @(posedge clk) begin
    if (ap_capture) begin
      ap_bank_q      <= paddr[16];
      ap_wdata_q     <= pwdata;
      ap_tbl_index_q <= ap_tbl_index;
    end
  end

  // access phase, from the decode registers only
  wire ap_start = ap_go_q & ap_idle;
  wire ap_bank_open = ~(ep_active_valid & (ep_active_bank == ap_bank_q)) & ep_bank_free[ap_bank_q];
  wire ap_bank_busy = ap_in_bank_q & ~ap_bank_open;
  wire ap_geo_busy = ap_write_q & ap_geo_q & rg_ctrl_q[HVF_CTRL_INGEST_EN];

  // the depth range is checked on the registered write data, because a compare
  // of pwdata in the setup phase missed the input budget of the port
  wire ap_depth_bad = ap_write_q & ap_depth_q & ((ap_wdata_q[2:0] != 3'd0) ||
      (ap_wdata_q < DEPTH_MIN) || (ap_wdata_q > DEPTH_LIMIT));
  wire ap_scale_bad = ap_write_q & ap_bank_reg_q & ap_scale_q & (ap_wdata_q > SCALE_LIMIT);
  wire ap_error = ap_bad_q | ap_depth_bad | ap_scale_bad | ap_bank_busy | ap_geo_busy;

  wire ap_accept = ap_start & ~ap_error;
  wire ap_accept_wr = ap_accept & ap_write_q;

  // own register read data
  reg [HVF_APB_DW-1:0] ap_own_rdata;
  always @(*) begin
    ap_own_rdata = {HVF_APB_DW{1'b0}};
    case (ap_word_q[3:0])
      HVF_REG_ID[5:2]: ap_own_rdata = HVF_ID_VALUE;
      HVF_REG_BUILD[5:2]: ap_own_rdata = {BUILD_AXI_AW, BUILD_SUBBANDS, BUILD_CHANNELS};
      HVF_REG_BUILD2[5:2]: ap_own_rdata[15:0] = BUILD_WINDOW;
      HVF_REG_CTRL[5:2]: ap_own_rdata[CTRL_W-1:0] = rg_ctrl_q;
      HVF_REG_STATUS[5:2]: begin
        ap_own_rdata[0] = ep_active_valid;
        ap_own_rdata[1] = ep_active_bank;
        ap_own_rdata[2] = ep_draining;
        ap_own_rdata[3] = cfg_intake_hold;
        ap_own_rdata[15:8] = ep_active_epoch;
        ap_own_rdata[17:16] = bk_written;
      end
      HVF_REG_BANK_REFS[5:2]: ap_own_rdata = ep_bank_refs;
      HVF_REG_RING_BASE_LO[5:2]: ap_own_rdata[31:BASE_LSB] = rg_ring_base_q[31:BASE_LSB];
      HVF_REG_RING_BASE_HI[5:2]: ap_own_rdata[HVF_AXI_AW-33:0] = rg_ring_base_q[HVF_AXI_AW-1:32];
      HVF_REG_BEAM_STRIDE_LO[5:2]: ap_own_rdata[31:BASE_LSB] = rg_beam_stride_q[31:BASE_LSB];
      HVF_REG_BEAM_STRIDE_HI[5:2]:
      ap_own_rdata[HVF_AXI_AW-33:0] = rg_beam_stride_q[HVF_AXI_AW-1:32];
      HVF_REG_RING_DEPTH[5:2]: ap_own_rdata[HVF_DEPTH_W-1:0] = rg_depth_q;
      HVF_REG_MARGIN[5:2]: ap_own_rdata[15:0] = rg_margin_q;
      HVF_REG_AGE_TICK[5:2]: ap_own_rdata = rg_age_tick_q;
      HVF_REG_TIMEOUT[5:2]: ap_own_rdata = rg_timeout_q;
      default: ;
    endcase
  end

  // own registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_ctrl_q        <= {CTRL_W{1'b0}};
      rg_ring_base_q   <= {(HVF_AXI_AW - BASE_LSB) {1'b0}};
      rg_beam_stride_q <= {(HVF_AXI_AW - BASE_LSB) {1'b0}};
      rg_depth_q       <= DEPTH_RESET;
      rg_margin_q      <= MARGIN_RESET;
      rg_age_tick_q    <= 32'd0;
      rg_timeout_q     <= 32'hFFFF_FFFF;
    end else if (ap_accept_wr) begin
      if (ap_ctrl_q) begin
        rg_ctrl_q <= ap_wdata_q[CTRL_W-1:0];
      end
      if (ap_base_lo_q) begin
        rg_ring_base_q[31:BASE_LSB] <= ap_wdata_q[31:BASE_LSB];
      end
      if (ap_base_hi_q) begin
        rg_ring_base_q[HVF_AXI_AW-1:32] <= ap_wdata_q[HVF_AXI_AW-33:0];
      end
      if (ap_stride_lo_q) begin
        rg_beam_stride_q[31:BASE_LSB] <= ap_wdata_q[31:BASE_LSB];
      end
      if (ap_stride_hi_q) begin
        rg_beam_stride_q[HVF_AXI_AW-1:32] <= ap_wdata_q[HVF_AXI_AW-33:0];
      end
      if (ap_depth_q) begin
        rg_depth_q <= ap_wdata_q[HVF_DEPTH_W-1:0];
      end
      if (ap_margin_q) begin
        rg_margin_q <= ap_wdata_q[15:0];
      end
      if (ap_age_q) begin
        rg_age_tick_q <= ap_wdata_q;
      end
      if (ap_timeout_q) begin
        rg_timeout_q <= ap_wdata_q;
      end
    end
  end

  // access sequencing and response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_state_q       <= APB_IDLE;
      ap_pready_q      <= 1'b0;
      ap_pslverr_q     <= 1'b0;
      ap_prdata_q      <= {HVF_APB_DW{1'b0}};
      ap_ob_wr_q       <= 1'b0;
      ap_ob_rd_q       <= 1'b0;
      ap_ob_addr_q     <= {OB_AW{1'b0}};
      ap_ob_wdata_q    <= {HVF_APB_DW{1'b0}};
      ap_evt_refused_q <= 1'b0;
    end else begin
      ap_pready_q      <= 1'b0;
      ap_pslverr_q     <= 1'b0;
      ap_prdata_q      <= {HVF_APB_DW{1'b0}};
      ap_ob_wr_q       <= 1'b0;
      ap_ob_rd_q       <= 1'b0;
      ap_evt_refused_q <= 1'b0;
      case (ap_state_q)
        APB_IDLE: begin
          if (ap_start) begin
            if (ap_error) begin
              ap_pready_q      <= 1'b1;
              ap_pslverr_q     <= 1'b1;
              ap_evt_refused_q <= 1'b1;
            end else if (ap_own_q) begin
              ap_pready_q <= 1'b1;
              if (!ap_write_q) begin
                ap_prdata_q <= ap_own_rdata;
              end
            end else if (ap_fwd_q) begin
              ap_ob_wr_q    <= ap_write_q;
              ap_ob_rd_q    <= ~ap_write_q;
              ap_ob_addr_q  <= ap_word_q;
              ap_ob_wdata_q <= ap_wdata_q;
              if (ap_write_q) begin
                ap_pready_q <= 1'b1;
              end else begin
                ap_state_q <= APB_OB_ISSUE;
              end
            end else if (ap_bank_reg_q) begin
              ap_pready_q <= 1'b1;
              if (!ap_write_q) begin
                ap_prdata_q <= bk_rd_data;
              end
            end else begin
              ap_state_q <= APB_TABLE;
            end
          end
        end
        APB_TABLE: begin
          if (eng_done) begin
            ap_pready_q <= 1'b1;
            ap_state_q  <= APB_IDLE;
            if (!ap_write_q) begin
              ap_prdata_q <= eng_rdata;
            end
          end
        end
        APB_OB_ISSUE: begin
          ap_state_q <= APB_OB_DATA;
        end
        default: begin
          ap_pready_q <= 1'b1;
          ap_prdata_q <= out_ob_rdata;
          ap_state_q  <= APB_IDLE;
        end
      endcase
    end
  end

  // bank parameters and windows
  hvf_cfg_bank u_bank (
      .clk            (clk),
      .rst_n          (rst_n),
      .bank_wr        (ap_accept_wr & ap_bank_reg_q),
      .bank_wr_bank   (ap_bank_q),
      .bank_wr_window (ap_window_q),
      .bank_wr_edge   (ap_edge_q),
      .bank_wr_ref    (ap_ref_q),
      .bank_wr_tail   (ap_tail_q),
      .bank_wr_scale  (ap_scale_q),
      .bank_wr_index  (ap_word_q[BANK_INDEX_W-1:0]),
      .bank_wr_data   (ap_wdata_q),
      .bank_mark      (ap_accept_wr & ap_in_bank_q),
      .bank_mark_bank (ap_bank_q),
      .bank_rd_bank   (ap_bank_q),
      .bank_rd_window (ap_window_q),
      .bank_rd_edge   (ap_edge_q),
      .bank_rd_ref    (ap_ref_q),
      .bank_rd_tail   (ap_tail_q),
      .bank_rd_scale  (ap_scale_q),
      .bank_rd_index  (ap_word_q[BANK_INDEX_W-1:0]),
      .bank_rd_data   (bk_rd_data),
      .bank_epoch     (ep_bank_epoch),
      .bank_written   (bk_written),
      .bank_consistent(bk_consistent),
      .bank_layout    (bk_layout),
      .bank_settling  (bk_settling),
      .cfg_bank_param (cfg_bank_param),
      .cfg_bank_win   (cfg_bank_win),
      .cfg_bank_edge  (cfg_bank_edge),
      .cfg_bank_ref   (cfg_bank_ref),
      .cfg_bank_scale (cfg_bank_scale)
  );

  // epochs, references and generation bumps
  hvf_cfg_epoch u_epoch (
      .clk(clk),
      .rst_n(rst_n),
      .sw_req(ap_accept_wr & ap_switch_q & ap_wdata_q[0]),
      .bank_written(bk_written),
      .bank_consistent(bk_consistent),
      .bank_layout(bk_layout),
      .bank_settling(bk_settling),
      .geo_written(ap_accept_wr & ap_geo_q),
      .ingest_rise       (ap_accept_wr & ap_ctrl_q & ap_wdata_q[HVF_CTRL_INGEST_EN] &
          ~rg_ctrl_q[HVF_CTRL_INGEST_EN]),
      .cnd_ref_take(cnd_ref_take),
      .out_ref_release(out_ref_release),
      .out_ref_bank(out_ref_bank),
      .ing_bump_busy(ing_bump_busy),
      .active_valid(ep_active_valid),
      .active_bank(ep_active_bank),
      .active_epoch(ep_active_epoch),
      .bank_epoch(ep_bank_epoch),
      .bank_refs(ep_bank_refs),
      .bank_free(ep_bank_free),
      .draining(ep_draining),
      .cfg_gen_bump(cfg_gen_bump),
      .cfg_intake_hold(cfg_intake_hold),
      .evt_switch_refused(ep_evt_switch_refused),
      .evt_switch_done(ep_evt_switch_done),
      .evt_gen_bump(ep_evt_gen_bump)
  );

  // table rams and read ports
  hvf_cfg_tbl u_tbl (
      .clk              (clk),
      .rst_n            (rst_n),
      .tbl_start_delay  (ap_accept & ap_tbl_delay_q),
      .tbl_start_logfreq(ap_accept & ap_tbl_logfreq_q),
      .tbl_start_gain   (ap_accept & ap_tbl_gain_q),
      .tbl_start_mask   (ap_accept & ap_tbl_mask_q),
      .tbl_write        (ap_write_q),
      .tbl_bank         (ap_bank_q),
      .tbl_index        (ap_tbl_index_q),
      .tbl_wdata        (ap_wdata_q),
      .tbl_done         (eng_done),
      .tbl_rdata        (eng_rdata),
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
      .cfg_gain_rd_data (cfg_gain_rd_data)
  );

  // outputs
  reg [HVF_EVT_W-1:0] ap_evt;
  always @(*) begin
    ap_evt = {HVF_EVT_W{1'b0}};
    ap_evt[HVF_EVT_APB_REFUSED] = ap_evt_refused_q;
    ap_evt[HVF_EVT_SWITCH_REFUSED] = ep_evt_switch_refused;
    ap_evt[HVF_EVT_SWITCH_DONE] = ep_evt_switch_done;
    ap_evt[HVF_EVT_GEN_BUMP] = ep_evt_gen_bump;
  end

  assign prdata = ap_prdata_q;
  assign pready = ap_pready_q;
  assign pslverr = ap_pslverr_q;
  assign cfg_enable = rg_ctrl_q[HVF_CTRL_ENABLE];
  assign cfg_ingest_en = rg_ctrl_q[HVF_CTRL_INGEST_EN];
  assign cfg_vector_en = rg_ctrl_q[HVF_CTRL_VECTOR_EN];
  assign cfg_ring_base = {rg_ring_base_q, {BASE_LSB{1'b0}}};
  assign cfg_beam_stride = {rg_beam_stride_q, {BASE_LSB{1'b0}}};
  assign cfg_ring_depth = rg_depth_q;
  assign cfg_margin = rg_margin_q;
  assign cfg_age_tick = rg_age_tick_q;
  assign cfg_timeout = rg_timeout_q;
  assign cfg_active_valid = ep_active_valid;
  assign cfg_active_bank = ep_active_bank;
  assign cfg_ob_wr = ap_ob_wr_q;
  assign cfg_ob_rd = ap_ob_rd_q;
  assign cfg_ob_addr = ap_ob_addr_q;
  assign cfg_ob_wdata = ap_ob_wdata_q;
  assign cfg_evt = ap_evt;

endmodule
