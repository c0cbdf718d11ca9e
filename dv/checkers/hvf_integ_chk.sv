module hvf_integ_chk #(
    parameter int SB_W      = 4,
    parameter int SBGRP_W   = 5,
    parameter int SBGRP_MAX = 32,
    parameter int WORD_W    = 2784,
    parameter int LANES     = 32,
    parameter int LANE_W    = 124,
    parameter int STATE_W   = 109,
    parameter int ONS_W     = 26,
    parameter int MOM_W     = 37,
    parameter int MOM_LSB   = 72,
    parameter int H_W       = 15,
    parameter int DFRAC_W   = 8,
    parameter int SAMPLE_W  = 8,
    parameter int DENTRY_W  = 24,
    parameter int FRAC_LSB  = 0,
    parameter int WIN_W     = 11,
    parameter int WIN_MAX   = 1024,
    parameter int JOB_W     = 256,
    parameter int ON_LSB    = 0,
    parameter int DMODE_LSB = 0
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      fch_bt_valid,
    input logic                      fch_bt_slot,
    input logic [       SBGRP_W-1:0] fch_bt_group,
    input logic                      fch_bt_first,
    input logic                      fch_bt_last,
    input logic                      fch_bt_sb_end,
    input logic                      fch_bt_token,
    input logic                      fch_bt_job_end,
    input logic [         WIN_W-1:0] fch_bt_tail,
    input logic                      int_dly_rd_en,
    input logic                      int_dly_rd_slot,
    input logic [       2*JOB_W-1:0] dly_slot_job,
    input logic [LANES*DENTRY_W-1:0] dly_rd_data,
    input logic                      int_slot_free,
    input logic                      int_fw_valid,
    input logic [        WORD_W-1:0] int_fw_data,
    input logic [       SBGRP_W-1:0] int_fw_group,
    input logic                      int_fw_sb_end,
    input logic                      int_fw_token,
    input logic                      int_fw_job_end,
    input logic [         JOB_W-1:0] int_fw_job,
    input logic [         WIN_W-1:0] int_fw_tail,
    input logic                      ram_wen,
    input logic                      ram_ren,
    input logic [       SBGRP_W-1:0] ram_raddr,
    input logic [       SBGRP_W-1:0] ram_waddr,
    input logic                      fwd1,
    input logic                      fwd2
);

  // beat protocol
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(fch_bt_valid))
  else $error("%m: fch_bt_valid is unknown");

  a_beat_ctl_known :
  assert property (@(posedge clk) disable iff (!rst_n) fch_bt_valid |-> !$isunknown(
      {
        fch_bt_slot,
        fch_bt_group,
        fch_bt_first,
        fch_bt_last,
        fch_bt_sb_end,
        fch_bt_token,
        fch_bt_job_end,
        fch_bt_tail
      }
  ))
  else $error("%m: beat control unknown");

  a_token_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      fch_bt_valid && fch_bt_token |-> fch_bt_first && fch_bt_last && fch_bt_sb_end)
  else $error("%m: token beat without first, last and sb_end");

  a_sb_end_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      fch_bt_valid && fch_bt_sb_end |-> fch_bt_last)
  else $error("%m: sb_end on a beat that is not in the last row");

  a_job_end_sb_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      fch_bt_valid && fch_bt_job_end |-> fch_bt_sb_end)
  else $error("%m: job_end on a beat that does not end its subband");

  // a word is initialized by its first row before any other row touches it
  logic [SBGRP_MAX-1:0] open_q;
  logic [  SBGRP_W-1:0] next_group_q;
  logic                 in_sb_q;
  logic                 slot_q;
  logic [    WIN_W-1:0] tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q       <= '0;
      next_group_q <= '0;
      in_sb_q      <= 1'b0;
      slot_q       <= 1'b0;
      tail_q       <= '0;
    end else if (fch_bt_valid && !fch_bt_token) begin
      if (fch_bt_first) open_q[fch_bt_group] <= 1'b1;
      if (fch_bt_last) open_q[fch_bt_group] <= 1'b0;
      next_group_q <= fch_bt_group + 1'b1;
      in_sb_q      <= !fch_bt_sb_end;
      slot_q       <= fch_bt_slot;
      tail_q       <= fch_bt_tail;
    end
  end

  a_row_touches_open_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      fch_bt_valid && !fch_bt_token && !fch_bt_first |-> open_q[fch_bt_group])
  else $error("%m: group %0d continued before its first row", fch_bt_group);

  a_group_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fch_bt_valid && !fch_bt_token && in_sb_q && fch_bt_group != 0 |->
      fch_bt_group == next_group_q)
  else $error("%m: group %0d out of order", fch_bt_group);

  a_no_token_inside_subband :
  assert property (@(posedge clk) disable iff (!rst_n) fch_bt_valid && fch_bt_token |-> !in_sb_q)
  else $error("%m: token inside an open subband");

  a_one_slot_per_subband :
  assert property (@(posedge clk) disable iff (!rst_n)
      fch_bt_valid && in_sb_q |-> fch_bt_slot == slot_q)
  else $error("%m: slot changed inside a subband");

  a_one_tail_per_subband :
  assert property (@(posedge clk) disable iff (!rst_n)
      fch_bt_valid && in_sb_q |-> fch_bt_tail == tail_q)
  else $error("%m: tail changed from %0d to %0d inside a subband", tail_q, fch_bt_tail);

  // delay and state ram use
  a_delay_read_per_data_beat :
  assert property (@(posedge clk) disable iff (!rst_n) int_dly_rd_en == $past(
      rst_n && fch_bt_valid && !fch_bt_token
  ))
  else $error("%m: delay read does not follow the data beats");

  // the ram returns the old word on a read of the word being written
  a_collision_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_ren && ram_wen && ram_raddr == ram_waddr |=> fwd1 || fwd2)
  else $error("%m: read of word %0d during its write was not forwarded", $past(ram_raddr));

  a_ram_read_known_address :
  assert property (@(posedge clk) disable iff (!rst_n) ram_ren |-> !$isunknown(ram_raddr))
  else $error("%m: state read address unknown");

  // final words
  a_fw_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({int_fw_valid, int_slot_free}))
  else $error("%m: word valid or slot free unknown");

  a_fw_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) int_fw_valid |-> !$isunknown(
      {int_fw_data, int_fw_tail}
  ))
  else $error("%m: final word data or tail unknown");

  // on-pulse width of the word's subband
  wire [WIN_W:0] fw_width = int_fw_job[ON_LSB+:WIN_W] + int_fw_tail;

  a_fw_width :
  assert property (@(posedge clk) disable iff (!rst_n) int_fw_valid && !int_fw_token |->
      fw_width >= 1 && int'(fw_width) <= WIN_MAX)
  else $error("%m: on-pulse width %0d outside 1 to %0d", fw_width, WIN_MAX);

  a_token_word_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      int_fw_valid && int_fw_token |-> int_fw_data == '0 && int_fw_group == '0 && int_fw_sb_end)
  else $error("%m: token word carries data or no sb_end");

  a_no_write_of_sent_word :
  assert property (@(posedge clk) disable iff (!rst_n) int_fw_valid |-> !ram_wen)
  else $error("%m: a final word was also written back");

  a_free_with_job_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      int_slot_free |-> int_fw_valid && int_fw_job_end)
  else $error("%m: slot freed without the job-end word");

  a_job_end_frees :
  assert property (@(posedge clk) disable iff (!rst_n)
      int_fw_valid && int_fw_job_end |-> int_slot_free)
  else $error("%m: job-end word left without freeing its slot");

  // delay modes: a nearest-mode job reads whole-row delays and sends no edge term
  logic rd_valid_q;
  logic rd_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
      rd_slot_q  <= 1'b0;
    end else begin
      rd_valid_q <= int_dly_rd_en;
      rd_slot_q  <= int_dly_rd_slot;
    end
  end

  function automatic bit fractions_zero(input logic [LANES*DENTRY_W-1:0] entries);
    for (int lane = 0; lane < LANES; lane++) begin
      if (entries[lane*DENTRY_W+FRAC_LSB+:DFRAC_W] != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit edge_terms_zero(input logic [WORD_W-1:0] data);
    for (int lane = 0; lane < LANES; lane++) begin
      if (data[lane*LANE_W+STATE_W+:H_W] != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // h = f (256 - f) peaks at f = 128
  function automatic bit edge_terms_in_range(input logic [WORD_W-1:0] data);
    for (int lane = 0; lane < LANES; lane++) begin
      if (data[lane*LANE_W+STATE_W+:H_W] > (1 << (2 * DFRAC_W - 2))) return 1'b0;
    end
    return 1'b1;
  endfunction

  // the on-pulse weights of a channel add up to 256 per row of the window in either mode
  function automatic bit on_sums_in_range(input logic [WORD_W-1:0] data, input int width);
    longint limit = longint'((1 << SAMPLE_W) - 1) * (1 << DFRAC_W) * width;
    for (int lane = 0; lane < LANES; lane++) begin
      if (longint'(data[lane*LANE_W+:ONS_W]) > limit) return 1'b0;
    end
    return 1'b1;
  endfunction

  // every moment weight is within 256 (W - 1), and the weights add up to at most
  // 128 W^2 + 512 W per channel
  function automatic bit moments_in_range(input logic [WORD_W-1:0] data, input int width);
    longint limit = longint'((1 << SAMPLE_W) - 1) * (128 * longint'(width) * width + 512 * width);
    for (int lane = 0; lane < LANES; lane++) begin
      longint moment = longint'($signed(data[lane*LANE_W+MOM_LSB+:MOM_W]));
      if (moment > limit || moment < -limit) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit moments_zero(input logic [WORD_W-1:0] data);
    for (int lane = 0; lane < LANES; lane++) begin
      if (data[lane*LANE_W+MOM_LSB+:MOM_W] != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  wire rd_linear = rd_slot_q ? dly_slot_job[JOB_W+DMODE_LSB] : dly_slot_job[DMODE_LSB];
  wire fw_linear = int_fw_job[DMODE_LSB];

  a_nearest_whole_rows :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid_q && !rd_linear |-> fractions_zero(
      dly_rd_data
  ))
  else $error("%m: nearest-mode job read a delay entry with a fraction");

  a_nearest_no_edge_term :
  assert property (@(posedge clk) disable iff (!rst_n)
      int_fw_valid && !fw_linear |-> edge_terms_zero(
      int_fw_data
  ))
  else $error("%m: nearest-mode word carries an edge term");

  a_edge_term_range :
  assert property (@(posedge clk) disable iff (!rst_n) int_fw_valid |-> edge_terms_in_range(
      int_fw_data
  ))
  else $error("%m: edge term above 2^14");

  a_on_sum_range :
  assert property (@(posedge clk) disable iff (!rst_n) int_fw_valid |-> on_sums_in_range(
      int_fw_data, int'(fw_width)
  ))
  else $error("%m: on-pulse sum above 255 x 256 x W");

  a_moment_range :
  assert property (@(posedge clk) disable iff (!rst_n) int_fw_valid |-> moments_in_range(
      int_fw_data, int'(fw_width)
  ))
  else $error("%m: centred moment above 255 (128 W^2 + 512 W)");

  // with W = 1 every moment weight is zero in both modes
  a_moment_zero_width_one :
  assert property (@(posedge clk) disable iff (!rst_n) int_fw_valid && fw_width == 1 |->
      moments_zero(
      int_fw_data
  ))
  else $error("%m: nonzero moment in a word of a window with W = 1");

  c_linear_word :
  cover property (@(posedge clk) disable iff (!rst_n) int_fw_valid && !int_fw_token && fw_linear);

  c_forward_1 :
  cover property (@(posedge clk) disable iff (!rst_n) fwd1);

  c_forward_2 :
  cover property (@(posedge clk) disable iff (!rst_n) fwd2 && !fwd1);

  c_token :
  cover property (@(posedge clk) disable iff (!rst_n) int_fw_valid && int_fw_token);

  c_tail :
  cover property (@(posedge clk) disable iff (!rst_n)
      int_fw_valid && !int_fw_token && int_fw_tail != '0);

  c_tail_change :
  cover property (@(posedge clk) disable iff (!rst_n) fch_bt_valid && fch_bt_first &&
      !fch_bt_token ##1 fch_bt_valid && fch_bt_first && fch_bt_tail != $past(
      fch_bt_tail
  ));

endmodule
