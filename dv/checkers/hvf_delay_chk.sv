module hvf_delay_chk #(
    parameter int JOB_W  = 8,
    parameter int SPAN_W = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              cnd_job_valid,
    input logic              cnd_job_ready,
    input logic [ JOB_W-1:0] cnd_job,
    input logic              dly_span_valid,
    input logic              dly_span_ready,
    input logic [SPAN_W-1:0] span_payload,
    input logic              dly_span_slot,
    input logic              dly_span_sb_last,
    input logic              int_slot_free,
    input logic              int_slot_free_id,
    input logic              int_dly_rd_en,
    input logic              int_dly_rd_slot,
    input logic              dly_const_rd_en,
    input logic [       1:0] slot_busy,
    input logic              slot_next,
    input logic              eng_busy,
    input logic              eng_slot,
    input logic              iss_active,
    input logic              ram_wen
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
