module hvf_out_regs (
    clk,
    rst_n,
    evt_in,
    rec_evt,
    rec_retire,
    cfg_ob_wr,
    cfg_ob_rd,
    cfg_ob_addr,
    cfg_ob_wdata,
    out_ob_rdata,
    irq
);

  `include "hvf_params.vh"
  `include "hvf_defs.vh"
  `include "hvf_regs.vh"

  localparam integer OB_AW = 7;
  localparam integer CNT_W = 32;
  localparam integer RECS_W = 16;
  localparam integer TIMER_W = 32;

  // forwarded word addresses, byte offset bits [8:2]
  localparam [OB_AW-1:0] OB_IRQ_STATUS = HVF_REG_IRQ_STATUS[OB_AW+1:2];
  localparam [OB_AW-1:0] OB_IRQ_ENABLE = HVF_REG_IRQ_ENABLE[OB_AW+1:2];
  localparam [OB_AW-1:0] OB_IRQ_COUNT = HVF_REG_IRQ_COUNT[OB_AW+1:2];
  localparam [OB_AW-1:0] OB_IRQ_TIME = HVF_REG_IRQ_TIME[OB_AW+1:2];
  localparam [OB_AW-1:0] OB_COUNTER_CLEAR = HVF_REG_COUNTER_CLEAR[OB_AW+1:2];
  localparam [OB_AW-1:0] OB_COUNTER0 = HVF_REG_COUNTER0[OB_AW+1:2];
  localparam integer COUNTER_SEL_W = $clog2(HVF_EVT_W);

  localparam [RECS_W-1:0] RECS_ONE = 1;
  localparam [RECS_W-1:0] IRQ_COUNT_RESET = 1;
  localparam [TIMER_W-1:0] TIMER_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire [HVF_EVT_W-1:0] evt_in;
  input wire [HVF_EVT_W-1:0] rec_evt;
  input wire rec_retire;
  input wire cfg_ob_wr;
  input wire cfg_ob_rd;
  input wire [OB_AW-1:0] cfg_ob_addr;
  input wire [HVF_APB_DW-1:0] cfg_ob_wdata;
  output wire [HVF_APB_DW-1:0] out_ob_rdata;
  output wire irq;

  // events and register writes are taken one cycle late, together, so a clear
  // and an event of the same cycle still meet
  reg [ HVF_EVT_W-1:0] rg_evt_q;
  reg [ HVF_EVT_W-1:0] rg_rec_evt_q;
  reg                  rg_retire_q;
  reg                  rg_wr_q;
  reg [     OB_AW-1:0] rg_wr_addr_q;
  reg [HVF_APB_DW-1:0] rg_wr_data_q;

  reg [     CNT_W-1:0] rg_count_q     [0:HVF_EVT_W-1];
  reg [ HVF_IRQ_W-1:0] rg_status_q;
  reg [ HVF_IRQ_W-1:0] rg_enable_q;
  reg [    RECS_W-1:0] rg_irq_count_q;
  reg [   TIMER_W-1:0] rg_irq_time_q;
  reg [    RECS_W-1:0] rg_recs_q;
  reg                  rg_running_q;
  reg [   TIMER_W-1:0] rg_timer_q;
  reg                  rg_irq_q;
  reg [HVF_APB_DW-1:0] rg_rdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_evt_q     <= {HVF_EVT_W{1'b0}};
      rg_rec_evt_q <= {HVF_EVT_W{1'b0}};
      rg_retire_q  <= 1'b0;
      rg_wr_q      <= 1'b0;
      rg_wr_addr_q <= {OB_AW{1'b0}};
      rg_wr_data_q <= {HVF_APB_DW{1'b0}};
    end else begin
      rg_evt_q     <= evt_in;
      rg_rec_evt_q <= rec_evt;
      rg_retire_q  <= rec_retire;
      rg_wr_q      <= cfg_ob_wr;
      if (cfg_ob_wr) begin
        rg_wr_addr_q <= cfg_ob_addr;
        rg_wr_data_q <= cfg_ob_wdata;
      end
    end
  end

  wire rg_wr_status = rg_wr_q & (rg_wr_addr_q == OB_IRQ_STATUS);
  wire rg_wr_enable = rg_wr_q & (rg_wr_addr_q == OB_IRQ_ENABLE);
  wire rg_wr_count = rg_wr_q & (rg_wr_addr_q == OB_IRQ_COUNT);
  wire rg_wr_time = rg_wr_q & (rg_wr_addr_q == OB_IRQ_TIME);
  wire rg_clear = rg_wr_q & (rg_wr_addr_q == OB_COUNTER_CLEAR) & rg_wr_data_q[0];

  // event counters
  integer counter;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (counter = 0; counter < HVF_EVT_W; counter = counter + 1) begin
        rg_count_q[counter] <= {CNT_W{1'b0}};
      end
    end else begin
      for (counter = 0; counter < HVF_EVT_W; counter = counter + 1) begin
        if (rg_clear) begin
          rg_count_q[counter] <= {CNT_W{1'b0}};
        end else begin
          rg_count_q[counter] <= rg_count_q[counter] + {{(CNT_W - 1) {1'b0}}, rg_evt_q[counter]} +
              {{(CNT_W - 1) {1'b0}}, rg_rec_evt_q[counter]};
        end
      end
    end
  end

  // record coalescing
  wire [HVF_IRQ_W-1:0] rg_w1c = rg_wr_status ? rg_wr_data_q[HVF_IRQ_W-1:0] : {HVF_IRQ_W{1'b0}};
  wire rg_restart = rg_w1c[HVF_IRQ_RECORDS];
  wire [RECS_W-1:0] rg_recs_base = rg_restart ? {RECS_W{1'b0}} : rg_recs_q;
  wire [RECS_W-1:0] rg_recs_next = (rg_retire_q && (rg_recs_base != {RECS_W{1'b1}})) ?
      rg_recs_base + RECS_ONE : rg_recs_base;
  wire [RECS_W-1:0] rg_threshold = (rg_irq_count_q == {RECS_W{1'b0}}) ? RECS_ONE : rg_irq_count_q;
  wire rg_running_next = rg_restart ? rg_retire_q : (rg_running_q | rg_retire_q);

  // the timer reads n once n cycles have passed since the first retirement
  wire [TIMER_W-1:0] rg_timer_next = (!rg_running_q || rg_restart) ? TIMER_ONE :
      ((rg_timer_q == {TIMER_W{1'b1}}) ? rg_timer_q : rg_timer_q + TIMER_ONE);

  wire rg_cause_count = (rg_recs_next >= rg_threshold);
  wire rg_cause_time = ~rg_restart & rg_running_q & (rg_irq_time_q != {TIMER_W{1'b0}}) &
      (rg_timer_q >= rg_irq_time_q);
  wire rg_cause_error = rg_evt_q[HVF_EVT_WR_ERROR] | rg_evt_q[HVF_EVT_RD_ERROR] |
      rg_evt_q[HVF_EVT_APB_REFUSED] | rg_evt_q[HVF_EVT_SWITCH_REFUSED];

  reg [HVF_IRQ_W-1:0] rg_cause;
  always @(*) begin
    rg_cause = {HVF_IRQ_W{1'b0}};
    rg_cause[HVF_IRQ_RECORDS] = rg_cause_count | rg_cause_time;
    rg_cause[HVF_IRQ_ERROR] = rg_cause_error;
    rg_cause[HVF_IRQ_SWITCH_DONE] = rg_evt_q[HVF_EVT_SWITCH_DONE];
  end

  // a cause in the cycle of its clear keeps the bit set
  wire [HVF_IRQ_W-1:0] rg_status_next = (rg_status_q & ~rg_w1c) | rg_cause;
  wire [HVF_IRQ_W-1:0] rg_enable_next = rg_wr_enable ? rg_wr_data_q[HVF_IRQ_W-1:0] : rg_enable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_status_q    <= {HVF_IRQ_W{1'b0}};
      rg_enable_q    <= {HVF_IRQ_W{1'b0}};
      rg_irq_count_q <= IRQ_COUNT_RESET;
      rg_irq_time_q  <= {TIMER_W{1'b0}};
      rg_recs_q      <= {RECS_W{1'b0}};
      rg_running_q   <= 1'b0;
      rg_timer_q     <= {TIMER_W{1'b0}};
      rg_irq_q       <= 1'b0;
    end else begin
      rg_status_q  <= rg_status_next;
      rg_enable_q  <= rg_enable_next;
      rg_recs_q    <= rg_recs_next;
      rg_running_q <= rg_running_next;
      rg_timer_q   <= rg_running_next ? rg_timer_next : {TIMER_W{1'b0}};
      rg_irq_q     <= |(rg_status_next & rg_enable_next);
      if (rg_wr_count) begin
        rg_irq_count_q <= rg_wr_data_q[RECS_W-1:0];
      end
      if (rg_wr_time) begin
        rg_irq_time_q <= rg_wr_data_q[TIMER_W-1:0];
      end
    end
  end

  // read data the cycle after the request
  wire [COUNTER_SEL_W-1:0] rg_rd_counter = cfg_ob_addr[COUNTER_SEL_W-1:0];
  wire rg_rd_counters = (cfg_ob_addr[OB_AW-1:COUNTER_SEL_W] == OB_COUNTER0[OB_AW-1:COUNTER_SEL_W]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_rdata_q <= {HVF_APB_DW{1'b0}};
    end else if (cfg_ob_rd) begin
      rg_rdata_q <= {HVF_APB_DW{1'b0}};
      if (rg_rd_counters) begin
        rg_rdata_q <= rg_count_q[rg_rd_counter];
      end else begin
        case (cfg_ob_addr)
          OB_IRQ_STATUS: rg_rdata_q[HVF_IRQ_W-1:0] <= rg_status_q;
          OB_IRQ_ENABLE: rg_rdata_q[HVF_IRQ_W-1:0] <= rg_enable_q;
          OB_IRQ_COUNT: rg_rdata_q[RECS_W-1:0] <= rg_irq_count_q;
          OB_IRQ_TIME: rg_rdata_q <= rg_irq_time_q;
          default: ;
        endcase
      end
    end
  end

  assign out_ob_rdata = rg_rdata_q;
  assign irq = rg_irq_q;

endmodule
