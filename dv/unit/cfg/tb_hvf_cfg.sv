module tb_hvf_cfg;

  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  `include "hvf_regs.vh"

  localparam int CYCLE_LIMIT = 3_000_000;
  localparam int G = HVF_GAINS_PER_BEAM;
  localparam int GAIN_ENTRIES = HVF_BEAMS * G;
  localparam int GAIN_WORDS = GAIN_ENTRIES / 2;
  localparam int MASK_WORDS = HVF_CH_MAX / 32;
  localparam int LF_WORDS = HVF_CH_MAX / 2;
  localparam int DLY_ADDRS = HVF_CH_MAX / 4;
  localparam int MSK_ADDRS = HVF_CH_MAX / 8;
  localparam int RANDOM_WRITES = 160;
  localparam int GUARD_MAX = 1023;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int   cycle = 0;
  int   errors = 0;
  bit   sweeping = 0;

  always #5 clk = ~clk;

  // dut ports
  logic                                psel = 1'b0;
  logic                                penable = 1'b0;
  logic                                pwrite = 1'b0;
  logic [                        17:0] paddr = '0;
  logic [                        31:0] pwdata = '0;
  logic [                         3:0] pstrb = '0;
  logic [                         2:0] pprot = '0;
  wire  [                        31:0] prdata;
  wire                                 pready;
  wire                                 pslverr;
  wire                                 cfg_enable;
  wire                                 cfg_ingest_en;
  wire                                 cfg_vector_en;
  wire  [              HVF_AXI_AW-1:0] cfg_ring_base;
  wire  [              HVF_AXI_AW-1:0] cfg_beam_stride;
  wire  [             HVF_DEPTH_W-1:0] cfg_ring_depth;
  wire  [                        15:0] cfg_margin;
  wire  [                        31:0] cfg_age_tick;
  wire  [                        31:0] cfg_timeout;
  wire                                 cfg_active_valid;
  wire                                 cfg_active_bank;
  wire  [              2*HVF_BP_W-1:0] cfg_bank_param;
  wire  [ 2*HVF_WCODES*HVF_WENT_W-1:0] cfg_bank_win;
  wire  [ 2*HVF_WCODES*HVF_EDGE_W-1:0] cfg_bank_edge;
  wire  [2*HVF_SB_MAX*HVF_CONST_W-1:0] cfg_bank_ref;
  wire  [2*HVF_SB_MAX*HVF_SCALE_W-1:0] cfg_bank_scale;
  wire                                 cfg_gen_bump;
  wire                                 cfg_intake_hold;
  logic                                ing_bump_busy = 1'b0;
  logic                                cnd_ref_take = 1'b0;
  logic                                out_ref_release = 1'b0;
  logic                                out_ref_bank = 1'b0;
  logic                                dly_const_rd_en = 1'b0;
  logic                                dly_const_rd_bank = 1'b0;
  logic [                HVF_CH_W-3:0] dly_const_rd_addr = '0;
  wire  [           4*HVF_CONST_W-1:0] cfg_const_rd_data;
  logic                                msk_tbl_rd_en = 1'b0;
  logic                                msk_tbl_rd_bank = 1'b0;
  logic [                HVF_CH_W-4:0] msk_tbl_rd_addr = '0;
  logic [              HVF_BEAM_W-1:0] msk_tbl_rd_beam = '0;
  wire  [              8*HVF_LF_W-1:0] cfg_lf_rd_data;
  wire  [                         7:0] cfg_mask_rd_data;
  wire  [              HVF_GAIN_W-1:0] cfg_gain_rd_data;
  wire                                 cfg_ob_wr;
  wire                                 cfg_ob_rd;
  wire  [                         6:0] cfg_ob_addr;
  wire  [                        31:0] cfg_ob_wdata;
  logic [                        31:0] out_ob_rdata = '0;
  wire  [               HVF_EVT_W-1:0] cfg_evt;

  hvf_cfg dut (
      .clk              (clk),
      .rst_n            (rst_n),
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

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $error("watchdog: no end after %0d cycles", CYCLE_LIMIT);
      $display("TEST FAILED");
      $finish;
    end
  end

  // models of the units around
  typedef struct packed {
    logic [6:0]  addr;
    logic [31:0] data;
  } ob_write_t;

  ob_write_t ob_writes               [$];
  int        bumps = 0;
  int        busy_left = 0;
  int        busy_delay = -1;
  int        model_refs              [2] = '{0, 0};
  int        evt_refused = 0;
  int        evt_switch_refused = 0;
  int        evt_switch_done = 0;
  int        evt_gen_bump = 0;
  int        last_done_cycle = -1;
  int        hold_release_cycle = -1;

  function automatic logic [31:0] ob_value(input logic [6:0] addr);
    return {8'hB0, 8'h5A, 9'd0, addr};
  endfunction

  always @(posedge clk) begin
    out_ob_rdata <= cfg_ob_rd ? ob_value(cfg_ob_addr) : 32'hDEAD_BEEF;
    if (cfg_ob_wr) ob_writes.push_back('{cfg_ob_addr, cfg_ob_wdata});
  end

  // ingest answers a bump with its announcement
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_bump_busy <= 1'b0;
      busy_left  = 0;
      busy_delay = -1;
    end else begin
      if (cfg_gen_bump) begin
        bumps++;
        if (!cfg_active_valid) fail("gen bump with no active bank");
        if (busy_left != 0 || busy_delay >= 0) fail("gen bump during a bump");
        busy_delay = $urandom_range(0, 2);
      end
      if (busy_delay == 0) begin
        busy_delay = -1;
        busy_left  = $urandom_range(32, 40);
      end else if (busy_delay > 0) begin
        busy_delay--;
      end
      if (busy_left > 0) begin
        ing_bump_busy <= 1'b1;
        busy_left--;
        if (busy_left == 0) hold_release_cycle = cycle;
      end else begin
        ing_bump_busy <= 1'b0;
      end
    end
  end

  // the intake hold ends soon after the announcement
  always @(posedge clk) begin
    if (rst_n && hold_release_cycle >= 0 && cycle > hold_release_cycle + 6) begin
      if (cfg_intake_hold && !cfg_gen_bump && busy_left == 0 && busy_delay < 0)
        fail("intake hold still high after the bump ended");
      hold_release_cycle = -1;
    end
  end

  // reference and event monitor
  always @(posedge clk) begin
    if (rst_n) begin
      if (cnd_ref_take) model_refs[cfg_active_bank]++;
      if (out_ref_release) model_refs[out_ref_bank]--;
      if (cfg_evt[HVF_EVT_APB_REFUSED]) evt_refused++;
      if (cfg_evt[HVF_EVT_SWITCH_REFUSED]) evt_switch_refused++;
      if (cfg_evt[HVF_EVT_SWITCH_DONE]) begin
        evt_switch_done++;
        last_done_cycle = cycle;
      end
      if (cfg_evt[HVF_EVT_GEN_BUMP]) evt_gen_bump++;
      if (cfg_evt[HVF_EVT_GEN_BUMP] != cfg_gen_bump) fail("GEN_BUMP event apart from the bump");
      if ((cfg_evt & ~((32'd1 << HVF_EVT_APB_REFUSED) | (32'd1 << HVF_EVT_SWITCH_REFUSED) |
                       (32'd1 << HVF_EVT_SWITCH_DONE) | (32'd1 << HVF_EVT_GEN_BUMP))) != 0)
        fail("event outside the unit's set");
    end
  end

  // a switch shows at the ports in the cycle its pready is high, and is refused otherwise;
  // the new bank's largest scale is final from its first active cycle
  logic prev_active_valid = 1'b0;
  logic prev_active_bank = 1'b1;
  int   smax_checks = 0;
  always @(posedge clk) begin
    if (rst_n && cfg_active_valid &&
        (cfg_active_valid != prev_active_valid || cfg_active_bank != prev_active_bank)) begin
      logic [HVF_SCALE_W-1:0] got;
      got = cfg_bank_param[cfg_active_bank*HVF_BP_W+HVF_BP_SMAX_LSB+:HVF_SCALE_W];
      smax_checks++;
      if (got !== expected_smax(cfg_active_bank))
        fail($sformatf(
             "bank %0d active with SCALE_max %h, expected %h",
             cfg_active_bank,
             got,
             expected_smax(cfg_active_bank)
             ));
    end
    if (rst_n && psel && penable && pready && pwrite && paddr == HVF_REG_SWITCH && pwdata[0] &&
        !pslverr) begin
      if ((cfg_active_valid != prev_active_valid || cfg_active_bank != prev_active_bank) ==
          cfg_evt[HVF_EVT_SWITCH_REFUSED])
        fail("switch not taken at the edge before its pready");
    end
    prev_active_valid = cfg_active_valid;
    prev_active_bank  = cfg_active_bank;
  end

  // apb host; stimulus changes at the falling edge so the dut samples it at the next rising one
  logic hook_take = 1'b0;
  logic hook_release = 1'b0;
  logic hook_bank = 1'b0;
  logic hook_release_next = 1'b0;
  bit   back_to_back = 0;
  int   access_cycle = 0;

  task automatic apb(input logic write, input logic [17:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    int waited;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    access_cycle = cycle;
    if (hook_take) cnd_ref_take = 1'b1;
    if (hook_release) begin
      out_ref_release = 1'b1;
      out_ref_bank    = hook_bank;
    end
    waited = 0;
    do begin
      @(negedge clk);
      cnd_ref_take    = 1'b0;
      out_ref_release = 1'b0;
      if (waited == 0 && hook_release_next) begin
        out_ref_release = 1'b1;
        out_ref_bank    = hook_bank;
      end
      waited++;
      if (waited > 3) begin
        fail($sformatf("access to %h not complete after 4 cycles", addr));
        break;
      end
    end while (!pready);
    rdata = prdata;
    err   = pslverr;
    hook_take    = 1'b0;
    hook_release = 1'b0;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    if (hook_release_next) out_ref_release = 1'b0;
    hook_release_next = 1'b0;
    if ($urandom_range(0, 3) == 0 && !back_to_back) @(posedge clk);
  endtask

  task automatic wr(input logic [17:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic        err;
    apb(1'b1, addr, data, 4'hF, rdata, err);
    if (err) fail($sformatf("write %h to %h refused", data, addr));
  endtask

  task automatic wr_refused(input logic [17:0] addr, input logic [31:0] data,
                            input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic        err;
    int          count_before;
    count_before = evt_refused;
    apb(1'b1, addr, data, strb, rdata, err);
    if (!err) fail($sformatf("write %h to %h (strobes %h) accepted", data, addr, strb));
    @(posedge clk);
    if (evt_refused != count_before + 1) fail("refused write not counted");
  endtask

  task automatic rd(input logic [17:0] addr, output logic [31:0] data);
    logic err;
    apb(1'b0, addr, 32'h0, 4'h0, data, err);
    if (err) fail($sformatf("read of %h refused", addr));
  endtask

  task automatic rd_expect(input logic [17:0] addr, input logic [31:0] expect_data);
    logic [31:0] data;
    rd(addr, data);
    if (data !== expect_data) fail($sformatf("read %h: %h, expected %h", addr, data, expect_data));
  endtask

  task automatic rd_refused(input logic [17:0] addr);
    logic [31:0] data;
    logic        err;
    int          count_before;
    count_before = evt_refused;
    apb(1'b0, addr, 32'h0, 4'h0, data, err);
    if (!err) fail($sformatf("read of %h accepted", addr));
    @(posedge clk);
    if (evt_refused != count_before + 1) fail("refused read not counted");
  endtask

  // shadow of both banks
  logic [HVF_CONST_W-1:0] sh_delay   [2] [  HVF_CH_MAX];
  bit                     sh_delay_ok[2] [  HVF_CH_MAX];
  logic [   HVF_LF_W-1:0] sh_lf      [2] [  HVF_CH_MAX];
  bit                     sh_lf_ok   [2] [  HVF_CH_MAX];
  logic [ HVF_GAIN_W-1:0] sh_gain    [2] [GAIN_ENTRIES];
  bit                     sh_gain_ok [2] [GAIN_ENTRIES];
  logic [           31:0] sh_mask    [2] [  MASK_WORDS];
  bit                     sh_mask_ok [2] [  MASK_WORDS];
  logic [           31:0] sh_param   [2] [           8];
  logic [           31:0] sh_win     [2] [2*HVF_WCODES];
  logic [ HVF_EDGE_W-1:0] sh_edge    [2] [  HVF_WCODES];
  logic [HVF_CONST_W-1:0] sh_ref     [2] [  HVF_SB_MAX];
  logic [           15:0] sh_tail    [2] [  HVF_WCODES];
  logic [HVF_SCALE_W-1:0] sh_scale   [2] [  HVF_SB_MAX];
  bit                     sh_written [2];
  int                     sh_epoch   [2];

  function automatic logic [17:0] bank_addr(input int bank, input int offset);
    return (bank == 0 ? HVF_BANK0_BASE : HVF_BANK1_BASE) + 18'(offset);
  endfunction

  task automatic shadow_reset();
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < 8; i++) sh_param[b][i] = 0;
      for (int i = 0; i < 2 * HVF_WCODES; i++) sh_win[b][i] = 0;
      for (int i = 0; i < HVF_WCODES; i++) sh_edge[b][i] = 0;
      for (int i = 0; i < HVF_WCODES; i++) sh_tail[b][i] = 0;
      for (int i = 0; i < HVF_SB_MAX; i++) sh_ref[b][i] = 0;
      for (int i = 0; i < HVF_SB_MAX; i++) sh_scale[b][i] = 0;
      sh_written[b] = 0;
      sh_epoch[b]   = 0;
    end
  endtask

  task automatic tbl_write_delay(input int bank, input int channel, input logic [31:0] data);
    wr(bank_addr(bank, HVF_TBL_DELAY + 4 * channel), data);
    sh_delay[bank][channel]    = data[HVF_CONST_W-1:0];
    sh_delay_ok[bank][channel] = 1;
    sh_written[bank]           = 1;
  endtask

  task automatic tbl_write_lf(input int bank, input int word, input logic [31:0] data);
    wr(bank_addr(bank, HVF_TBL_LOGFREQ + 4 * word), data);
    sh_lf[bank][2*word]      = data[15:0];
    sh_lf[bank][2*word+1]    = data[31:16];
    sh_lf_ok[bank][2*word]   = 1;
    sh_lf_ok[bank][2*word+1] = 1;
    sh_written[bank]         = 1;
  endtask

  task automatic tbl_write_gain(input int bank, input int word, input logic [31:0] data);
    wr(bank_addr(bank, HVF_TBL_GAIN + 4 * word), data);
    sh_gain[bank][2*word]      = data[15:0];
    sh_gain[bank][2*word+1]    = data[31:16];
    sh_gain_ok[bank][2*word]   = 1;
    sh_gain_ok[bank][2*word+1] = 1;
    sh_written[bank]           = 1;
  endtask

  task automatic tbl_write_mask(input int bank, input int word, input logic [31:0] data);
    wr(bank_addr(bank, HVF_TBL_MASK + 4 * word), data);
    sh_mask[bank][word]    = data;
    sh_mask_ok[bank][word] = 1;
    sh_written[bank]       = 1;
  endtask

  task automatic param_write(input int bank, input int index, input logic [31:0] data);
    logic [31:0] mask;
    wr(bank_addr(bank, HVF_TBL_CHANNELS + 4 * index), data);
    case (index)
      0, 2: mask = 32'h0000_FFFF;
      1: mask = 32'h0000_00FF;
      3: mask = 32'h00FF_FFFF;
      4, 7: mask = 32'h0000_0001;
      5: mask = 32'h0000_FFFF;
      default: mask = 32'hFFFF_FFFF;
    endcase
    sh_param[bank][index] = data & mask;
    sh_written[bank] = 1;
  endtask

  task automatic layout_write(input int bank, input int channels, input int subbands,
                              input int sbch);
    param_write(bank, 0, channels);
    param_write(bank, 1, subbands);
    param_write(bank, 2, sbch);
  endtask

  task automatic window_write(input int bank, input int code, input int on, input int pre,
                              input int post, input int guard);
    wr(bank_addr(bank, HVF_TBL_WINDOW + 8 * code), {16'(pre), 16'(on)});
    wr(bank_addr(bank, HVF_TBL_WINDOW + 8 * code + 4), {16'(guard), 16'(post)});
    sh_win[bank][2*code]   = {16'(pre), 16'(on)};
    sh_win[bank][2*code+1] = {16'(guard), 16'(post)};
    sh_written[bank]       = 1;
  endtask

  task automatic edge_write(input int bank, input int code, input logic [31:0] data);
    wr(bank_addr(bank, HVF_TBL_EDGE + 4 * code), data);
    sh_edge[bank][code] = data[HVF_EDGE_W-1:0];
    sh_written[bank]    = 1;
  endtask

  task automatic ref_write(input int bank, input int subband, input logic [31:0] data);
    wr(bank_addr(bank, HVF_TBL_REF_DELAY + 4 * subband), data);
    sh_ref[bank][subband] = data[HVF_CONST_W-1:0];
    sh_written[bank]      = 1;
  endtask

  task automatic tail_write(input int bank, input int code, input logic [31:0] data);
    wr(bank_addr(bank, HVF_TBL_TAIL + 4 * code), data);
    sh_tail[bank][code] = data[15:0];
    sh_written[bank]    = 1;
  endtask

  task automatic scale_write(input int bank, input int subband, input logic [31:0] data);
    wr(bank_addr(bank, HVF_TBL_SCALE + 4 * subband), data);
    sh_scale[bank][subband] = data[HVF_SCALE_W-1:0];
    sh_written[bank]        = 1;
  endtask

  task automatic check_edge_ref_readback(input int bank);
    for (int w = 0; w < HVF_WCODES; w++)
      rd_expect(bank_addr(bank, HVF_TBL_EDGE + 4 * w), 32'(sh_edge[bank][w]));
    for (int j = 0; j < HVF_SB_MAX; j++)
      rd_expect(bank_addr(bank, HVF_TBL_REF_DELAY + 4 * j), 32'(sh_ref[bank][j]));
    for (int w = 0; w < HVF_WCODES; w++)
      rd_expect(bank_addr(bank, HVF_TBL_TAIL + 4 * w), 32'(sh_tail[bank][w]));
    for (int j = 0; j < HVF_SB_MAX; j++)
      rd_expect(bank_addr(bank, HVF_TBL_SCALE + 4 * j), 32'(sh_scale[bank][j]));
  endtask

  // expected exports
  function automatic bit consistent(input int bank);
    int channels = sh_param[bank][0];
    int subbands = sh_param[bank][1];
    int sbch = sh_param[bank][2];
    return subbands * sbch == channels && channels <= HVF_CH_MAX && subbands >= 4 &&
        subbands <= HVF_SB_MAX && sbch % 32 == 0 && sbch >= 32 && sbch <= 1024;
  endfunction

  // largest scale over the subbands below SUBBANDS, which counts up to the build's maximum
  function automatic logic [HVF_SCALE_W-1:0] expected_smax(input int bank);
    int subbands = sh_param[bank][1];
    logic [HVF_SCALE_W-1:0] largest = '0;
    for (int j = 0; j < HVF_SB_MAX && j < subbands; j++)
      if (sh_scale[bank][j] > largest) largest = sh_scale[bank][j];
    return largest;
  endfunction

  function automatic bit window_bad(input int bank, input int code);
    int on = sh_win[bank][2*code][15:0];
    int pre = sh_win[bank][2*code][31:16];
    int post = sh_win[bank][2*code+1][15:0];
    int guard = sh_win[bank][2*code+1][31:16];
    int tail = sh_tail[bank][code];
    return on == 0 || on > HVF_WIN_MAX || pre > HVF_WIN_MAX || post > HVF_WIN_MAX ||
        guard > GUARD_MAX || on + tail > HVF_WIN_MAX;
  endfunction

  // the largest scale settles three cycles after a write
  task automatic check_exports();
    logic [  HVF_BP_W-1:0] expect_bp;
    logic [  HVF_BP_W-1:0] got_bp;
    logic [HVF_WENT_W-1:0] expect_went;
    logic [HVF_WENT_W-1:0] got_went;
    @(posedge clk);
    @(posedge clk);
    @(posedge clk);
    for (int b = 0; b < 2; b++) begin
      expect_bp = '0;
      expect_bp[HVF_BP_VALID_LSB] = sh_written[b] && consistent(b);
      expect_bp[HVF_BP_EPOCH_LSB+:HVF_EPOCH_W] = HVF_EPOCH_W'(sh_epoch[b]);
      expect_bp[HVF_BP_CHANNELS_LSB+:HVF_CHCNT_W] = HVF_CHCNT_W'(sh_param[b][0]);
      expect_bp[HVF_BP_SUBBANDS_LSB+:HVF_SBCNT_W] = HVF_SBCNT_W'(sh_param[b][1]);
      expect_bp[HVF_BP_SBCH_LSB+:HVF_SBCH_W] = HVF_SBCH_W'(sh_param[b][2]);
      expect_bp[HVF_BP_CMAX_LSB+:HVF_CONST_W] = HVF_CONST_W'(sh_param[b][3]);
      expect_bp[HVF_BP_MODE_LSB] = sh_param[b][4][0];
      expect_bp[HVF_BP_DMODE_LSB] = sh_param[b][7][0];
      expect_bp[HVF_BP_MULT_LSB+:HVF_MULT_W] = HVF_MULT_W'(sh_param[b][5]);
      expect_bp[HVF_BP_DET_LSB+:HVF_DET_W] = HVF_DET_W'(sh_param[b][6]);
      expect_bp[HVF_BP_SMAX_LSB+:HVF_SCALE_W] = expected_smax(b);
      got_bp = cfg_bank_param[b*HVF_BP_W+:HVF_BP_W];
      if (got_bp !== expect_bp)
        fail($sformatf("bank %0d parameters %h, expected %h", b, got_bp, expect_bp));
      for (int w = 0; w < HVF_WCODES; w++) begin
        int on = sh_win[b][2*w][15:0];
        int pre = sh_win[b][2*w][31:16];
        int post = sh_win[b][2*w+1][15:0];
        int guard = sh_win[b][2*w+1][31:16];
        bit bad = window_bad(b, w);
        expect_went = '0;
        expect_went[HVF_WENT_ON_LSB+:HVF_WIN_W] = bad ? '0 : HVF_WIN_W'(on);
        expect_went[HVF_WENT_PRE_LSB+:HVF_WIN_W] = HVF_WIN_W'(pre);
        expect_went[HVF_WENT_POST_LSB+:HVF_WIN_W] = HVF_WIN_W'(post);
        expect_went[HVF_WENT_GUARD_LSB+:HVF_GUARD_W] = HVF_GUARD_W'(guard);
        expect_went[HVF_WENT_TAIL_LSB+:HVF_WIN_W] = HVF_WIN_W'(sh_tail[b][w]);
        got_went = cfg_bank_win[(b*HVF_WCODES+w)*HVF_WENT_W+:HVF_WENT_W];
        if (got_went !== expect_went)
          fail($sformatf("bank %0d window %0d: %h, expected %h", b, w, got_went, expect_went));
        if (cfg_bank_edge[(b*HVF_WCODES+w)*HVF_EDGE_W+:HVF_EDGE_W] !== sh_edge[b][w])
          fail($sformatf(
               "bank %0d edge %0d: %h, expected %h",
               b,
               w,
               cfg_bank_edge[(b*HVF_WCODES+w)*HVF_EDGE_W+:HVF_EDGE_W],
               sh_edge[b][w]
               ));
      end
      for (int j = 0; j < HVF_SB_MAX; j++) begin
        if (cfg_bank_ref[(b*HVF_SB_MAX+j)*HVF_CONST_W+:HVF_CONST_W] !== sh_ref[b][j])
          fail($sformatf(
               "bank %0d reference delay %0d: %h, expected %h",
               b,
               j,
               cfg_bank_ref[(b*HVF_SB_MAX+j)*HVF_CONST_W+:HVF_CONST_W],
               sh_ref[b][j]
               ));
        if (cfg_bank_scale[(b*HVF_SB_MAX+j)*HVF_SCALE_W+:HVF_SCALE_W] !== sh_scale[b][j])
          fail($sformatf(
               "bank %0d scale %0d: %h, expected %h",
               b,
               j,
               cfg_bank_scale[(b*HVF_SB_MAX+j)*HVF_SCALE_W+:HVF_SCALE_W],
               sh_scale[b][j]
               ));
      end
    end
  endtask

  // read ports: data two cycles after the address
  task automatic sweep_delay_port(input int bank);
    int addrs[$];
    int checked = 0;
    for (int a = 0; a < DLY_ADDRS; a++) addrs.push_back(a);
    addrs.shuffle();
    sweeping = 1;
    for (int step = 0; step < DLY_ADDRS + 3; step++) begin
      @(negedge clk);
      if (step < DLY_ADDRS) begin
        dly_const_rd_en   = ($urandom_range(0, 7) != 0) || step == 0 ? 1'b1 : 1'b0;
        dly_const_rd_bank = 1'(bank);
        dly_const_rd_addr = (HVF_CH_W - 2)'(addrs[step]);
      end else begin
        dly_const_rd_en = 1'b0;
      end
    end
    @(negedge clk);
    dly_const_rd_en = 1'b0;
    sweeping = 0;
  endtask

  // expected read port data follows the enables seen by the dut
  logic [  HVF_CH_W-3:0] dly_pipe_addr   [3];
  logic                  dly_pipe_en     [3];
  logic                  dly_pipe_bank   [3];
  logic [  HVF_CH_W-4:0] msk_pipe_addr   [3];
  logic                  msk_pipe_en     [3];
  logic                  msk_pipe_bank   [3];
  logic [HVF_BEAM_W-1:0] msk_pipe_beam   [3];
  int                    port_checks = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 3; i++) begin
        dly_pipe_en[i] = 0;
        msk_pipe_en[i] = 0;
      end
    end else begin
      // the pipeline slot [1] holds the address presented two cycles ahead of the cycle just ended
      if (dly_pipe_en[1]) begin
        for (int i = 0; i < 4; i++) begin
          int channel;
          channel = 4 * dly_pipe_addr[1] + i;
          if (sh_delay_ok[dly_pipe_bank[1]][channel]) begin
            port_checks++;
            if (cfg_const_rd_data[i*HVF_CONST_W+:HVF_CONST_W] !== sh_delay[dly_pipe_bank[1]][channel])
              fail($sformatf(
                   "delay port bank %0d channel %0d: %h, expected %h",
                   dly_pipe_bank[1],
                   channel,
                   cfg_const_rd_data[i*HVF_CONST_W+:HVF_CONST_W],
                   sh_delay[dly_pipe_bank[1]][channel]
                   ));
          end
        end
      end
      if (msk_pipe_en[1]) begin
        int base;
        int bank;
        int gain_entry;
        int mask_word;
        base = 8 * msk_pipe_addr[1];
        bank = msk_pipe_bank[1];
        gain_entry = msk_pipe_beam[1] * G + base / 64;
        mask_word = base / 32;
        for (int i = 0; i < 8; i++) begin
          if (sh_lf_ok[bank][base+i]) begin
            port_checks++;
            if (cfg_lf_rd_data[i*HVF_LF_W+:HVF_LF_W] !== sh_lf[bank][base+i])
              fail($sformatf(
                   "log-frequency port bank %0d channel %0d: %h, expected %h",
                   bank,
                   base + i,
                   cfg_lf_rd_data[i*HVF_LF_W+:HVF_LF_W],
                   sh_lf[bank][base+i]
                   ));
          end
        end
        if (sh_mask_ok[bank][mask_word]) begin
          port_checks++;
          if (cfg_mask_rd_data !== sh_mask[bank][mask_word][(base%32)+:8])
            fail($sformatf(
                 "mask port bank %0d channel %0d: %h, expected %h",
                 bank,
                 base,
                 cfg_mask_rd_data,
                 sh_mask[bank][mask_word][(base%32)+:8]
                 ));
        end
        if (sh_gain_ok[bank][gain_entry]) begin
          port_checks++;
          if (cfg_gain_rd_data !== sh_gain[bank][gain_entry])
            fail($sformatf(
                 "gain port bank %0d beam %0d channel %0d: %h, expected %h",
                 bank,
                 msk_pipe_beam[1],
                 base,
                 cfg_gain_rd_data,
                 sh_gain[bank][gain_entry]
                 ));
        end
      end
      for (int i = 2; i > 0; i--) begin
        dly_pipe_en[i]   = dly_pipe_en[i-1];
        dly_pipe_addr[i] = dly_pipe_addr[i-1];
        dly_pipe_bank[i] = dly_pipe_bank[i-1];
        msk_pipe_en[i]   = msk_pipe_en[i-1];
        msk_pipe_addr[i] = msk_pipe_addr[i-1];
        msk_pipe_bank[i] = msk_pipe_bank[i-1];
        msk_pipe_beam[i] = msk_pipe_beam[i-1];
      end
      dly_pipe_en[0]   = dly_const_rd_en;
      dly_pipe_addr[0] = dly_const_rd_addr;
      dly_pipe_bank[0] = dly_const_rd_bank;
      msk_pipe_en[0]   = msk_tbl_rd_en;
      msk_pipe_addr[0] = msk_tbl_rd_addr;
      msk_pipe_bank[0] = msk_tbl_rd_bank;
      msk_pipe_beam[0] = msk_tbl_rd_beam;
    end
  end

  task automatic sweep_mask_port(input int bank);
    int addrs[$];
    for (int a = 0; a < MSK_ADDRS; a++) addrs.push_back(a);
    addrs.shuffle();
    sweeping = 1;
    for (int step = 0; step < MSK_ADDRS + 3; step++) begin
      @(negedge clk);
      if (step < MSK_ADDRS) begin
        msk_tbl_rd_en   = ($urandom_range(0, 7) != 0) || step == 0 ? 1'b1 : 1'b0;
        msk_tbl_rd_bank = 1'(bank);
        msk_tbl_rd_addr = (HVF_CH_W - 3)'(addrs[step]);
        msk_tbl_rd_beam = HVF_BEAM_W'($urandom);
      end else begin
        msk_tbl_rd_en = 1'b0;
      end
    end
    @(negedge clk);
    msk_tbl_rd_en = 1'b0;
    sweeping = 0;
  endtask

  // the units read only banks they hold references on, while the host writes the other
  bit background_reads = 0;

  always @(negedge clk) begin
    if (background_reads && rst_n) begin
      int bank;
      bank              = $urandom_range(0, 1);
      dly_const_rd_en   = model_refs[bank] > 0 && $urandom_range(0, 1) == 0;
      dly_const_rd_bank = 1'(bank);
      dly_const_rd_addr = (HVF_CH_W - 2)'($urandom_range(0, DLY_ADDRS - 1));
      msk_tbl_rd_en     = model_refs[bank] > 0 && $urandom_range(0, 1) == 0;
      msk_tbl_rd_bank   = 1'(bank);
      msk_tbl_rd_addr   = (HVF_CH_W - 3)'($urandom_range(0, MSK_ADDRS - 1));
      msk_tbl_rd_beam   = HVF_BEAM_W'($urandom);
    end else if (!background_reads && (dly_const_rd_en || msk_tbl_rd_en) && !sweeping) begin
      dly_const_rd_en = 1'b0;
      msk_tbl_rd_en   = 1'b0;
    end
  end

  // table traffic on one bank, with register read-back
  task automatic load_tables(input int bank);
    int          index;
    logic [31:0] data;
    for (int n = 0; n < RANDOM_WRITES; n++) begin
      index = (n == 0) ? 0 : (n == 1) ? HVF_CH_MAX - 1 : $urandom_range(0, HVF_CH_MAX - 1);
      tbl_write_delay(bank, index, $urandom);
      index = (n == 0) ? 0 : (n == 1) ? LF_WORDS - 1 : $urandom_range(0, LF_WORDS - 1);
      tbl_write_lf(bank, index, $urandom);
      index = (n == 0) ? 0 : (n == 1) ? GAIN_WORDS - 1 : $urandom_range(0, GAIN_WORDS - 1);
      tbl_write_gain(bank, index, $urandom);
    end
    for (int word = 0; word < MASK_WORDS; word++) tbl_write_mask(bank, word, $urandom);

    // neighbours of a word survive the read-modify-write
    for (int n = 0; n < RANDOM_WRITES; n++) begin
      index = $urandom_range(0, HVF_CH_MAX - 1);
      if (sh_delay_ok[bank][index]) begin
        rd(bank_addr(bank, HVF_TBL_DELAY + 4 * index), data);
        if (data !== {8'd0, sh_delay[bank][index]})
          fail($sformatf(
               "delay %0d bank %0d read %h, expected %h", index, bank, data, sh_delay[bank][index]
               ));
      end
      index = $urandom_range(0, LF_WORDS - 1);
      if (sh_lf_ok[bank][2*index]) begin
        rd(bank_addr(bank, HVF_TBL_LOGFREQ + 4 * index), data);
        if (data !== {sh_lf[bank][2*index+1], sh_lf[bank][2*index]})
          fail($sformatf("log-frequency word %0d bank %0d read %h", index, bank, data));
      end
      index = $urandom_range(0, GAIN_WORDS - 1);
      if (sh_gain_ok[bank][2*index]) begin
        rd(bank_addr(bank, HVF_TBL_GAIN + 4 * index), data);
        if (data !== {sh_gain[bank][2*index+1], sh_gain[bank][2*index]})
          fail($sformatf("gain word %0d bank %0d read %h", index, bank, data));
      end
      index = $urandom_range(0, MASK_WORDS - 1);
      rd_expect(bank_addr(bank, HVF_TBL_MASK + 4 * index), sh_mask[bank][index]);
    end
    for (int index2 = 0; index2 < HVF_CH_MAX; index2++) begin
      if (sh_delay_ok[bank][index2] && (index2 % 97 == 0)) begin
        rd_expect(bank_addr(bank, HVF_TBL_DELAY + 4 * index2), {8'd0, sh_delay[bank][index2]});
      end
    end
  endtask

  task automatic load_params(input int bank, input int channels, input int subbands,
                             input int sbch);
    layout_write(bank, channels, subbands, sbch);
    param_write(bank, 3, $urandom);
    param_write(bank, 4, $urandom);
    param_write(bank, 5, $urandom);
    param_write(bank, 6, $urandom);
    param_write(bank, 7, $urandom);
    for (int w = 0; w < HVF_WCODES; w++) begin
      if (w % 5 == 4) begin
        // out-of-range fields, one at a time
        case ((w / 5) % 4)
          0: window_write(bank, w, HVF_WIN_MAX + 1, 1, 1, 0);
          1: window_write(bank, w, 1, HVF_WIN_MAX + 1 + $urandom_range(0, 3), 1, 0);
          2: window_write(bank, w, 1, 1, (1 << HVF_WIN_W) + 1, 0);
          default: window_write(bank, w, 1, 1, 1, GUARD_MAX + 1);
        endcase
      end else begin
        window_write(bank, w, $urandom_range(0, HVF_WIN_MAX), $urandom_range(0, HVF_WIN_MAX),
                     $urandom_range(0, HVF_WIN_MAX), $urandom_range(0, GUARD_MAX));
      end
    end
    // edges and reference delays in shuffled order, upper bits set to show they are dropped
    load_edge_ref(bank);
    load_tail_scale(bank);
    for (int p = 0; p < 8; p++)
      rd_expect(bank_addr(bank, HVF_TBL_CHANNELS + 4 * p), sh_param[bank][p]);
    for (int w = 0; w < 2 * HVF_WCODES; w++)
      rd_expect(bank_addr(bank, HVF_TBL_WINDOW + 4 * w), sh_win[bank][w]);
    check_edge_ref_readback(bank);
  endtask

  task automatic load_edge_ref(input int bank);
    int order[$];
    for (int i = 0; i < HVF_WCODES + HVF_SB_MAX; i++) order.push_back(i);
    order.shuffle();
    foreach (order[i]) begin
      if (order[i] < HVF_WCODES) edge_write(bank, order[i], $urandom | 32'hFF00_0000);
      else ref_write(bank, order[i] - HVF_WCODES, $urandom | 32'hFF00_0000);
    end
  endtask

  // tails mostly within the window, some one row too long; scales up to 1.0
  task automatic load_tail_scale(input int bank);
    int order[$];
    for (int i = 0; i < HVF_WCODES + HVF_SB_MAX; i++) order.push_back(i);
    order.shuffle();
    foreach (order[i]) begin
      if (order[i] < HVF_WCODES) begin
        int code = order[i];
        int on = sh_win[bank][2*code][15:0];
        int room = (on <= HVF_WIN_MAX) ? HVF_WIN_MAX - on : 0;
        int tail = ($urandom_range(0, 3) == 0) ? room + 1 : $urandom_range(0, room);
        tail_write(bank, code, 32'(tail) | ($urandom << 16));
      end else begin
        scale_write(bank, order[i] - HVF_WCODES,
                    ($urandom_range(0, 3) == 0) ? 32'h1_0000 : $urandom_range(0, 32'h1_0000));
      end
    end
  endtask

  // expected register values
  logic [31:0] ex_ctrl;
  logic [63:0] ex_base;
  logic [63:0] ex_stride;
  logic [31:0] ex_depth;
  logic [31:0] ex_margin;
  logic [31:0] ex_age;
  logic [31:0] ex_timeout;
  bit          ex_active_valid;
  bit          ex_active_bank;
  int          ex_epoch;
  int          ex_bumps;
  int          ex_switch_refused;
  int          ex_switch_done;

  localparam logic [63:0] ADDR_MASK = (64'd1 << HVF_AXI_AW) - 64'd256;

  task automatic model_reset();
    ex_ctrl = 0;
    ex_base = 0;
    ex_stride = 0;
    ex_depth = 32768;
    ex_margin = 16;
    ex_age = 0;
    ex_timeout = 32'hFFFF_FFFF;
    ex_active_valid = 0;
    ex_active_bank = 1;
    ex_epoch = 0;
    shadow_reset();
  endtask

  function automatic logic [31:0] ex_status();
    logic [31:0] status = 0;
    status[0] = ex_active_valid;
    status[1] = ex_active_bank;
    status[2] = model_refs[!ex_active_bank] != 0;
    status[3] = cfg_intake_hold;
    status[15:8] = ex_active_valid ? 8'(sh_epoch[ex_active_bank]) : 8'd0;
    status[16] = sh_written[0];
    status[17] = sh_written[1];
    return status;
  endfunction

  task automatic check_registers();
    rd_expect(HVF_REG_ID, HVF_ID_VALUE);
    rd_expect(HVF_REG_BUILD, {8'(HVF_AXI_AW), 8'(HVF_SB_MAX), 16'(HVF_CH_MAX)});
    rd_expect(HVF_REG_BUILD2, 32'(HVF_WIN_MAX));
    rd_expect(HVF_REG_CTRL, ex_ctrl);
    rd_expect(HVF_REG_STATUS, ex_status());
    rd_expect(HVF_REG_BANK_REFS, {16'(model_refs[1]), 16'(model_refs[0])});
    rd_expect(HVF_REG_RING_BASE_LO, ex_base[31:0]);
    rd_expect(HVF_REG_RING_BASE_HI, ex_base[63:32]);
    rd_expect(HVF_REG_BEAM_STRIDE_LO, ex_stride[31:0]);
    rd_expect(HVF_REG_BEAM_STRIDE_HI, ex_stride[63:32]);
    rd_expect(HVF_REG_RING_DEPTH, ex_depth);
    rd_expect(HVF_REG_MARGIN, ex_margin);
    rd_expect(HVF_REG_AGE_TICK, ex_age);
    rd_expect(HVF_REG_TIMEOUT, ex_timeout);
    rd_expect(HVF_REG_SWITCH, 32'd0);
    if (cfg_enable !== ex_ctrl[0] || cfg_ingest_en !== ex_ctrl[1] || cfg_vector_en !== ex_ctrl[2])
      fail("CTRL outputs");
    if (cfg_ring_base !== ex_base[HVF_AXI_AW-1:0]) fail("ring base output");
    if (cfg_beam_stride !== ex_stride[HVF_AXI_AW-1:0]) fail("beam stride output");
    if (cfg_ring_depth !== ex_depth[15:0]) fail("ring depth output");
    if (cfg_margin !== ex_margin[15:0]) fail("margin output");
    if (cfg_age_tick !== ex_age) fail("age tick output");
    if (cfg_timeout !== ex_timeout) fail("timeout output");
    if (cfg_active_valid !== ex_active_valid || cfg_active_bank !== ex_active_bank)
      fail($sformatf(
           "active bank %0d/%0d, expected %0d/%0d",
           cfg_active_valid,
           cfg_active_bank,
           ex_active_valid,
           ex_active_bank
           ));
    if (bumps != ex_bumps) fail($sformatf("%0d generation bumps, expected %0d", bumps, ex_bumps));
    if (evt_gen_bump != ex_bumps) fail("GEN_BUMP events");
    if (evt_switch_refused != ex_switch_refused)
      fail($sformatf("%0d refused switches, expected %0d", evt_switch_refused, ex_switch_refused));
    if (evt_switch_done != ex_switch_done)
      fail($sformatf("%0d switch completions, expected %0d", evt_switch_done, ex_switch_done));
  endtask

  // wait out a bump so the next switch is not refused for it
  task automatic settle();
    int waited = 0;
    repeat (2) @(posedge clk);
    while (cfg_intake_hold || ing_bump_busy) begin
      @(posedge clk);
      waited++;
      if (waited > 100) begin
        fail("bump does not finish");
        break;
      end
    end
    repeat (10) @(posedge clk);
  endtask

  // switch request with the outcome the model expects
  task automatic switch_expect(input bit accept, input bit bump, input int dones);
    int target = ex_active_valid ? !ex_active_bank : 0;
    int done_before = evt_switch_done;
    int refused_before = evt_switch_refused;
    int start;
    wr(HVF_REG_SWITCH, 32'h1);
    start = access_cycle;
    repeat (10) @(posedge clk);
    if (accept) begin
      if (ex_epoch == 255 || ex_epoch == 0) ex_epoch = 1;
      else ex_epoch++;
      sh_epoch[target] = ex_epoch;
      ex_active_valid  = 1;
      ex_active_bank   = target;
      if (bump) ex_bumps++;
      ex_switch_done += dones;
      if (evt_switch_done != done_before + dones) begin
        fail($sformatf(
             "%0d SWITCH_DONE after the switch, expected %0d", evt_switch_done - done_before, dones
             ));
      end else if (dones > 0 && last_done_cycle - start > 8) begin
        fail($sformatf("SWITCH_DONE %0d cycles after the switch", last_done_cycle - start));
      end
      if (evt_switch_refused != refused_before) fail("accepted switch counted as refused");
    end else begin
      ex_switch_refused++;
      if (evt_switch_refused != refused_before + 1) fail("refused switch not counted");
      if (evt_switch_done != done_before) fail("SWITCH_DONE after a refused switch");
    end
    if (cfg_active_valid !== ex_active_valid || cfg_active_bank !== ex_active_bank)
      fail($sformatf(
           "after switch: active %0d/%0d, expected %0d/%0d",
           cfg_active_valid,
           cfg_active_bank,
           ex_active_valid,
           ex_active_bank
           ));
    settle();
  endtask

  task automatic take_refs(input int count);
    repeat (count) begin
      @(negedge clk);
      cnd_ref_take = 1'b1;
      @(negedge clk);
      cnd_ref_take = 1'b0;
    end
    @(posedge clk);
  endtask

  task automatic release_refs(input int bank, input int count);
    repeat (count) begin
      @(negedge clk);
      out_ref_release = 1'b1;
      out_ref_bank    = 1'(bank);
      @(negedge clk);
      out_ref_release = 1'b0;
    end
    repeat (3) @(posedge clk);
  endtask

  // build-dependent layouts: A full width, B half the subbands
  localparam int SBCH_A = HVF_CH_MAX / HVF_SB_MAX;
  localparam int SUB_A = HVF_SB_MAX;
  localparam int CH_A = HVF_CH_MAX;
  localparam int SUB_B = HVF_SB_MAX / 2;
  localparam int CH_B = SUB_B * SBCH_A;

  task automatic test_reset_values();
    $display("reset values");
    check_registers();
    check_exports();
    check_edge_ref_readback(0);
    check_edge_ref_readback(1);
    if (cfg_gen_bump || cfg_intake_hold) fail("bump state out of reset");
  endtask

  task automatic test_register_access();
    logic [31:0] value;
    logic [31:0] count_before;
    $display("register access");
    value = $urandom;
    wr(HVF_REG_CTRL, value);
    ex_ctrl = value & 32'h7;
    check_registers();
    wr(HVF_REG_CTRL, 32'h0);
    ex_ctrl = 0;
    value   = $urandom;
    wr(HVF_REG_RING_BASE_LO, value);
    ex_base[31:0] = value & 32'hFFFF_FF00;
    value = $urandom;
    wr(HVF_REG_RING_BASE_HI, value);
    ex_base[63:32] = value & ADDR_MASK[63:32];
    ex_base &= ADDR_MASK;
    value = $urandom;
    wr(HVF_REG_BEAM_STRIDE_LO, value);
    ex_stride[31:0] = value & 32'hFFFF_FF00;
    value = $urandom;
    wr(HVF_REG_BEAM_STRIDE_HI, value);
    ex_stride[63:32] = value & ADDR_MASK[63:32];
    ex_stride &= ADDR_MASK;
    wr(HVF_REG_RING_DEPTH, 32'd8);
    ex_depth = 8;
    check_registers();
    wr(HVF_REG_RING_DEPTH, 32'd32768);
    ex_depth = 32768;
    wr(HVF_REG_RING_DEPTH, 32'd1000);
    ex_depth = 1000;
    value = $urandom;
    wr(HVF_REG_MARGIN, value);
    ex_margin = value & 32'hFFFF;
    value = $urandom;
    wr(HVF_REG_AGE_TICK, value);
    ex_age = value;
    value  = $urandom;
    wr(HVF_REG_TIMEOUT, value);
    ex_timeout = value;
    check_registers();

    // refusals change nothing
    $display("refusals");
    wr_refused(HVF_REG_ID, 32'h0);
    wr_refused(HVF_REG_BUILD, 32'h0);
    wr_refused(HVF_REG_BUILD2, 32'h0);
    wr_refused(HVF_REG_STATUS, 32'hFFFF_FFFF);
    wr_refused(HVF_REG_BANK_REFS, 32'hFFFF_FFFF);
    wr_refused(HVF_REG_COUNTER0, 32'h0);
    wr_refused(HVF_REG_COUNTER0 + 18'h7C, 32'h0);
    foreach (bad_depths[i]) wr_refused(HVF_REG_RING_DEPTH, bad_depths[i]);
    for (int strobes = 0; strobes < 15; strobes++) begin
      wr_refused(HVF_REG_MARGIN, 32'h1234, 4'(strobes));
      wr_refused(bank_addr(strobes % 2, HVF_TBL_DELAY), 32'h1234, 4'(strobes));
    end
    foreach (undefined_addrs[i]) begin
      wr_refused(undefined_addrs[i], 32'h5555_5555);
      rd_refused(undefined_addrs[i]);
    end
    for (int b = 0; b < 2; b++) begin
      foreach (undefined_offsets[i]) begin
        wr_refused(bank_addr(b, undefined_offsets[i]), 32'h5555_5555);
        rd_refused(bank_addr(b, undefined_offsets[i]));
      end
    end
    if (ob_writes.size() != 0) fail("refused access forwarded");

    // geometry is locked while ingest runs
    wr(HVF_REG_CTRL, 32'h2);
    ex_ctrl = 2;
    wr_refused(HVF_REG_RING_BASE_LO, 32'hFFFF_FFFF);
    wr_refused(HVF_REG_RING_BASE_HI, 32'hFFFF_FFFF);
    wr_refused(HVF_REG_BEAM_STRIDE_LO, 32'hFFFF_FFFF);
    wr_refused(HVF_REG_BEAM_STRIDE_HI, 32'hFFFF_FFFF);
    wr_refused(HVF_REG_RING_DEPTH, 32'd64);
    wr(HVF_REG_MARGIN, 32'd20);
    ex_margin = 20;
    wr(HVF_REG_CTRL, 32'h0);
    ex_ctrl = 0;
    check_registers();
  endtask

  logic [31:0] bad_depths[] = '{
      32'd0,
      32'd4,
      32'd7,
      32'd12,
      32'd32776,
      32'd65528,
      32'h0001_0008,
      32'h8000_0010
  };
  logic [17:0] undefined_addrs[] = '{
      18'h0000C,
      18'h00011,
      18'h00012,
      18'h00013,
      18'h00050,
      18'h0007C,
      18'h00084,
      18'h000FC,
      18'h00180,
      18'h001FC,
      18'h00200,
      18'h0FFFC,
      18'h10000,
      18'h1FFFC,
      18'h00102
  };
  int undefined_offsets[$];

  initial begin
    if (4 * HVF_CH_MAX < 32'h8000) undefined_offsets.push_back(4 * HVF_CH_MAX);
    if (2 * HVF_CH_MAX < 32'h4000) undefined_offsets.push_back(32'h8000 + 2 * HVF_CH_MAX);
    if (4 * GAIN_WORDS < 32'h2000) undefined_offsets.push_back(32'hC000 + 4 * GAIN_WORDS);
    undefined_offsets.push_back(32'hE000 + 4 * MASK_WORDS);
    undefined_offsets.push_back(32'hF200 + 4 * HVF_SB_MAX);
    undefined_offsets.push_back(32'hF200 + 4 * HVF_SB_MAX + 4);
    undefined_offsets.push_back(32'hF3FC);
    undefined_offsets.push_back(32'hF180 + 4 * HVF_WCODES);
    undefined_offsets.push_back(32'hF300 + 4 * HVF_SB_MAX);
    foreach (fixed_offsets[i]) undefined_offsets.push_back(fixed_offsets[i]);
  end

  int fixed_offsets[] = '{
      32'hF020,
      32'hF07C,
      32'hF140,
      32'hF1FC,
      32'hF102,
      32'hF201,
      32'hFFFC,
      32'hEFFC,
      32'hF002,
      32'h0001,
      32'h8002
  };

  task automatic test_forwarding();
    logic [31:0] data;
    logic [31:0] value;
    ob_write_t seen;
    $display("forwarded registers");
    for (int a = 18'h40; a < 18'h200; a += 4) begin
      bit rw = (a >= 18'h40 && a <= 18'h4C);
      bit clear = (a == 18'h80);
      bit counter = (a >= 18'h100 && a < 18'h180);
      if (rw || clear || counter) begin
        rd_expect(18'(a), ob_value(7'(a >> 2)));
      end
      if (rw || clear) begin
        value = $urandom;
        wr(18'(a), value);
        @(posedge clk);
        if (ob_writes.size() != 1)
          fail($sformatf("write to %h forwarded %0d times", a, ob_writes.size()));
        else begin
          seen = ob_writes.pop_front();
          if (seen.addr != 7'(a >> 2) || seen.data != value)
            fail($sformatf(
                 "forwarded write %h/%h, expected %h/%h", seen.addr, seen.data, a >> 2, value));
        end
      end
    end
    ob_writes.delete();
  endtask

  task automatic test_tables();
    $display("tables and read ports");
    for (int b = 0; b < 2; b++) begin
      load_params(b, CH_A, SUB_A, SBCH_A);
      load_tables(b);
      check_exports();
    end
    for (int b = 0; b < 2; b++) begin
      sweep_delay_port(b);
      sweep_mask_port(b);
    end
    rd_expect(HVF_REG_STATUS, ex_status());
  endtask

  // bad layouts are refused at the switch
  task automatic test_consistency();
    int cases[8][3] = '{
        '{CH_A, SUB_A, SBCH_A * 2},
        '{CH_A + 32 * SUB_A, SUB_A, SBCH_A + 32},
        '{3 * SBCH_A, 3, SBCH_A},
        '{(HVF_SB_MAX + 1) * 32, HVF_SB_MAX + 1, 32},
        '{4 * 48, 4, 48},
        '{4 * 16, 4, 16},
        '{4 * 2048, 4, 2048},
        '{0, 0, 0}
    };
    $display("consistency");
    foreach (cases[i]) begin
      layout_write(0, cases[i][0], cases[i][1], cases[i][2]);
      check_exports();
      switch_expect(0, 0, 0);
    end
  endtask

  // DELAY_MODE keeps the access rules of the other bank parameters, and a switch between banks
  // that differ only in it keeps the generation
  task automatic delay_mode_switches();
    int idle;
    int busy;
    for (int round = 0; round < 4; round++) begin
      idle = !ex_active_bank;
      busy = ex_active_bank;
      param_write(idle, 7, (round % 2 == 0) ? 32'hFFFF_FFFF : 32'hFFFF_FFFE);
      rd_expect(bank_addr(idle, HVF_TBL_DELAY_MODE), sh_param[idle][7]);
      check_exports();
      if (cfg_bank_param[idle*HVF_BP_W+HVF_BP_DMODE_LSB] !== sh_param[idle][7][0])
        fail($sformatf("bank %0d delay mode not in its bundle", idle));
      wr_refused(bank_addr(busy, HVF_TBL_DELAY_MODE), 32'h0);
      rd_refused(bank_addr(busy, HVF_TBL_DELAY_MODE));
      switch_expect(1, 0, 1);
      if (cfg_bank_param[ex_active_bank*HVF_BP_W+HVF_BP_DMODE_LSB] !== sh_param[idle][7][0])
        fail("active bank shows another delay mode");
      check_exports();
    end

    // a referenced bank refuses the register after the switch away from it
    take_refs(2);
    busy = ex_active_bank;
    switch_expect(1, 0, 0);
    wr_refused(bank_addr(busy, HVF_TBL_DELAY_MODE), 32'h1);
    rd_refused(bank_addr(busy, HVF_TBL_DELAY_MODE));
    release_refs(busy, 2);
    ex_switch_done++;
    param_write(busy, 7, 32'h1);
    rd_expect(bank_addr(busy, HVF_TBL_DELAY_MODE), 32'h1);
    param_write(busy, 7, 32'h0);
    rd_expect(bank_addr(busy, HVF_TBL_DELAY_MODE), 32'h0);
    check_exports();
    switch_expect(1, 0, 1);
    check_registers();
  endtask

  // edges and reference delays follow the bank rules and travel with their bank
  task automatic edge_ref_switches();
    int idle;
    int busy;
    int code;
    int subband;

    // an even count of switches leaves the active bank where it was
    for (int round = 0; round < 2; round++) begin
      idle = !ex_active_bank;
      busy = ex_active_bank;
      load_edge_ref(idle);
      check_exports();
      code    = $urandom_range(0, HVF_WCODES - 1);
      subband = $urandom_range(0, HVF_SB_MAX - 1);
      wr_refused(bank_addr(busy, HVF_TBL_EDGE + 4 * code), 32'h0000_5A5A);
      rd_refused(bank_addr(busy, HVF_TBL_EDGE + 4 * code));
      wr_refused(bank_addr(busy, HVF_TBL_REF_DELAY + 4 * subband), 32'h00A5_A5A5);
      rd_refused(bank_addr(busy, HVF_TBL_REF_DELAY + 4 * subband));
      check_exports();
      switch_expect(1, 0, 1);
      check_exports();
    end

    // a referenced bank refuses them after the switch away from it
    take_refs(1);
    busy = ex_active_bank;
    switch_expect(1, 0, 0);
    wr_refused(bank_addr(busy, HVF_TBL_EDGE + 4 * (HVF_WCODES - 1)), 32'h0000_0001);
    rd_refused(bank_addr(busy, HVF_TBL_EDGE));
    wr_refused(bank_addr(busy, HVF_TBL_REF_DELAY + 4 * (HVF_SB_MAX - 1)), 32'h0000_0001);
    rd_refused(bank_addr(busy, HVF_TBL_REF_DELAY));
    wr_refused(bank_addr(busy, HVF_TBL_TAIL + 4 * (HVF_WCODES - 1)), 32'h0000_0001);
    rd_refused(bank_addr(busy, HVF_TBL_TAIL));
    wr_refused(bank_addr(busy, HVF_TBL_SCALE + 4 * (HVF_SB_MAX - 1)), 32'h0000_0001);
    rd_refused(bank_addr(busy, HVF_TBL_SCALE));
    check_exports();
    release_refs(busy, 1);
    ex_switch_done++;
    edge_write(busy, HVF_WCODES - 1, 32'h0000_FFFF);
    ref_write(busy, HVF_SB_MAX - 1, 32'h00FF_FFFF);
    edge_write(busy, 0, 32'h0);
    ref_write(busy, 0, 32'h0);
    check_edge_ref_readback(busy);
    check_exports();
    switch_expect(1, 0, 1);
    check_registers();
  endtask

  task automatic test_switching();
    logic [31:0] data;
    int          start;
    int          release_cycle;
    int          refused_before;
    int          done_before;
    $display("first switch and bumps");
    layout_write(0, CH_A, SUB_A, SBCH_A);
    layout_write(1, CH_A, SUB_A, SBCH_A);
    check_exports();

    // first switch activates bank 0 and bumps
    switch_expect(1, 1, 1);
    check_registers();
    check_exports();

    // the active bank is closed, the other open
    wr_refused(bank_addr(0, HVF_TBL_DELAY), 32'h1);
    rd_refused(bank_addr(0, HVF_TBL_CHANNELS));
    rd_refused(bank_addr(0, HVF_TBL_GAIN));
    wr_refused(bank_addr(0, HVF_TBL_EDGE), 32'h1);
    rd_refused(bank_addr(0, HVF_TBL_REF_DELAY));
    wr_refused(bank_addr(0, HVF_TBL_TAIL), 32'h1);
    rd_refused(bank_addr(0, HVF_TBL_TAIL));
    wr_refused(bank_addr(0, HVF_TBL_SCALE), 32'h1);
    rd_refused(bank_addr(0, HVF_TBL_SCALE));
    rd_expect(bank_addr(1, HVF_TBL_CHANNELS), CH_A);

    // same layout: no bump
    switch_expect(1, 0, 1);
    switch_expect(1, 0, 1);
    check_registers();

    // delay mode alone: no bump, and the mode follows the switch
    $display("delay mode");
    delay_mode_switches();

    $display("edges and reference delays");
    edge_ref_switches();

    // layout change bumps
    layout_write(1, CH_B, SUB_B, SBCH_A);
    switch_expect(1, 1, 1);
    switch_expect(1, 1, 1);
    check_registers();

    // geometry then ingest enable bumps once
    $display("geometry bumps");
    wr(HVF_REG_RING_DEPTH, 32'd4096);
    ex_depth = 4096;
    wr(HVF_REG_CTRL, 32'h2);
    ex_ctrl = 2;
    ex_bumps++;
    settle();
    wr(HVF_REG_CTRL, 32'h3);
    ex_ctrl = 3;
    settle();
    wr(HVF_REG_CTRL, 32'h0);
    wr(HVF_REG_CTRL, 32'h2);
    ex_ctrl = 2;
    settle();
    check_registers();
    wr(HVF_REG_CTRL, 32'h0);
    ex_ctrl = 0;
    wr(HVF_REG_RING_BASE_LO, 32'h1000);
    ex_base[31:0] = 32'h1000;
    wr(HVF_REG_BEAM_STRIDE_HI, 32'h1);
    ex_stride[63:32] = 32'd1;
    wr(HVF_REG_CTRL, 32'h2);
    ex_ctrl = 2;
    ex_bumps++;

    // a switch while the bump is announced is refused
    switch_expect(0, 0, 0);
    check_registers();
    wr(HVF_REG_CTRL, 32'h0);
    ex_ctrl = 0;

    // a geometry write after the last bump is remembered until the next one
    wr(HVF_REG_MARGIN, 32'd5);
    ex_margin = 5;
    wr(HVF_REG_RING_DEPTH, 32'd512);
    ex_depth = 512;
    layout_write(!ex_active_bank, CH_A, SUB_A, SBCH_A);
    switch_expect(1, 0, 1);
    wr(HVF_REG_CTRL, 32'h2);
    ex_ctrl = 2;
    ex_bumps++;
    settle();
    check_registers();

    // references, draining and same-cycle rules
    $display("references");
    take_refs(3);
    rd_expect(HVF_REG_BANK_REFS, {16'(model_refs[1]), 16'(model_refs[0])});
    if (model_refs[ex_active_bank] != 3) fail("three references expected");
    wr_refused(bank_addr(ex_active_bank, HVF_TBL_MASK), 32'h0);

    // switch with an intake in the same cycle: the take lands on the old bank
    hook_take = 1'b1;
    switch_expect(1, 0, 0);
    if (model_refs[!ex_active_bank] != 4) fail("same-cycle intake not counted on the old bank");
    rd_expect(HVF_REG_BANK_REFS, {16'(model_refs[1]), 16'(model_refs[0])});
    rd_expect(HVF_REG_STATUS, ex_status());

    // draining bank is closed, switching back is refused
    wr_refused(bank_addr(!ex_active_bank, HVF_TBL_CHANNELS), 32'h0);
    rd_refused(bank_addr(!ex_active_bank, HVF_TBL_LOGFREQ));
    switch_expect(0, 0, 0);

    // both banks referenced: refused
    take_refs(2);
    switch_expect(0, 0, 0);
    release_refs(ex_active_bank, 2);
    check_registers();

    // SWITCH_DONE within 8 cycles of the last release
    release_refs(!ex_active_bank, 3);
    if (evt_switch_done != ex_switch_done) fail("SWITCH_DONE ahead of the last release");
    @(negedge clk);
    out_ref_release = 1'b1;
    out_ref_bank    = !ex_active_bank;
    release_cycle = cycle;
    @(negedge clk);
    out_ref_release = 1'b0;
    repeat (10) @(posedge clk);
    ex_switch_done++;
    if (evt_switch_done != ex_switch_done) fail("no SWITCH_DONE after the last release");
    else if (last_done_cycle - release_cycle > 8 || last_done_cycle < release_cycle)
      fail($sformatf(
           "SWITCH_DONE %0d cycles after the last release", last_done_cycle - release_cycle));
    check_registers();

    // a retirement one cycle after the switch decision, as from a record whose last word was
    // accepted at the switch edge, is too late for the switch
    take_refs(1);
    switch_expect(1, 0, 0);
    refused_before = evt_switch_refused;
    done_before = evt_switch_done;
    hook_release_next = 1'b1;
    hook_bank = !ex_active_bank;
    wr(HVF_REG_SWITCH, 32'h1);
    repeat (10) @(posedge clk);
    ex_switch_refused++;
    ex_switch_done++;
    if (evt_switch_refused != refused_before + 1)
      fail("switch ahead of the last retirement not refused");
    if (evt_switch_done != done_before + 1) fail("no SWITCH_DONE after the late retirement");
    if (model_refs[0] != 0 || model_refs[1] != 0) fail("late retirement not counted");
    settle();
    check_registers();

    // a switch whose target's last reference retires in the same cycle is accepted
    // and completes the previous switch in that cycle too
    take_refs(1);
    switch_expect(1, 0, 0);
    hook_release = 1'b1;
    hook_bank = !ex_active_bank;
    switch_expect(1, 0, 2);
    check_registers();

    // a table access in the cycle the bank's last reference retires is accepted
    take_refs(1);
    switch_expect(1, 0, 0);
    hook_release = 1'b1;
    hook_bank = !ex_active_bank;
    tbl_write_mask(!ex_active_bank, 1, $urandom);
    repeat (10) @(posedge clk);
    ex_switch_done++;
    check_registers();
    wr(HVF_REG_CTRL, 32'h0);
    ex_ctrl = 0;
  endtask

  // epochs count 1 to 255 and wrap to 1
  task automatic test_epoch_wrap();
    $display("epoch wrap");
    while (ex_epoch != 254) switch_expect(1, 0, 1);
    check_registers();
    switch_expect(1, 0, 1);
    if (sh_epoch[ex_active_bank] != 255) fail("epoch 255 expected");
    check_exports();
    switch_expect(1, 0, 1);
    if (sh_epoch[ex_active_bank] != 1) fail("epoch wrap to 1 expected");
    check_registers();
    check_exports();
  endtask

  // random traffic: table writes on the free bank, references and switches
  task automatic test_random();
    int free_bank;
    $display("random traffic");
    background_reads = 1;
    for (int round = 0; round < 60; round++) begin
      int kind = $urandom_range(0, 5);
      free_bank = !ex_active_bank;
      case (kind)
        0: take_refs($urandom_range(1, 3));
        1: if (model_refs[0] > 0) release_refs(0, 1);
        2: if (model_refs[1] > 0) release_refs(1, 1);
        3: begin
          if (model_refs[free_bank] == 0) begin
            tbl_write_delay(free_bank, $urandom_range(0, HVF_CH_MAX - 1), $urandom);
            tbl_write_gain(free_bank, $urandom_range(0, GAIN_WORDS - 1), $urandom);
            edge_write(free_bank, $urandom_range(0, HVF_WCODES - 1), $urandom);
            ref_write(free_bank, $urandom_range(0, HVF_SB_MAX - 1), $urandom);
            tail_write(free_bank, $urandom_range(0, HVF_WCODES - 1), $urandom_range(0, 3));
            scale_write(free_bank, $urandom_range(0, HVF_SB_MAX - 1), $urandom_range(0, 32'h1_0000));
          end else begin
            wr_refused(bank_addr(free_bank, HVF_TBL_DELAY), 32'h0);
            wr_refused(bank_addr(free_bank, HVF_TBL_REF_DELAY), 32'h0);
            wr_refused(bank_addr(free_bank, HVF_TBL_SCALE), 32'h0);
          end
        end
        default: begin
          bit ok = model_refs[free_bank] == 0;
          switch_expect(ok, 0, ok && model_refs[ex_active_bank] == 0);
        end
      endcase
      if (evt_switch_done != ex_switch_done) begin
        // a drained bank finished during the round
        ex_switch_done = evt_switch_done;
      end
    end
    background_reads = 0;
    while (model_refs[0] > 0) release_refs(0, 1);
    while (model_refs[1] > 0) release_refs(1, 1);
    repeat (10) @(posedge clk);
    ex_switch_done = evt_switch_done;
    check_registers();
    check_exports();
    check_edge_ref_readback(!ex_active_bank);
    for (int b = 0; b < 2; b++) begin
      if (b != ex_active_bank) begin
        sweep_delay_port(b);
        sweep_mask_port(b);
      end
    end
  endtask

  logic [31:0] bad_scales[] = '{32'h0001_0001, 32'h0001_FFFF, 32'h0002_0000, 32'h8000_0000, 32'hFFFF_FFFF};

  task automatic check_window(input int bank, input int code, input bit valid);
    check_exports();
    if (window_bad(bank, code) == valid)
      fail($sformatf("model calls window %0d of bank %0d %s", code, bank, valid ? "bad" : "good"));
  endtask

  // TAIL and SCALE of the free bank: refused scales, window validity after either write,
  // and the largest scale over the subbands below SUBBANDS
  task automatic tail_scale_values(input int bank);
    int code = $urandom_range(0, HVF_WCODES - 1);
    int subband = $urandom_range(0, HVF_SB_MAX - 1);
    logic [17:0] scale_addr = bank_addr(bank, HVF_TBL_SCALE + 4 * subband);

    // refused scales change nothing
    scale_write(bank, subband, 32'h1_0000);
    rd_expect(scale_addr, 32'h1_0000);
    foreach (bad_scales[i]) begin
      wr_refused(scale_addr, bad_scales[i]);
      rd_expect(scale_addr, 32'h1_0000);
    end
    scale_write(bank, subband, 32'h0);
    rd_expect(scale_addr, 32'h0);
    scale_write(bank, subband, 32'hFFFF);
    rd_expect(scale_addr, 32'hFFFF);
    check_exports();

    // on + TAIL at the maximum window and one above, the on-pulse written first
    window_write(bank, code, HVF_WIN_MAX - 5, 2, 3, 4);
    tail_write(bank, code, 5);
    check_window(bank, code, 1);
    tail_write(bank, code, 6);
    check_window(bank, code, 0);
    tail_write(bank, code, 5);
    check_window(bank, code, 1);

    // the tail written first
    tail_write(bank, code, 3);
    window_write(bank, code, HVF_WIN_MAX - 2, 2, 3, 4);
    check_window(bank, code, 0);
    window_write(bank, code, HVF_WIN_MAX - 3, 2, 3, 4);
    check_window(bank, code, 1);
    rd_expect(bank_addr(bank, HVF_TBL_TAIL + 4 * code), 32'd3);

    // the whole 16-bit field counts, the upper half is dropped
    window_write(bank, code, 1, 1, 1, 0);
    tail_write(bank, code, 32'(1 << HVF_WIN_W));
    check_window(bank, code, 0);
    tail_write(bank, code, 32'h0000_FFFF);
    check_window(bank, code, 0);
    tail_write(bank, code, 32'hFFFF_0000 | 32'(HVF_WIN_MAX - 1));
    rd_expect(bank_addr(bank, HVF_TBL_TAIL + 4 * code), 32'(HVF_WIN_MAX - 1));
    check_window(bank, code, 1);
    window_write(bank, code, HVF_WIN_MAX, 1, 1, 0);
    tail_write(bank, code, 0);
    check_window(bank, code, 1);
    tail_write(bank, code, 1);
    check_window(bank, code, 0);
    tail_write(bank, code, 0);
  endtask

  // a large scale above the subband count must not count, in any order of writes
  task automatic scale_max_orders(input int bank);
    int choices[$];
    choices = '{0, 1, 4, SUB_B, SUB_A - 1, SUB_A, SUB_A + 1, 255};
    for (int j = 0; j < HVF_SB_MAX; j++) scale_write(bank, j, $urandom_range(0, 32'h7FFF));
    layout_write(bank, CH_B, SUB_B, SBCH_A);
    scale_write(bank, HVF_SB_MAX - 1, 32'h1_0000);
    check_exports();
    if (expected_smax(bank) == 32'h1_0000) fail("largest scale above SUBBANDS counted by the model");
    param_write(bank, 1, SUB_A);
    check_exports();
    param_write(bank, 1, SUB_B);
    check_exports();
    scale_write(bank, SUB_B - 1, 32'h0_C000);
    check_exports();
    scale_write(bank, SUB_B - 1, 32'h0_0001);
    check_exports();
    for (int step = 0; step < 40; step++) begin
      if ($urandom_range(0, 2) == 0) begin
        param_write(bank, 1, choices[$urandom_range(0, choices.size() - 1)]);
      end else begin
        int subband = $urandom_range(0, HVF_SB_MAX - 1);
        scale_write(bank, subband, ($urandom_range(0, 3) == 0) ? 32'h1_0000 :
                    $urandom_range(0, 32'h1_0000));
      end
      if ($urandom_range(0, 1) == 0) check_exports();
    end
    check_exports();
  endtask

  // the last SUBBANDS or SCALE write is followed by a switch as early as the bus allows
  task automatic scale_max_early_switch(input int round);
    int target = !ex_active_bank;
    int subbands = $urandom_range(4, HVF_SB_MAX);
    int counted = $urandom_range(0, subbands - 1);
    int uncounted = $urandom_range(subbands, HVF_SB_MAX);
    int checks_before = smax_checks;
    bit bump;
    for (int j = 0; j < HVF_SB_MAX; j++) scale_write(target, j, $urandom_range(0, 32'h3FFF));
    param_write(target, 0, subbands * SBCH_A);
    param_write(target, 2, SBCH_A);
    case (round % 4)
      0: begin
        // a higher scale among the counted subbands
        param_write(target, 1, subbands);
        back_to_back = 1;
        scale_write(target, counted, 32'h1_0000 - 32'(round));
      end
      1: begin
        // the only large scale lowered
        param_write(target, 1, subbands);
        scale_write(target, counted, 32'h1_0000);
        back_to_back = 1;
        scale_write(target, counted, 32'h0_4000 + 32'(round));
      end
      2: begin
        // SUBBANDS raised over a large scale
        param_write(target, 1, subbands);
        if (uncounted < HVF_SB_MAX) scale_write(target, uncounted, 32'h0_F000 + 32'(round));
        param_write(target, 0, (uncounted + 1 > HVF_SB_MAX ? HVF_SB_MAX : uncounted + 1) * SBCH_A);
        back_to_back = 1;
        param_write(target, 1, uncounted + 1 > HVF_SB_MAX ? HVF_SB_MAX : uncounted + 1);
      end
      default: begin
        // SUBBANDS lowered under a large scale
        scale_write(target, subbands - 1, 32'h1_0000);
        param_write(target, 1, HVF_SB_MAX);
        param_write(target, 0, (subbands - 1 < 4 ? 4 : subbands - 1) * SBCH_A);
        back_to_back = 1;
        param_write(target, 1, subbands - 1 < 4 ? 4 : subbands - 1);
      end
    endcase
    bump = sh_param[target][0] != sh_param[ex_active_bank][0] ||
        sh_param[target][1] != sh_param[ex_active_bank][1] ||
        sh_param[target][2] != sh_param[ex_active_bank][2];
    switch_expect(1, bump, model_refs[ex_active_bank] == 0);
    back_to_back = 0;
    if (smax_checks != checks_before + 1) fail("switch not seen by the SCALE_max monitor");
    check_exports();
  endtask

  task automatic test_tail_scale();
    $display("tails and scales");
    tail_scale_values(!ex_active_bank);
    scale_max_orders(!ex_active_bank);
    for (int round = 0; round < 12; round++) scale_max_early_switch(round);

    // tables of the active and of a referenced bank are closed
    wr_refused(bank_addr(ex_active_bank, HVF_TBL_TAIL), 32'h0);
    rd_refused(bank_addr(ex_active_bank, HVF_TBL_SCALE + 4 * (HVF_SB_MAX - 1)));
    layout_write(!ex_active_bank, sh_param[ex_active_bank][0], sh_param[ex_active_bank][1],
                 sh_param[ex_active_bank][2]);
    take_refs(1);
    switch_expect(1, 0, 0);
    wr_refused(bank_addr(!ex_active_bank, HVF_TBL_SCALE), 32'h0);
    rd_refused(bank_addr(!ex_active_bank, HVF_TBL_TAIL + 4 * (HVF_WCODES - 1)));
    release_refs(!ex_active_bank, 1);
    ex_switch_done++;
    check_edge_ref_readback(!ex_active_bank);
    check_registers();
  endtask

  task automatic counts_reset();
    model_reset();
    model_refs = '{0, 0};
    bumps = 0;
    evt_switch_done = 0;
    evt_switch_refused = 0;
    evt_gen_bump = 0;
    ex_bumps = 0;
    ex_switch_done = 0;
    ex_switch_refused = 0;
  endtask

  // reset in the middle of a read-modify-write, access in the first cycle after
  task automatic test_reset();
    logic [31:0] data;
    int          waited;
    int          rmw_bank;
    $display("reset in mid-traffic");
    rmw_bank = !ex_active_bank;
    take_refs(2);
    fork
      begin
        logic [31:0] rdata;
        logic        err;
        apb(1'b1, bank_addr(!ex_active_bank, HVF_TBL_DELAY + 4), 32'h00AB_CDEF, 4'hF, rdata, err);
      end
      begin
        @(posedge clk);
        @(posedge clk);
        #2 rst_n = 1'b0;
      end
    join_any
    disable fork;
    #1;
    if (pready || pslverr || cfg_gen_bump || cfg_intake_hold || cfg_active_valid || cfg_ob_wr ||
        cfg_ob_rd || cfg_evt != 0)
      fail("outputs active in reset");

    // the host starts an access while the block is in reset
    @(negedge clk);
    psel            = 1'b1;
    penable         = 1'b0;
    pwrite          = 1'b0;
    paddr           = HVF_REG_ID;
    cnd_ref_take    = 1'b0;
    out_ref_release = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    repeat (3) begin
      @(negedge clk);
      if (pready) fail("pready in reset");
    end
    counts_reset();
    sh_delay_ok[rmw_bank][1] = 0;
    rst_n = 1'b1;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!pready && waited < 6);
    if (!pready || waited > 3) fail("access in the first cycle after reset not served");
    else if (prdata !== HVF_ID_VALUE || pslverr) fail("access after reset returned bad data");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    @(posedge clk);
    check_registers();
    check_exports();
  endtask

  // setup phase in reset, access phase from the first cycle after; the decode of such an access
  // takes one more cycle, so it may need five
  task automatic first_access(input logic write, input logic [17:0] addr, input logic [31:0] data,
                              output logic [31:0] rdata, output logic err);
    int waited;
    @(negedge clk);
    rst_n   = 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    counts_reset();
    rst_n  = 1'b1;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!pready && waited < 8);
    if (!pready || waited > 4)
      fail($sformatf("access to %h after reset not complete in 5 cycles", addr));
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    repeat (2) @(posedge clk);
  endtask

  task automatic test_reset_slow();
    logic [31:0] data;
    logic        err;
    int          word;
    $display("slow accesses after reset");
    first_access(1'b0, HVF_REG_IRQ_STATUS, 32'h0, data, err);
    if (err || data !== ob_value(7'(HVF_REG_IRQ_STATUS >> 2)))
      fail($sformatf("forwarded read after reset: %h, error %0d", data, err));

    word = 0;
    while (word < GAIN_WORDS - 1 && !sh_gain_ok[0][2*word]) word++;
    first_access(1'b0, bank_addr(0, HVF_TBL_GAIN + 4 * word), 32'h0, data, err);
    if (!sh_gain_ok[0][2*word]) fail("no gain word written before the reset");
    else if (err || data !== {sh_gain[0][2*word+1], sh_gain[0][2*word]})
      fail($sformatf("gain word %0d read after reset: %h, error %0d", word, data, err));

    first_access(1'b1, HVF_REG_RING_DEPTH, 32'd12, data, err);
    if (!err) fail("bad ring depth after reset accepted");

    // no bank is written after a reset, so the switch is refused
    first_access(1'b1, HVF_REG_SWITCH, 32'h1, data, err);
    if (err) fail("switch write after reset refused on the bus");
    if (evt_switch_refused != 1) fail("switch after reset not refused");

    first_access(1'b1, bank_addr(1, HVF_TBL_WINDOW + 12), 32'h0003_0002, data, err);
    if (err) fail("window write after reset refused");
    sh_win[1][3]  = 32'h0003_0002;
    sh_written[1] = 1;
    check_registers();
    check_exports();
  endtask

  // channel tables by number: delay constants, log-frequencies, gains, static masks
  localparam int TABLES = 4;

  function automatic string table_name(input int tbl);
    case (tbl)
      0: return "delay";
      1: return "log-frequency";
      2: return "gain";
      default: return "mask";
    endcase
  endfunction

  function automatic int table_words(input int tbl);
    case (tbl)
      0: return HVF_CH_MAX;
      1: return LF_WORDS;
      2: return GAIN_WORDS;
      default: return MASK_WORDS;
    endcase
  endfunction

  // apb words that the block stores as one table word
  function automatic int table_group(input int tbl);
    return tbl < 2 ? 4 : 1;
  endfunction

  function automatic logic [17:0] table_addr(input int bank, input int tbl, input int index);
    case (tbl)
      0: return bank_addr(bank, HVF_TBL_DELAY + 4 * index);
      1: return bank_addr(bank, HVF_TBL_LOGFREQ + 4 * index);
      2: return bank_addr(bank, HVF_TBL_GAIN + 4 * index);
      default: return bank_addr(bank, HVF_TBL_MASK + 4 * index);
    endcase
  endfunction

  function automatic logic [31:0] stored_word(input int tbl, input logic [31:0] data);
    return tbl == 0 ? {8'd0, data[HVF_CONST_W-1:0]} : data;
  endfunction

  function automatic logic [31:0] shadow_word(input int bank, input int tbl, input int index);
    case (tbl)
      0: return {8'd0, sh_delay[bank][index]};
      1: return {sh_lf[bank][2*index+1], sh_lf[bank][2*index]};
      2: return {sh_gain[bank][2*index+1], sh_gain[bank][2*index]};
      default: return sh_mask[bank][index];
    endcase
  endfunction

  function automatic bit shadow_known(input int bank, input int tbl, input int index);
    case (tbl)
      0: return sh_delay_ok[bank][index];
      1: return sh_lf_ok[bank][2*index] && sh_lf_ok[bank][2*index+1];
      2: return sh_gain_ok[bank][2*index] && sh_gain_ok[bank][2*index+1];
      default: return sh_mask_ok[bank][index];
    endcase
  endfunction

  task automatic shadow_set(input int bank, input int tbl, input int index, input logic [31:0] data,
                            input bit known);
    case (tbl)
      0: begin
        sh_delay[bank][index]    = data[HVF_CONST_W-1:0];
        sh_delay_ok[bank][index] = known;
      end
      1: begin
        sh_lf[bank][2*index]      = data[15:0];
        sh_lf[bank][2*index+1]    = data[31:16];
        sh_lf_ok[bank][2*index]   = known;
        sh_lf_ok[bank][2*index+1] = known;
      end
      2: begin
        sh_gain[bank][2*index]      = data[15:0];
        sh_gain[bank][2*index+1]    = data[31:16];
        sh_gain_ok[bank][2*index]   = known;
        sh_gain_ok[bank][2*index+1] = known;
      end
      default: begin
        sh_mask[bank][index]    = data;
        sh_mask_ok[bank][index] = known;
      end
    endcase
  endtask

  task automatic tbl_write(input int bank, input int tbl, input int index, input logic [31:0] data);
    case (tbl)
      0: tbl_write_delay(bank, index, data);
      1: tbl_write_lf(bank, index, data);
      2: tbl_write_gain(bank, index, data);
      default: tbl_write_mask(bank, index, data);
    endcase
  endtask

  // fresh values never repeat in a table, because an odd multiplier gives 2^24 distinct low
  // 24 bits
  int unsigned fresh_serial = 0;

  function automatic logic [31:0] fresh_value();
    logic [31:0] value;
    do begin
      fresh_serial++;
      value = (fresh_serial * 32'h9E37_79B1) ^ 32'h5A3C_96E1;
    end while (value[15:0] == 0 || value[31:16] == 0 || value[23:0] == 0);
    return value;
  endfunction

  task automatic fill_tables();
    back_to_back = 1;
    for (int bank = 0; bank < 2; bank++)
      for (int tbl = 0; tbl < TABLES; tbl++)
        for (int index = 0; index < table_words(tbl); index++)
          tbl_write(bank, tbl, index, fresh_value());
    back_to_back = 0;
  endtask

  // both ports over both banks with every enable high. The mask port makes one pass per eight
  // beams so that every gain entry is read.
  localparam int GAIN_PASSES = HVF_BEAMS / 8;

  task automatic sweep_all_ports();
    int delay_order[$];
    int mask_order[$];
    int checks_before = port_checks;
    for (int a = 0; a < 2 * DLY_ADDRS; a++) delay_order.push_back(a);
    for (int a = 0; a < 2 * GAIN_PASSES * MSK_ADDRS; a++) mask_order.push_back(a);
    delay_order.shuffle();
    mask_order.shuffle();
    sweeping = 1;
    for (int step = 0; step < mask_order.size() + 3; step++) begin
      @(negedge clk);
      dly_const_rd_en = step < delay_order.size();
      msk_tbl_rd_en   = step < mask_order.size();
      if (dly_const_rd_en) begin
        dly_const_rd_bank = 1'(delay_order[step] / DLY_ADDRS);
        dly_const_rd_addr = (HVF_CH_W - 2)'(delay_order[step] % DLY_ADDRS);
      end
      if (msk_tbl_rd_en) begin
        int addr;
        int pass;
        addr            = mask_order[step] % MSK_ADDRS;
        pass            = (mask_order[step] / MSK_ADDRS) % GAIN_PASSES;
        msk_tbl_rd_bank = 1'(mask_order[step] / (GAIN_PASSES * MSK_ADDRS));
        msk_tbl_rd_addr = (HVF_CH_W - 3)'(addr);
        msk_tbl_rd_beam = HVF_BEAM_W'(8 * pass + addr % 8);
      end
    end
    @(negedge clk);
    sweeping = 0;

    // a step checks four constants, or eight log-frequencies, eight mask bits and a gain. An
    // unknown target word can skip up to 32 of these checks.
    if (port_checks - checks_before < 12 * HVF_CH_MAX - 32)
      fail($sformatf(
           "port sweep checked %0d entries, expected at least %0d",
           port_checks - checks_before,
           12 * HVF_CH_MAX - 32
           ));
  endtask

  task automatic check_word(input int bank, input int tbl, input int index);
    if (index >= 0 && index < table_words(tbl) && shadow_known(bank, tbl, index))
      rd_expect(table_addr(bank, tbl, index), shadow_word(bank, tbl, index));
  endtask

  // one table access with rst_n falling 2 ns into cycle point, counted from the setup phase as
  // cycle 0. A negative point gives no reset, and read_bank >= 0 keeps both read ports busy.
  task automatic table_access(input bit write, input logic [17:0] addr, input logic [31:0] data,
                              input int point, input int read_bank, output int ready_cycle,
                              output logic [31:0] rdata, output logic err);
    ready_cycle = -1;
    rdata = 'x;
    err = 1'b0;
    sweeping = 1;
    @(posedge clk);
    for (int c = 0; c < 8; c++) begin
      if (c == point) begin
        #2;
        rst_n           = 1'b0;
        psel            = 1'b0;
        penable         = 1'b0;
        dly_const_rd_en = 1'b0;
        msk_tbl_rd_en   = 1'b0;
        break;
      end
      @(negedge clk);
      if (c == 0) begin
        psel    = 1'b1;
        penable = 1'b0;
        pwrite  = write;
        paddr   = addr;
        pwdata  = data;
        pstrb   = write ? 4'hF : 4'h0;
        pprot   = 3'($urandom);
      end else if (ready_cycle < 0) begin
        penable = 1'b1;
      end else begin
        psel    = 1'b0;
        penable = 1'b0;
      end
      if (read_bank >= 0) begin
        dly_const_rd_en   = 1'($urandom_range(0, 1));
        dly_const_rd_bank = 1'(read_bank);
        dly_const_rd_addr = (HVF_CH_W - 2)'($urandom_range(0, DLY_ADDRS - 1));
        msk_tbl_rd_en     = 1'($urandom_range(0, 1));
        msk_tbl_rd_bank   = 1'(read_bank);
        msk_tbl_rd_addr   = (HVF_CH_W - 3)'($urandom_range(0, MSK_ADDRS - 1));
        msk_tbl_rd_beam   = HVF_BEAM_W'($urandom);
      end
      #1;
      if (psel && penable && pready && ready_cycle < 0) begin
        ready_cycle = c;
        rdata       = prdata;
        err         = pslverr;
      end
      @(posedge clk);
      if (point < 0 && ready_cycle >= 0 && c > ready_cycle) break;
    end
    if (point < 0 && ready_cycle < 0) begin
      psel    = 1'b0;
      penable = 1'b0;
      fail($sformatf("table access to %h not complete", addr));
    end
    dly_const_rd_en = 1'b0;
    msk_tbl_rd_en   = 1'b0;
    sweeping = 0;
  endtask

  int reset_runs = 0;
  int cut_old[TABLES] = '{default: 0};
  int cut_new[TABLES] = '{default: 0};
  int cut_other[TABLES] = '{default: 0};

  task automatic table_reset_run(input int bank, input int tbl, input bit write, input int index,
                                 input int point, input int ready_expected, input bit reads);
    int          size = table_group(tbl);
    int          first = index / size * size;
    int          other = 1 - bank;
    logic [31:0] old_words[4];
    logic [31:0] new_words[4];
    logic [31:0] got[4];
    logic [31:0] data;
    logic [31:0] rdata;
    logic        err;
    int          ready;
    bit          cut;
    string       run;

    for (int i = 0; i < size; i++) old_words[i] = shadow_word(bank, tbl, first + i);
    new_words = old_words;
    data = fresh_value();
    if (write) new_words[index-first] = stored_word(tbl, data);
    run = $sformatf(
        "%s %s of bank %0d word %0d (data %h), reset in cycle %0d%s",
        table_name(tbl),
        write ? "write" : "read",
        bank,
        index,
        data,
        point,
        reads ? " with reads of the other bank" : ""
    );
    reset_runs++;

    table_access(write, table_addr(bank, tbl, index), data, point, reads ? other : -1, ready, rdata,
                 err);
    repeat (3) @(posedge clk);
    @(negedge clk);
    counts_reset();
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    if (ready >= 0 && ready != ready_expected)
      fail($sformatf("%s: pready in cycle %0d, expected %0d", run, ready, ready_expected));
    if (point > ready_expected && ready < 0) fail($sformatf("%s: access not complete", run));
    if (ready >= 0 && err) fail($sformatf("%s: refused", run));
    if (!write && ready >= 0 && rdata !== old_words[index-first])
      fail($sformatf("%s: read %h, expected %h", run, rdata, old_words[index-first]));

    // the written word may hold anything once the access has started and not completed
    cut = write && point > 0 && ready < 0;
    if (write && ready >= 0) shadow_set(bank, tbl, index, data, 1);
    for (int i = 0; cut && i < size; i++) shadow_set(bank, tbl, first + i, old_words[i], 0);

    sweep_all_ports();
    for (int b = 0; b < 2; b++) for (int t = 0; t < TABLES; t++) check_word(b, t, 0);
    for (int i = first - size; i < first + 2 * size; i++) check_word(bank, tbl, i);
    for (int i = first; i < first + size; i++) check_word(other, tbl, i);

    if (cut) begin
      bit is_old = 1;
      bit is_new = 1;
      for (int i = 0; i < size; i++) begin
        rd(table_addr(bank, tbl, first + i), got[i]);
        if (got[i] !== old_words[i]) is_old = 0;
        if (got[i] !== new_words[i]) is_new = 0;
      end
      if (is_old) cut_old[tbl]++;
      else if (is_new) cut_new[tbl]++;
      else cut_other[tbl]++;
      for (int i = 0; i < size; i++) tbl_write(bank, tbl, first + i, fresh_value());
    end

    check_exports();
    rd_expect(HVF_REG_STATUS, ex_status());
  endtask

  // resets in every cycle of table writes and reads on both banks. Only the word of an
  // unfinished write may change.
  task automatic test_reset_table_access();
    int targets[3];
    int ready_cycle;
    logic [31:0] data;
    logic [31:0] rdata;
    logic        err;
    int unsigned writes_met = dut.u_tbl.u_hvf_cfg_tbl_chk.resets_in_write;
    $display("reset in table accesses");
    fill_tables();
    sweep_all_ports();

    for (int tbl = 0; tbl < TABLES; tbl++) begin
      int size;
      int groups;
      size = table_group(tbl);
      groups = table_words(tbl) / size;
      targets[0] = size == 1 ? 1 : $urandom_range(1, size - 1);
      targets[1] = (groups / 2 + $urandom_range(0, groups / 4)) * size +
          $urandom_range(0, size - 1);
      targets[2] = table_words(tbl) - size + $urandom_range(0, size - 1);
      for (int bank = 0; bank < 2; bank++) begin
        for (int write = 1; write >= 0; write--) begin
          data = fresh_value();
          table_access(write, table_addr(bank, tbl, targets[0]), data, -1, -1, ready_cycle, rdata,
                       err);
          if (err) fail($sformatf("%s access to bank %0d refused", table_name(tbl), bank));
          if (write) begin
            shadow_set(bank, tbl, targets[0], data, 1);
            sh_written[bank] = 1;
          end else if (rdata !== shadow_word(bank, tbl, targets[0]))
            fail($sformatf(
                 "%s word %0d of bank %0d read %h, expected %h",
                 table_name(tbl),
                 targets[0],
                 bank,
                 rdata,
                 shadow_word(bank, tbl, targets[0])
                 ));
          if (ready_cycle > 4)
            fail($sformatf("%s access complete in cycle %0d", table_name(tbl), ready_cycle));

          // writes take every target at every point, reads one target per point
          for (int n = 0; n < 3; n++)
            for (int point = 0; point <= ready_cycle + 1; point++)
              if (write || point % 3 == n)
                table_reset_run(bank, tbl, write, targets[n], point, ready_cycle,
                                (point + n + bank) % 2 == 1);
        end
      end
      $display("%s words %0d, %0d and %0d: %0d resets in unfinished writes left the old word,",
               table_name(tbl), targets[0], targets[1], targets[2], cut_old[tbl],
               " %0d the new, %0d another", cut_new[tbl], cut_other[tbl]);
    end
    $display("%0d resets in table accesses, %0d of them in a table macro write", reset_runs,
             dut.u_tbl.u_hvf_cfg_tbl_chk.resets_in_write - writes_met);

    // at least one reset per target must have met the macro write
    if (dut.u_tbl.u_hvf_cfg_tbl_chk.resets_in_write - writes_met < 2 * TABLES * 3)
      fail("too few resets met a table macro write");
    check_registers();
  endtask

  initial begin
    model_reset();
    ex_bumps = 0;
    ex_switch_refused = 0;
    ex_switch_done = 0;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    test_reset_values();
    test_register_access();
    test_forwarding();
    test_tables();
    test_consistency();
    test_switching();
    test_epoch_wrap();
    test_tail_scale();
    test_random();
    test_reset();
    test_reset_slow();
    test_reset_table_access();

    // reload after reset and check the read ports again
    $display("reload after reset");
    load_params(0, CH_A, SUB_A, SBCH_A);
    tbl_write_delay(0, 5, $urandom);
    tbl_write_mask(0, 0, $urandom);
    rd_expect(HVF_REG_STATUS, ex_status());
    switch_expect(1, 1, 1);
    check_registers();

    repeat (5) @(posedge clk);
    $display("%0d read port values checked", port_checks);
    if (port_checks < 1000) fail("too few read port checks");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
