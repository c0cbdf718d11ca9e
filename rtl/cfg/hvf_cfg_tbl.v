module hvf_cfg_tbl (
    clk,
    rst_n,
    tbl_start_delay,
    tbl_start_logfreq,
    tbl_start_gain,
    tbl_start_mask,
    tbl_write,
    tbl_bank,
    tbl_index,
    tbl_wdata,
    tbl_done,
    tbl_rdata,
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
    cfg_gain_rd_data
);

  `include "hvf_params.vh"
  `include "hvf_defs.vh"

  localparam integer BANKS = 2;
  localparam integer INDEX_W = HVF_CH_W;

  // table geometry
  localparam integer CONST_PER_WORD = 4;
  localparam integer LF_PER_WORD = 8;
  localparam integer MASK_BITS = 32;
  localparam integer DLY_DEPTH = HVF_CH_MAX / CONST_PER_WORD;
  localparam integer DLY_WIDTH = CONST_PER_WORD * HVF_CONST_W;
  localparam integer DLY_AW = $clog2(DLY_DEPTH);
  localparam integer LF_DEPTH = HVF_CH_MAX / LF_PER_WORD;
  localparam integer LF_WIDTH = LF_PER_WORD * HVF_LF_W;
  localparam integer LF_AW = $clog2(LF_DEPTH);
  localparam integer GAIN_DEPTH = HVF_BEAMS * HVF_GAINS_PER_BEAM;
  localparam integer GAIN_AW = $clog2(GAIN_DEPTH);
  localparam integer MASK_DEPTH = HVF_CH_MAX / MASK_BITS;
  localparam integer MASK_AW = $clog2(MASK_DEPTH);
  localparam integer MSK_RD_AW = HVF_CH_W - 3;
  localparam integer GROUPS_PER_ADDR = 3;

  // engine steps
  localparam [1:0] ENG_IDLE = 2'd0;
  localparam [1:0] ENG_STEP1 = 2'd1;
  localparam [1:0] ENG_STEP2 = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire tbl_start_delay;
  input wire tbl_start_logfreq;
  input wire tbl_start_gain;
  input wire tbl_start_mask;
  input wire tbl_write;
  input wire tbl_bank;
  input wire [INDEX_W-1:0] tbl_index;
  input wire [HVF_APB_DW-1:0] tbl_wdata;
  output reg tbl_done;
  output reg [HVF_APB_DW-1:0] tbl_rdata;
  input wire dly_const_rd_en;
  input wire dly_const_rd_bank;
  input wire [HVF_CH_W-3:0] dly_const_rd_addr;
  output wire [DLY_WIDTH-1:0] cfg_const_rd_data;
  input wire msk_tbl_rd_en;
  input wire msk_tbl_rd_bank;
  input wire [MSK_RD_AW-1:0] msk_tbl_rd_addr;
  input wire [HVF_BEAM_W-1:0] msk_tbl_rd_beam;
  output wire [LF_WIDTH-1:0] cfg_lf_rd_data;
  output wire [7:0] cfg_mask_rd_data;
  output wire [HVF_GAIN_W-1:0] cfg_gain_rd_data;

  reg [1:0] eng_state_q;
  reg [1:0] eng_step_q;
  reg eng_delay_q;
  reg eng_logfreq_q;
  reg eng_gain_q;
  reg eng_mask_q;
  reg eng_write_q;
  reg eng_bank_q;
  reg [INDEX_W-1:0] eng_index_q;
  reg [HVF_APB_DW-1:0] eng_wdata_q;
  reg [HVF_GAIN_W-1:0] eng_gain_even_q;

  wire eng_start = tbl_start_delay | tbl_start_logfreq | tbl_start_gain | tbl_start_mask;
  wire eng_idle = (eng_state_q == ENG_IDLE);

  // the operation in hand, straight from the request in its first cycle
  wire eng_delay = eng_idle ? tbl_start_delay : eng_delay_q;
  wire eng_logfreq = eng_idle ? tbl_start_logfreq : eng_logfreq_q;
  wire eng_gain = eng_idle ? tbl_start_gain : eng_gain_q;
  wire eng_mask = eng_idle ? tbl_start_mask : eng_mask_q;
  wire eng_write = eng_idle ? tbl_write : eng_write_q;

  // bank, address and data of the macros are selected by a copy of the state that
  // has no reset, because the tables keep their contents over a reset and a reset
  // that clears the select would move them under a write enable still high
  wire eng_step_idle = (eng_step_q == ENG_IDLE);
  wire eng_step_odd = (eng_step_q == ENG_STEP1);
  wire eng_bank = eng_step_idle ? tbl_bank : eng_bank_q;
  wire [INDEX_W-1:0] eng_index = eng_step_idle ? tbl_index : eng_index_q;
  wire [HVF_APB_DW-1:0] eng_wdata = eng_step_idle ? tbl_wdata : eng_wdata_q;

  // ram read data of the bank in hand
  wire [DLY_WIDTH-1:0] eng_dly_rdata[0:BANKS-1];
  wire [LF_WIDTH-1:0] eng_lf_rdata[0:BANKS-1];
  wire [HVF_GAIN_W-1:0] eng_gain_rdata[0:BANKS-1];
  wire [MASK_BITS-1:0] eng_mask_rdata[0:BANKS-1];

  wire [DLY_WIDTH-1:0] eng_dly_word = eng_dly_rdata[eng_bank];
  wire [LF_WIDTH-1:0] eng_lf_word = eng_lf_rdata[eng_bank];
  wire [1:0] eng_slice = eng_index[1:0];

  // engine ram requests
  reg eng_ram_en;
  reg eng_ram_we;
  reg eng_gain_odd;
  reg [DLY_WIDTH-1:0] eng_dly_wdata;
  reg [LF_WIDTH-1:0] eng_lf_wdata;
  reg [HVF_GAIN_W-1:0] eng_gain_wdata;
  reg [1:0] eng_state_next;

  // delay and log-frequency writes merge into the word read in the cycle before,
  // because the macros have no write mask. every write waits for the cycle after
  // the access is accepted, because the accept decision holds terms that a reset
  // raises and must not reach a write enable
  always @(*) begin
    eng_ram_en                                        = 1'b0;
    eng_ram_we                                        = 1'b0;
    eng_gain_odd                                      = 1'b0;
    tbl_done                                          = 1'b0;
    tbl_rdata                                         = {HVF_APB_DW{1'b0}};
    eng_state_next                                    = eng_state_q;
    eng_dly_wdata                                     = eng_dly_word;
    eng_lf_wdata                                      = eng_lf_word;
    eng_gain_wdata                                    = eng_step_odd ?
        eng_wdata[HVF_APB_DW-1:HVF_GAIN_W] : eng_wdata[HVF_GAIN_W-1:0];
    eng_dly_wdata[eng_slice*HVF_CONST_W+:HVF_CONST_W] = eng_wdata[HVF_CONST_W-1:0];
    eng_lf_wdata[eng_slice*HVF_APB_DW+:HVF_APB_DW]    = eng_wdata;
    case (eng_state_q)
      ENG_IDLE: begin
        if (eng_start) begin
          eng_ram_en     = 1'b1;
          eng_state_next = ENG_STEP1;
        end
      end
      ENG_STEP1: begin
        if (eng_delay) begin
          eng_ram_en = eng_write;
          eng_ram_we = eng_write;
          tbl_rdata[HVF_CONST_W-1:0] = eng_dly_word[eng_slice*HVF_CONST_W+:HVF_CONST_W];
          tbl_done = 1'b1;
        end else if (eng_logfreq) begin
          eng_ram_en = eng_write;
          eng_ram_we = eng_write;
          tbl_rdata  = eng_lf_word[eng_slice*HVF_APB_DW+:HVF_APB_DW];
          tbl_done   = 1'b1;
        end else if (eng_gain) begin
          eng_ram_en   = 1'b1;
          eng_ram_we   = eng_write;
          eng_gain_odd = 1'b1;
        end else begin
          eng_ram_en = eng_write;
          eng_ram_we = eng_write;
          tbl_rdata  = eng_mask_rdata[eng_bank];
          tbl_done   = 1'b1;
        end
        if (!tbl_done) begin
          eng_state_next = ENG_STEP2;
        end
      end
      default: begin
        eng_ram_en = eng_write;
        eng_ram_we = eng_write;
        tbl_rdata  = {eng_gain_rdata[eng_bank], eng_gain_even_q};
        tbl_done   = 1'b1;
      end
    endcase
    if (tbl_done) begin
      eng_state_next = ENG_IDLE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_state_q   <= ENG_IDLE;
      eng_delay_q   <= 1'b0;
      eng_logfreq_q <= 1'b0;
      eng_gain_q    <= 1'b0;
      eng_mask_q    <= 1'b0;
      eng_write_q   <= 1'b0;
    end else begin
      eng_state_q <= eng_state_next;
      if (eng_idle && eng_start) begin
        eng_delay_q   <= tbl_start_delay;
        eng_logfreq_q <= tbl_start_logfreq;
        eng_gain_q    <= tbl_start_gain;
        eng_mask_q    <= tbl_start_mask;
        eng_write_q   <= tbl_write;
      end
    end
  end

  always @(posedge clk) begin
    eng_step_q <= eng_state_next;
    if (eng_idle && eng_start) begin
      eng_bank_q  <= tbl_bank;
      eng_index_q <= tbl_index;
      eng_wdata_q <= tbl_wdata;
    end
    if (eng_gain_odd) begin
      eng_gain_even_q <= eng_gain_rdata[eng_bank];
    end
  end

  // engine addresses
  wire [ DLY_AW-1:0] eng_dly_addr = eng_index[DLY_AW+1:2];
  wire [  LF_AW-1:0] eng_lf_addr = eng_index[LF_AW+1:2];
  wire [GAIN_AW-1:0] eng_gain_addr = {eng_index[GAIN_AW-2:0], eng_step_odd};
  wire [MASK_AW-1:0] eng_mask_addr = eng_index[MASK_AW-1:0];

  // read port addresses
  localparam [GAIN_AW-1:0] GAINS_PER_BEAM = HVF_GAINS_PER_BEAM[GAIN_AW-1:0];
  wire [GAIN_AW-1:0] rp_gain_base = msk_tbl_rd_beam * GAINS_PER_BEAM;
  wire [GAIN_AW-1:0] rp_gain_addr = rp_gain_base +
      {{(GAIN_AW - MSK_RD_AW + GROUPS_PER_ADDR) {1'b0}}, msk_tbl_rd_addr[MSK_RD_AW-1:GROUPS_PER_ADDR]};
  wire [MASK_AW-1:0] rp_mask_addr = msk_tbl_rd_addr[MASK_AW+1:2];
  wire [LF_AW-1:0] rp_lf_addr = msk_tbl_rd_addr[LF_AW-1:0];
  wire [DLY_AW-1:0] rp_dly_addr = dly_const_rd_addr[DLY_AW-1:0];

  // macro pins of each bank
  wire [        BANKS-1:0] dly_en;
  wire [        BANKS-1:0] dly_we;
  wire [ BANKS*DLY_AW-1:0] dly_addr;
  wire [        BANKS-1:0] lf_en;
  wire [        BANKS-1:0] lf_we;
  wire [  BANKS*LF_AW-1:0] lf_addr;
  wire [        BANKS-1:0] gain_en;
  wire [        BANKS-1:0] gain_we;
  wire [BANKS*GAIN_AW-1:0] gain_addr;
  wire [        BANKS-1:0] mask_en;
  wire [        BANKS-1:0] mask_we;
  wire [BANKS*MASK_AW-1:0] mask_addr;

  // tables of each bank; the read ports win, which the bank rules make conflict-free.
  // a write enable is raised only on the macro that the engine writes, so that a
  // reset can only lower it
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire rp_dly_hit = dly_const_rd_en & (dly_const_rd_bank == bank);
      wire rp_msk_hit = msk_tbl_rd_en & (msk_tbl_rd_bank == bank);
      wire eng_hit = eng_ram_en & (eng_bank == bank);
      wire eng_wr = eng_ram_we & (eng_bank == bank);

      assign dly_en[bank] = rp_dly_hit | (eng_hit & eng_delay);
      assign lf_en[bank] = rp_msk_hit | (eng_hit & eng_logfreq);
      assign gain_en[bank] = rp_msk_hit | (eng_hit & eng_gain);
      assign mask_en[bank] = rp_msk_hit | (eng_hit & eng_mask);

      assign dly_we[bank] = eng_wr & eng_delay & ~rp_dly_hit;
      assign lf_we[bank] = eng_wr & eng_logfreq & ~rp_msk_hit;
      assign gain_we[bank] = eng_wr & eng_gain & ~rp_msk_hit;
      assign mask_we[bank] = eng_wr & eng_mask & ~rp_msk_hit;

      assign dly_addr[bank*DLY_AW+:DLY_AW] = rp_dly_hit ? rp_dly_addr : eng_dly_addr;
      assign lf_addr[bank*LF_AW+:LF_AW] = rp_msk_hit ? rp_lf_addr : eng_lf_addr;
      assign gain_addr[bank*GAIN_AW+:GAIN_AW] = rp_msk_hit ? rp_gain_addr : eng_gain_addr;
      assign mask_addr[bank*MASK_AW+:MASK_AW] = rp_msk_hit ? rp_mask_addr : eng_mask_addr;

      hvf_ram_1p #(
          .WIDTH(DLY_WIDTH),
          .DEPTH(DLY_DEPTH)
      ) u_delay_ram (
          .clk  (clk),
          .en   (dly_en[bank]),
          .we   (dly_we[bank]),
          .addr (dly_addr[bank*DLY_AW+:DLY_AW]),
          .wdata(eng_dly_wdata),
          .rdata(eng_dly_rdata[bank])
      );

      hvf_ram_1p #(
          .WIDTH(LF_WIDTH),
          .DEPTH(LF_DEPTH)
      ) u_logfreq_ram (
          .clk  (clk),
          .en   (lf_en[bank]),
          .we   (lf_we[bank]),
          .addr (lf_addr[bank*LF_AW+:LF_AW]),
          .wdata(eng_lf_wdata),
          .rdata(eng_lf_rdata[bank])
      );

      hvf_ram_1p #(
          .WIDTH(HVF_GAIN_W),
          .DEPTH(GAIN_DEPTH)
      ) u_gain_ram (
          .clk  (clk),
          .en   (gain_en[bank]),
          .we   (gain_we[bank]),
          .addr (gain_addr[bank*GAIN_AW+:GAIN_AW]),
          .wdata(eng_gain_wdata),
          .rdata(eng_gain_rdata[bank])
      );

      hvf_ram_1p #(
          .WIDTH(MASK_BITS),
          .DEPTH(MASK_DEPTH)
      ) u_mask_ram (
          .clk  (clk),
          .en   (mask_en[bank]),
          .we   (mask_we[bank]),
          .addr (mask_addr[bank*MASK_AW+:MASK_AW]),
          .wdata(eng_wdata),
          .rdata(eng_mask_rdata[bank])
      );
    end
  endgenerate

  // read port pipeline, address in cycle 0 and data out in cycle 2
  reg                   rp_dly_en_s1;
  reg                   rp_dly_bank_s1;
  reg                   rp_msk_en_s1;
  reg                   rp_msk_bank_s1;
  reg  [           1:0] rp_mask_byte_s1;
  reg  [ DLY_WIDTH-1:0] rp_const_s2;
  reg  [  LF_WIDTH-1:0] rp_lf_s2;
  reg  [           7:0] rp_mask_s2;
  reg  [HVF_GAIN_W-1:0] rp_gain_s2;

  wire [ MASK_BITS-1:0] rp_mask_word = eng_mask_rdata[rp_msk_bank_s1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_dly_en_s1 <= 1'b0;
      rp_msk_en_s1 <= 1'b0;
    end else begin
      rp_dly_en_s1 <= dly_const_rd_en;
      rp_msk_en_s1 <= msk_tbl_rd_en;
    end
  end

  always @(posedge clk) begin
    if (dly_const_rd_en) begin
      rp_dly_bank_s1 <= dly_const_rd_bank;
    end
    if (msk_tbl_rd_en) begin
      rp_msk_bank_s1  <= msk_tbl_rd_bank;
      rp_mask_byte_s1 <= msk_tbl_rd_addr[1:0];
    end
    if (rp_dly_en_s1) begin
      rp_const_s2 <= eng_dly_rdata[rp_dly_bank_s1];
    end
    if (rp_msk_en_s1) begin
      rp_lf_s2   <= eng_lf_rdata[rp_msk_bank_s1];
      rp_mask_s2 <= rp_mask_word[rp_mask_byte_s1*8+:8];
      rp_gain_s2 <= eng_gain_rdata[rp_msk_bank_s1];
    end
  end

  assign cfg_const_rd_data = rp_const_s2;
  assign cfg_lf_rd_data = rp_lf_s2;
  assign cfg_mask_rd_data = rp_mask_s2;
  assign cfg_gain_rd_data = rp_gain_s2;

endmodule
