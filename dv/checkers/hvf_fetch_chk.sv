module hvf_fetch_chk #(
    parameter int SPAN_W      = 1,
    parameter int WIN_W       = 11,
    parameter int AXI_AW      = 40,
    parameter int IDW         = 2,
    parameter int IDS         = 4,
    parameter int OUTSTANDING = 32,
    parameter int FLAGS_W     = 8,
    parameter int REASON_W    = 4,
    parameter int POOLCNT_W   = 7,
    parameter int POOL_WORDS  = 64,
    parameter int SLOTS       = 2,
    parameter int GENERATION  = 7
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 dly_span_valid,
    input logic                 dly_span_ready,
    input logic [   SPAN_W-1:0] dly_span_payload,
    input logic                 dly_span_slot,
    input logic                 dly_span_sb_last,
    input logic [    WIN_W-1:0] dly_span_tail,
    input logic [      IDW-1:0] m_axi_arid,
    input logic [   AXI_AW-1:0] m_axi_araddr,
    input logic [          7:0] m_axi_arlen,
    input logic [          2:0] m_axi_arsize,
    input logic [          1:0] m_axi_arburst,
    input logic                 m_axi_arvalid,
    input logic                 m_axi_arready,
    input logic [      IDW-1:0] m_axi_rid,
    input logic                 m_axi_rlast,
    input logic                 m_axi_rvalid,
    input logic                 m_axi_rready,
    input logic                 msk_credit_valid,
    input logic [POOLCNT_W-1:0] msk_credit_words,
    input logic [    SLOTS-1:0] dly_slot_stale,
    input logic                 fch_al_valid,
    input logic [          1:0] fch_al_kind,
    input logic                 fch_al_slot,
    input logic [      IDW-1:0] fch_al_id,
    input logic                 fch_bt_valid,
    input logic                 fch_bt_slot,
    input logic                 fch_bt_first,
    input logic                 fch_bt_last,
    input logic                 fch_bt_sb_end,
    input logic                 fch_bt_token,
    input logic [  FLAGS_W-1:0] fch_bt_flags,
    input logic [ REASON_W-1:0] fch_bt_drop,
    input logic                 fch_bt_job_end,
    input logic [    WIN_W-1:0] fch_bt_tail
);

  localparam int BURST_BEATS = 8;

  wire span_fire = dly_span_valid && dly_span_ready;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;

  // handshakes
  hvf_hs_chk #(
      .WIDTH(SPAN_W)
  ) u_span_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(dly_span_valid),
      .ready(dly_span_ready),
      .data (dly_span_payload)
  );

  hvf_hs_chk #(
      .WIDTH(IDW + AXI_AW + 8)
  ) u_ar_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_arvalid),
      .ready(m_axi_arready),
      .data ({m_axi_arid, m_axi_araddr, m_axi_arlen})
  );

  // read bursts
  a_ar_form :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01)
  else $error("%m: AR size %0d burst %0d", m_axi_arsize, m_axi_arburst);

  a_ar_block :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      m_axi_araddr[4:0] == 5'd0 && int'(m_axi_araddr[7:5]) + int'(m_axi_arlen) < BURST_BEATS)
  else $error("%m: AR %h length %0d leaves its 256-byte block", m_axi_araddr, m_axi_arlen + 1);

  logic [IDW-1:0] next_id;
  int outstanding;
  int beats_left[IDS][$];
  int beat_count[IDS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_id <= '0;
      outstanding <= 0;
      for (int i = 0; i < IDS; i++) begin
        beats_left[i].delete();
        beat_count[i] <= 0;
      end
    end else begin
      if (ar_fire) begin
        next_id <= m_axi_arid + 1'b1;
        beats_left[m_axi_arid].push_back(int'(m_axi_arlen) + 1);
      end
      outstanding <= outstanding + int'(ar_fire) - int'(r_fire && m_axi_rlast);
      if (r_fire && beats_left[m_axi_rid].size() > 0) begin
        if (m_axi_rlast) begin
          void'(beats_left[m_axi_rid].pop_front());
          beat_count[m_axi_rid] <= 0;
        end else begin
          beat_count[m_axi_rid] <= beat_count[m_axi_rid] + 1;
        end
      end
    end
  end

  a_ar_id_turn :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> m_axi_arid == next_id)
  else $error("%m: ARID %0d, %0d was next", m_axi_arid, next_id);

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= OUTSTANDING)
  else $error("%m: %0d read bursts outstanding", outstanding);

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> beats_left[m_axi_rid].size() > 0)
  else $error("%m: read data on id %0d with no burst outstanding", m_axi_rid);

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire && beats_left[m_axi_rid].size() > 0 |->
      m_axi_rlast == (beat_count[m_axi_rid] + 1 == beats_left[m_axi_rid][0]))
  else $error("%m: rlast %b on beat %0d of id %0d", m_axi_rlast, beat_count[m_axi_rid], m_axi_rid);

  a_rready :
  assert property (@(posedge clk) rst_n |-> m_axi_rready)
  else $error("%m: rready low outside reset");

  // beats
  a_bt_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(fch_bt_valid))
  else $error("%m: beat valid unknown");

  a_bt_known :
  assert property (@(posedge clk) disable iff (!rst_n) fch_bt_valid |-> !$isunknown(
      {
        fch_bt_first,
        fch_bt_last,
        fch_bt_sb_end,
        fch_bt_token,
        fch_bt_flags,
        fch_bt_drop,
        fch_bt_job_end,
        fch_bt_tail
      }
  ))
  else $error("%m: beat control unknown");

  a_bt_token :
  assert property (@(posedge clk) disable iff (!rst_n) fch_bt_valid && fch_bt_token |->
      fch_bt_first && fch_bt_last && fch_bt_sb_end)
  else $error("%m: token without first, last and sb_end");

  a_bt_job_end :
  assert property (@(posedge clk) disable iff (!rst_n) fch_bt_valid && fch_bt_job_end |-> fch_bt_sb_end)
  else $error("%m: job end inside a subband");

  a_bt_sb_end :
  assert property (@(posedge clk) disable iff (!rst_n) fch_bt_valid && fch_bt_sb_end |-> fch_bt_last)
  else $error("%m: subband ends off its last row");

  logic job_dropped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_dropped <= 1'b0;
    end else if (fch_bt_valid) begin
      job_dropped <= fch_bt_job_end ? 1'b0 : (job_dropped || fch_bt_drop != '0);
    end
  end

  a_bt_drop_kept :
  assert property (@(posedge clk) disable iff (!rst_n) fch_bt_valid && job_dropped |-> fch_bt_drop != '0)
  else $error("%m: drop mark lost within a job");

  // A burst whose last beat arrives while its slot is marked stale drops the job, since the
  // mark stays up until the slot takes its next job. Bursts are tied to slots at allocation,
  // in order per read id.
  logic slot_q[IDS][$];
  logic [SLOTS-1:0] must_drop;
  logic r_slot;

  assign r_slot = slot_q[m_axi_rid].size() > 0 ? slot_q[m_axi_rid][0] : 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < IDS; i++) slot_q[i].delete();
      must_drop <= '0;
    end else begin
      if (fch_al_valid && fch_al_kind == 2'd0) slot_q[fch_al_id].push_back(fch_al_slot);
      if (r_fire && m_axi_rlast && slot_q[m_axi_rid].size() > 0) begin
        void'(slot_q[m_axi_rid].pop_front());
        if (dly_slot_stale[r_slot]) must_drop[r_slot] <= 1'b1;
      end
      if (fch_bt_valid && fch_bt_job_end) must_drop[fch_bt_slot] <= 1'b0;
    end
  end

  a_stale_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) fch_bt_valid && fch_bt_job_end &&
      must_drop[fch_bt_slot] |-> fch_bt_drop == REASON_W'(GENERATION))
  else
    $error("%m: job of slot %0d ends without GENERATION after a burst returned stale", fch_bt_slot);

  c_stale_return :
  cover property (@(posedge clk) disable iff (!rst_n) r_fire && m_axi_rlast && dly_slot_stale[r_slot]);

  // Subbands leave in the order their spans were accepted, so every beat of a subband, its
  // token included, carries the tail of the oldest span not yet ended.
  logic [WIN_W-1:0] span_tails[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_tails.delete();
    end else begin
      if (span_fire) span_tails.push_back(dly_span_tail);
      if (fch_bt_valid && fch_bt_sb_end && span_tails.size() > 0) void'(span_tails.pop_front());
    end
  end

  a_bt_tail :
  assert property (@(posedge clk) disable iff (!rst_n) fch_bt_valid |->
      span_tails.size() > 0 && fch_bt_tail == span_tails[0])
  else
    $error(
        "%m: beat tail %0d, its span had %0d",
        fch_bt_tail,
        span_tails.size() > 0 ? span_tails[0] : '0
    );

  // The job and tail tables of a slot are read until its job's last beat leaves, so the slot's
  // next job must not send a span before then.
  logic [SLOTS-1:0] slot_closed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_closed <= '0;
    end else begin
      if (fch_bt_valid && fch_bt_job_end) slot_closed[fch_bt_slot] <= 1'b0;
      if (span_fire && dly_span_sb_last) slot_closed[dly_span_slot] <= 1'b1;
    end
  end

  a_slot_reuse :
  assert property (@(posedge clk) disable iff (!rst_n) span_fire |-> !slot_closed[dly_span_slot])
  else $error("%m: span of slot %0d before the slot's last job ended", dly_span_slot);

  c_tail_token :
  cover property (@(posedge clk) disable iff (!rst_n)
      fch_bt_valid && fch_bt_token && fch_bt_tail != '0);

  // credits returned never exceed the pool
  a_credit_words :
  assert property (@(posedge clk) disable iff (!rst_n) msk_credit_valid |->
      msk_credit_words != '0 && int'(msk_credit_words) <= POOL_WORDS)
  else $error("%m: credit return of %0d words", msk_credit_words);

  c_interleave :
  cover property (@(posedge clk) disable iff (!rst_n) r_fire && !m_axi_rlast ##1 r_fire &&
      m_axi_rid != $past(
      m_axi_rid
  ));

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding == OUTSTANDING);

endmodule
