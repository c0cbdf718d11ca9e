module hvf_top_chk #(
    parameter int ADDR_WIDTH = 40
) (
    input logic clk,
    input logic rst_n,

    input logic s_axis_spec_tready,
    input logic s_axis_cand_tvalid,
    input logic s_axis_cand_tready,

    input logic [           1:0] m_axi_awid,
    input logic [ADDR_WIDTH-1:0] m_axi_awaddr,
    input logic [           7:0] m_axi_awlen,
    input logic [           2:0] m_axi_awsize,
    input logic [           1:0] m_axi_awburst,
    input logic                  m_axi_awlock,
    input logic [           3:0] m_axi_awcache,
    input logic [           2:0] m_axi_awprot,
    input logic [           3:0] m_axi_awqos,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [         255:0] m_axi_wdata,
    input logic [          31:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic [           1:0] m_axi_arid,
    input logic [ADDR_WIDTH-1:0] m_axi_araddr,
    input logic [           7:0] m_axi_arlen,
    input logic [           2:0] m_axi_arsize,
    input logic [           1:0] m_axi_arburst,
    input logic                  m_axi_arlock,
    input logic [           3:0] m_axi_arcache,
    input logic [           2:0] m_axi_arprot,
    input logic [           3:0] m_axi_arqos,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic                  m_axi_rlast,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,

    input logic        m_axis_rec_tvalid,
    input logic        m_axis_rec_tready,
    input logic [63:0] m_axis_rec_tdata,
    input logic        m_axis_rec_tlast,

    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,
    input logic irq
);

  // record lengths from the shared widths, because a netlist top carries no localparams
  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  /* verilator lint_on UNUSEDPARAM */
  localparam int RES_WORDS = HVF_RES_WORDS;
  localparam int VEC_SB_WORDS = HVF_VEC_SB_WORDS;
  localparam int READS_MAX = 32;
  localparam int WRITES_MAX = 64;
  localparam int APB_LIMIT = 4;
  localparam logic [2:0] SIZE_32B = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_VALUE = 4'b0011;
  localparam logic [3:0] TYPE_RESULT = 4'd1;
  localparam logic [3:0] TYPE_DROP = 4'd2;
  localparam logic [3:0] TYPE_VECTOR = 4'd3;

  // the block's own view of reset: released on the second edge after rst_n rises
  logic [1:0] sync;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync <= 2'b00;
    else sync <= {sync[0], 1'b1};
  end
  wire  in_reset = !sync[1];
  logic was_in_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) was_in_reset <= 1'b1;
    else was_in_reset <= in_reset;
  end

  // The first clock edge of a run is not checked. From a random start a reset net
  // made inside the block can begin low and sees no falling edge, so the simulator
  // clears the flops behind it only at that edge.
  bit run_started = 1'b0;
  always @(posedge clk) run_started <= 1'b1;

  // ports idle in reset
  a_idle_in_reset :
  assert property (@(posedge clk) in_reset && run_started |->
      !s_axis_spec_tready && !s_axis_cand_tready && !pready && !pslverr && !m_axi_awvalid
      && !m_axi_wvalid && !m_axi_arvalid && !m_axi_bready && !m_axi_rready && !m_axis_rec_tvalid
      && !irq)
  else $error("%m: a port is not idle in reset");

  // always ready outside reset
  a_spec_ready :
  assert property (@(posedge clk) !in_reset |-> s_axis_spec_tready)
  else $error("%m: s_axis_spec_tready low outside reset");

  a_resp_ready :
  assert property (@(posedge clk) !in_reset |-> m_axi_bready && m_axi_rready)
  else $error("%m: bready or rready low outside reset");

  // the candidate tready is registered, so it rises in the second cycle after reset
  a_first_cycle :
  assert property (@(posedge clk) !in_reset && was_in_reset |->
      !s_axis_cand_tready ##1 (in_reset || s_axis_cand_tready))
  else $error("%m: s_axis_cand_tready not low in the first cycle after reset and high in the second");

  // outputs known outside reset
  a_known :
  assert property (@(posedge clk) !in_reset |-> !$isunknown(
      {
        s_axis_spec_tready,
        s_axis_cand_tready,
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_arvalid,
        m_axis_rec_tvalid,
        pready,
        irq
      }
  ))
  else $error("%m: a control output is unknown");

  // AXI handshakes
  hvf_hs_chk #(
      .WIDTH(2 + ADDR_WIDTH + 8 + 3 + 2 + 1 + 4 + 3 + 4)
  ) u_aw_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(m_axi_awvalid),
      .ready(m_axi_awready),
      .data({
        m_axi_awid,
        m_axi_awaddr,
        m_axi_awlen,
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awlock,
        m_axi_awcache,
        m_axi_awprot,
        m_axi_awqos
      })
  );

  hvf_hs_chk #(
      .WIDTH(256 + 32 + 1)
  ) u_w_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_wvalid),
      .ready(m_axi_wready),
      .data ({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  );

  hvf_hs_chk #(
      .WIDTH(2 + ADDR_WIDTH + 8 + 3 + 2 + 1 + 4 + 3 + 4)
  ) u_ar_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(m_axi_arvalid),
      .ready(m_axi_arready),
      .data({
        m_axi_arid,
        m_axi_araddr,
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst,
        m_axi_arlock,
        m_axi_arcache,
        m_axi_arprot,
        m_axi_arqos
      })
  );

  hvf_hs_chk #(
      .WIDTH(64 + 1)
  ) u_rec_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axis_rec_tvalid),
      .ready(m_axis_rec_tready),
      .data ({m_axis_rec_tdata, m_axis_rec_tlast})
  );

  // burst attributes
  a_aw_fields :
  assert property (@(posedge clk) disable iff (in_reset) m_axi_awvalid |->
      m_axi_awid == 2'd0 && m_axi_awsize == SIZE_32B && m_axi_awburst == BURST_INCR
      && !m_axi_awlock && m_axi_awcache == CACHE_VALUE && m_axi_awprot == 3'd0
      && m_axi_awqos == 4'd0)
  else $error("%m: write burst attributes %0h", {m_axi_awid, m_axi_awsize, m_axi_awburst});

  a_ar_fields :
  assert property (@(posedge clk) disable iff (in_reset) m_axi_arvalid |->
      m_axi_arsize == SIZE_32B && m_axi_arburst == BURST_INCR && !m_axi_arlock
      && m_axi_arcache == CACHE_VALUE && m_axi_arprot == 3'd0 && m_axi_arqos == 4'd0)
  else $error("%m: read burst attributes");

  a_w_strobe :
  assert property (@(posedge clk) disable iff (in_reset) m_axi_wvalid |-> &m_axi_wstrb)
  else $error("%m: wstrb not all ones");

  a_aw_block :
  assert property (@(posedge clk) disable iff (in_reset) m_axi_awvalid |->
      m_axi_awaddr[4:0] == 5'd0 && m_axi_awlen[7:3] == 5'd0
      && {1'b0, m_axi_awaddr[7:5]} + {1'b0, m_axi_awlen[2:0]} < 4'd8)
  else $error("%m: write burst %0h len %0d leaves its 256-byte block", m_axi_awaddr, m_axi_awlen);

  a_ar_block :
  assert property (@(posedge clk) disable iff (in_reset) m_axi_arvalid |->
      m_axi_araddr[4:0] == 5'd0 && m_axi_arlen[7:3] == 5'd0
      && {1'b0, m_axi_araddr[7:5]} + {1'b0, m_axi_arlen[2:0]} < 4'd8)
  else $error("%m: read burst %0h len %0d leaves its 256-byte block", m_axi_araddr, m_axi_arlen);

  // outstanding bursts and read IDs
  int reads_open;
  int writes_open;
  logic [1:0] next_arid;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open  <= 0;
      writes_open <= 0;
      next_arid   <= 2'd0;
    end else begin
      reads_open <= reads_open + int'(m_axi_arvalid && m_axi_arready)
          - int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      writes_open <= writes_open + int'(m_axi_awvalid && m_axi_awready)
          - int'(m_axi_bvalid && m_axi_bready);
      if (m_axi_arvalid && m_axi_arready) next_arid <= m_axi_arid + 2'd1;
    end
  end

  a_reads_open :
  assert property (@(posedge clk) disable iff (in_reset) reads_open <= READS_MAX)
  else $error("%m: %0d read bursts outstanding", reads_open);

  a_writes_open :
  assert property (@(posedge clk) disable iff (in_reset) writes_open <= WRITES_MAX)
  else $error("%m: %0d write bursts outstanding", writes_open);

  a_arid_round_robin :
  assert property (@(posedge clk) disable iff (in_reset) m_axi_arvalid |-> m_axi_arid == next_arid)
  else $error("%m: read ID %0d, round robin gives %0d", m_axi_arid, next_arid);

  // wlast on the last beat of its burst; data may run ahead of its address
  int aw_beats[$];
  int w_beats_done[$];
  int w_count;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_beats.delete();
      w_beats_done.delete();
      w_count = 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) aw_beats.push_back(int'(m_axi_awlen) + 1);
      if (m_axi_wvalid && m_axi_wready) begin
        w_count++;
        if (m_axi_wlast) begin
          w_beats_done.push_back(w_count);
          w_count = 0;
        end
      end
      while (aw_beats.size() > 0 && w_beats_done.size() > 0) begin
        a_wlast :
        assert (aw_beats[0] == w_beats_done[0])
        else
          $error(
              "%m: write burst of %0d beats closed by wlast after %0d", aw_beats[0], w_beats_done[0]
          );
        void'(aw_beats.pop_front());
        void'(w_beats_done.pop_front());
      end
    end
  end

  // APB completes within four cycles of its setup phase, five when that
  // setup phase fell in reset
  int apb_wait;
  logic apb_setup_seen;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) apb_wait <= 0;
    else if (in_reset) apb_wait <= 0;
    else if (psel && penable && !pready) apb_wait <= apb_wait + 1;
    else apb_wait <= 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) apb_setup_seen <= 1'b0;
    else if (in_reset) apb_setup_seen <= 1'b0;
    else if (psel && !penable) apb_setup_seen <= 1'b1;
    else if (psel && penable && pready) apb_setup_seen <= 1'b0;
  end

  a_apb_time :
  assert property (@(posedge clk) disable iff (in_reset)
    apb_wait < (apb_setup_seen ? APB_LIMIT : APB_LIMIT + 1))
  else $error("%m: APB access waits more than %0d cycles", apb_setup_seen ? APB_LIMIT : APB_LIMIT + 1);

  // records: framing, and one result or drop per candidate taken
  int rec_words;
  logic [3:0] rec_type;
  int cands_taken;
  int records_done;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_words <= 0;
      rec_type <= '0;
      cands_taken <= 0;
      records_done <= 0;
    end else begin
      if (s_axis_cand_tvalid && s_axis_cand_tready) cands_taken <= cands_taken + 1;
      if (m_axis_rec_tvalid && m_axis_rec_tready) begin
        if (rec_words == 0) rec_type <= m_axis_rec_tdata[63:60];
        rec_words <= m_axis_rec_tlast ? 0 : rec_words + 1;
        if (m_axis_rec_tlast) begin
          if ((rec_words == 0 ? m_axis_rec_tdata[63:60] : rec_type) inside {TYPE_RESULT, TYPE_DROP})
            records_done <= records_done + 1;
        end
      end
    end
  end

  a_rec_type :
  assert property (@(posedge clk) disable iff (in_reset)
      m_axis_rec_tvalid && rec_words == 0 |->
      m_axis_rec_tdata[63:60] inside {TYPE_RESULT, TYPE_DROP, TYPE_VECTOR})
  else $error("%m: record starts with type %0d", m_axis_rec_tdata[63:60]);

  a_rec_length :
  assert property (@(posedge clk) disable iff (in_reset)
      m_axis_rec_tvalid && m_axis_rec_tlast && rec_words > 0 |->
      (rec_type == TYPE_RESULT && rec_words == RES_WORDS - 1)
      || (rec_type == TYPE_DROP && rec_words == 1)
      || (rec_type == TYPE_VECTOR && rec_words % VEC_SB_WORDS == 0))
  else $error("%m: record of type %0d ends after %0d words", rec_type, rec_words + 1);

  a_rec_not_single :
  assert property (@(posedge clk) disable iff (in_reset)
      m_axis_rec_tvalid && rec_words == 0 |-> !m_axis_rec_tlast)
  else $error("%m: one-word record");

  a_records_bounded :
  assert property (@(posedge clk) disable iff (in_reset) records_done <= cands_taken)
  else $error("%m: more records than candidates taken");

  // called by the testbench at the end of a run, with its own counts
  task automatic final_check(input int tb_cands, input int tb_records);
    a_one_record_each :
    assert (records_done == cands_taken)
    else $error("%m: %0d candidates taken since reset, %0d records", cands_taken, records_done);
    a_counts_agree :
    assert (tb_cands == cands_taken && tb_records == records_done)
    else
      $error(
          "%m: testbench counted %0d candidates and %0d records, checker %0d and %0d",
          tb_cands,
          tb_records,
          cands_taken,
          records_done
      );
  endtask

  c_reads_full :
  cover property (@(posedge clk) disable iff (in_reset) reads_open == READS_MAX);

  c_rec_stall :
  cover property (@(posedge clk) disable iff (in_reset) m_axis_rec_tvalid && !m_axis_rec_tready);

endmodule
