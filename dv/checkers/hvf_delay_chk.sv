module hvf_delay_chk #(
    parameter int JOB_W      = 8,
    parameter int SPAN_W     = 8,
    parameter int BEAM_LSB   = 0,
    parameter int BEAM_W     = 5,
    parameter int GEN_LSB    = 0,
    parameter int GEN_W      = 8,
    parameter int LANES      = 32,
    parameter int ENTRY_W    = 24,
    parameter int FRAC_LSB   = 0,
    parameter int FRAC_W     = 8,
    parameter int ROWOFF_W   = 18,
    parameter int DMODE_LSB  = 0,
    parameter int ON_LSB     = 0,
    parameter int PRE_LSB    = 0,
    parameter int POST_LSB   = 0,
    parameter int GUARD_LSB  = 0,
    parameter int WIN_W      = 11,
    parameter int GUARD_W    = 10,
    parameter int TAIL_LSB   = 0,
    parameter int BANK_LSB   = 0,
    parameter int SB_MAX     = 16,
    parameter int SB_W       = 4,
    parameter int SCALE_W    = 17,
    parameter int SCALE_FRAC = 16
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        cnd_job_valid,
    input logic                        cnd_job_ready,
    input logic [           JOB_W-1:0] cnd_job,
    input logic                        cnd_job_stale,
    input logic                        ing_bc_valid,
    input logic [          BEAM_W-1:0] ing_bc_beam,
    input logic [           GEN_W-1:0] ing_bc_gen,
    input logic                        cfg_gen_bump,
    input logic [         2*JOB_W-1:0] dly_slot_job,
    input logic [                 1:0] dly_slot_stale,
    input logic                        dly_span_valid,
    input logic                        dly_span_ready,
    input logic [          SPAN_W-1:0] span_payload,
    input logic                        dly_span_slot,
    input logic                        dly_span_sb_last,
    input logic                        int_slot_free,
    input logic                        int_slot_free_id,
    input logic                        int_dly_rd_en,
    input logic                        int_dly_rd_slot,
    input logic                        dly_const_rd_en,
    input logic [                 1:0] slot_busy,
    input logic                        slot_next,
    input logic                        eng_busy,
    input logic                        eng_slot,
    input logic                        iss_active,
    input logic                        ram_wen,
    input logic [   LANES*ENTRY_W-1:0] ram_wdata,
    input logic                        eng_linear,
    input logic [         ENTRY_W-1:0] eng_limit,
    input logic [        ROWOFF_W-1:0] dly_span_first,
    input logic [        ROWOFF_W-1:0] dly_span_last,
    input logic [           JOB_W-1:0] dly_span_job,
    input logic [            SB_W-1:0] dly_span_sb,
    input logic [           WIN_W-1:0] dly_span_tail,
    input logic [2*SB_MAX*SCALE_W-1:0] cfg_bank_scale
);

  hvf_hs_chk #(
      .WIDTH(JOB_W)
  ) u_job_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cnd_job_valid),
      .ready(cnd_job_ready),
      .data (cnd_job)
  );

  hvf_hs_chk #(
      .WIDTH(SPAN_W)
  ) u_span_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(dly_span_valid),
      .ready(dly_span_ready),
      .data (span_payload)
  );

  a_take_into_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnd_job_valid && cnd_job_ready |-> !slot_busy[slot_next] && !eng_busy)
  else $error("%m: job taken into a busy slot or while expanding");

  a_free_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_n) int_slot_free |-> slot_busy[int_slot_free_id])
  else $error("%m: slot %0d freed while not in use", int_slot_free_id);

  a_read_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_n) int_dly_rd_en |-> slot_busy[int_dly_rd_slot])
  else $error("%m: delay read of slot %0d, which holds no job", int_dly_rd_slot);

  a_write_own_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ram_wen |-> eng_busy && slot_busy[eng_slot])
  else $error("%m: delay word written outside a job or into a free slot");

  a_reads_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) dly_const_rd_en |-> iss_active && eng_busy)
  else $error("%m: constant read outside a job");

  a_span_of_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_n) dly_span_valid |-> slot_busy[dly_span_slot])
  else $error("%m: span of slot %0d, which holds no job", dly_span_slot);

  // stale marks: a broadcast of another generation of the job's beam, or a bump, from its
  // offer on
  logic [1:0] slot_moved;
  logic offer_moved;
  logic offered_moved;
  wire take = cnd_job_valid && cnd_job_ready;

  always_comb begin
    offer_moved = cnd_job_valid && (cfg_gen_bump || ing_bc_valid &&
        ing_bc_beam == cnd_job[BEAM_LSB+:BEAM_W] && ing_bc_gen != cnd_job[GEN_LSB+:GEN_W]);
    for (int s = 0; s < 2; s++) begin
      slot_moved[s] = cfg_gen_bump || ing_bc_valid &&
          ing_bc_beam == dly_slot_job[s*JOB_W+BEAM_LSB+:BEAM_W] &&
          ing_bc_gen != dly_slot_job[s*JOB_W+GEN_LSB+:GEN_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) offered_moved <= 1'b0;
    else if (take) offered_moved <= 1'b0;
    else if (offer_moved) offered_moved <= 1'b1;
  end

  for (genvar s = 0; s < 2; s++) begin : g_stale
    wire taken_here = take && slot_next == s;
    wire marked_at_take = taken_here && (cnd_job_stale || offered_moved || offer_moved);
    wire cause = marked_at_take || (slot_busy[s] && !taken_here && slot_moved[s]);

    a_stale_on_change :
    assert property (@(posedge clk) disable iff (!rst_n) slot_busy[s] && slot_moved[s] |=> dly_slot_stale[s])
    else $error("%m: slot %0d not marked stale after its beam changed generation", s);

    // the expected mark is registered here rather than checked with |=>, because that form
    // fired under the Verilator build on runs where the simulator and the testbench's own
    // model agree with the unit
    logic take_mark;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) take_mark <= 1'b0;
      else take_mark <= marked_at_take;
    end

    a_stale_at_take :
    assert property (@(posedge clk) disable iff (!rst_n) take_mark |-> dly_slot_stale[s])
    else $error("%m: job taken into slot %0d after a generation change without its mark", s);

    a_stale_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        dly_slot_stale[s] && !taken_here |=> dly_slot_stale[s])
    else $error("%m: stale mark of slot %0d cleared while it holds its job", s);

    a_stale_cause :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!dly_slot_stale[s] || taken_here) && !cause |=> !dly_slot_stale[s])
    else $error("%m: slot %0d marked stale without a generation change", s);

    c_stale_by_broadcast :
    cover property (@(posedge clk) disable iff (!rst_n)
        slot_busy[s] && !dly_slot_stale[s] && slot_moved[s]);

    c_stale_while_offered :
    cover property (@(posedge clk) disable iff (!rst_n) taken_here && offered_moved);
  end

  // delay entries: none beyond the job's clip limit, and whole rows in nearest mode
  logic word_over_limit;
  logic word_has_fraction;

  always_comb begin
    word_over_limit   = 1'b0;
    word_has_fraction = 1'b0;
    for (int i = 0; i < LANES; i++) begin
      word_over_limit |= ram_wdata[i*ENTRY_W+:ENTRY_W] > eng_limit;
      word_has_fraction |= ram_wdata[i*ENTRY_W+FRAC_LSB+:FRAC_W] != '0;
    end
  end

  a_entry_clipped :
  assert property (@(posedge clk) disable iff (!rst_n) ram_wen |-> !word_over_limit)
  else $error("%m: delay entry beyond the job's clip limit");

  a_nearest_whole_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_wen && !eng_linear |-> !word_has_fraction)
  else $error("%m: fractional delay written for a nearest-mode job");

  // a span carries its subband's tail, and covers at least the job's window with the extra row
  // of linear mode and that tail
  logic [ROWOFF_W-1:0] span_rows;
  logic [ROWOFF_W-1:0] window_rows;
  logic [WIN_W-1:0] expected_tail;
  int scale_index;
  longint unsigned tail_product;

  always_comb begin
    scale_index = int'(dly_span_job[BANK_LSB]) * SB_MAX + int'(dly_span_sb);
    tail_product = longint'(dly_span_job[TAIL_LSB+:WIN_W]) *
        longint'(cfg_bank_scale[scale_index*SCALE_W+:SCALE_W]);
    expected_tail = WIN_W'((tail_product + (64'd1 << SCALE_FRAC) - 1) >> SCALE_FRAC);
    span_rows = dly_span_last - dly_span_first;
    window_rows = ROWOFF_W'(dly_span_job[PRE_LSB+:WIN_W]) + ROWOFF_W'(dly_span_job[ON_LSB+:WIN_W]) +
        ROWOFF_W'(dly_span_job[POST_LSB+:WIN_W]) + 2 * ROWOFF_W'(dly_span_job[GUARD_LSB+:GUARD_W]) +
        ROWOFF_W'(dly_span_job[DMODE_LSB]) + ROWOFF_W'(dly_span_tail) - ROWOFF_W'(1);
  end

  a_span_tail :
  assert property (@(posedge clk) disable iff (!rst_n) dly_span_valid |-> dly_span_tail == expected_tail)
  else
    $error(
        "%m: subband %0d tail %0d, its TAIL and SCALE give %0d",
        dly_span_sb,
        dly_span_tail,
        expected_tail
    );

  a_span_covers_window :
  assert property (@(posedge clk) disable iff (!rst_n) dly_span_valid |-> span_rows >= window_rows)
  else
    $error("%m: span of %0d rows shorter than the window of %0d", span_rows + 1, window_rows + 1);

  c_tail_span :
  cover property (@(posedge clk) disable iff (!rst_n)
      dly_span_valid && dly_span_ready && dly_span_tail != '0);

  c_linear_span :
  cover property (@(posedge clk) disable iff (!rst_n)
      dly_span_valid && dly_span_ready && dly_span_job[DMODE_LSB]);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {slot_busy, slot_next, eng_busy, iss_active, ram_wen, dly_const_rd_en}
  ))
  else $error("%m: control state unknown");

  c_both_slots_busy :
  cover property (@(posedge clk) disable iff (!rst_n) slot_busy == 2'b11);

  c_span_stall :
  cover property (@(posedge clk) disable iff (!rst_n) dly_span_valid && !dly_span_ready);

  c_last_span :
  cover property (@(posedge clk) disable iff (!rst_n) dly_span_valid && dly_span_ready && dly_span_sb_last);

endmodule
