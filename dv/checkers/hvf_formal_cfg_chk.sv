module hvf_formal_cfg_chk #(
    parameter int REFS_W = 16,
    parameter int DONE_CYCLES = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic                cnd_ref_take,
    input logic                out_ref_release,
    input logic                out_ref_bank,
    input logic                cfg_active_valid,
    input logic                cfg_active_bank,
    input logic [2*REFS_W-1:0] bank_refs,
    input logic [         1:0] bank_written,
    input logic [         1:0] bank_consistent,
    input logic                cfg_intake_hold,
    input logic                sw_req,
    input logic                switch_done,
    input logic                reg_access,
    input logic                reg_bank,
    input logic                ram_access,
    input logic                ram_bank,
    input logic                dly_const_rd_en,
    input logic                dly_const_rd_bank,
    input logic                msk_tbl_rd_en,
    input logic                msk_tbl_rd_bank,
    input logic                scale_write,
    input logic                scale_bank
);

  localparam int WAIT_W = $clog2(DONE_CYCLES + 1);
  localparam logic [REFS_W-1:0] REFS_ONE = 1;
  localparam logic [REFS_W-1:0] REFS_MAX = '1;
  localparam logic [WAIT_W-1:0] WAIT_ONE = 1;
  localparam logic [WAIT_W-1:0] WAIT_LAST = WAIT_W'(DONE_CYCLES - 1);

  // shadow reference counts
  logic [REFS_W-1:0] shadow_q[2];
  logic [1:0] take;
  logic [1:0] release_now;
  logic [1:0] held;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      take[bank] = cnd_ref_take && cfg_active_valid && cfg_active_bank == bank[0];
      release_now[bank] = out_ref_release && out_ref_bank == bank[0];
      held[bank] = (shadow_q[bank] - (release_now[bank] ? REFS_ONE : '0)) != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q[0] <= '0;
      shadow_q[1] <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        shadow_q[bank] <= shadow_q[bank] + (take[bank] ? REFS_ONE : '0) -
            (release_now[bank] ? REFS_ONE : '0);
      end
    end
  end

  // switch as seen at the ports
  logic prev_valid_q;
  logic prev_bank_q;
  logic request_q;
  logic target_ok_q;

  wire active_changed = (cfg_active_valid != prev_valid_q) ||
      (cfg_active_valid && cfg_active_bank != prev_bank_q);
  wire target = cfg_active_valid ? ~cfg_active_bank : 1'b0;
  wire target_ok = bank_written[target] && bank_consistent[target] && !cfg_intake_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
      prev_bank_q  <= 1'b0;
      request_q    <= 1'b0;
      target_ok_q  <= 1'b0;
    end else begin
      prev_valid_q <= cfg_active_valid;
      prev_bank_q  <= cfg_active_bank;
      request_q    <= sw_req;
      target_ok_q  <= target_ok;
    end
  end

  // switch-done owed until raised, timed from the later of switch and drain
  logic owed_q;
  logic [WAIT_W-1:0] wait_q;

  wire owed = active_changed || owed_q;
  wire old_bank = ~cfg_active_bank;
  wire waiting = owed && cfg_active_valid && shadow_q[old_bank] == '0 && !switch_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= 1'b0;
      wait_q <= '0;
    end else begin
      owed_q <= owed && !switch_done;
      wait_q <= (waiting && wait_q != WAIT_LAST) ? wait_q + WAIT_ONE : '0;
    end
  end

  // SUBBANDS or SCALE writes accepted at the last three edges, per bank
  logic [1:0] scale_written_q[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int age = 0; age < 3; age++) scale_written_q[age] <= '0;
    end else begin
      scale_written_q[0] <= scale_write ? (scale_bank ? 2'b10 : 2'b01) : 2'b00;
      scale_written_q[1] <= scale_written_q[0];
      scale_written_q[2] <= scale_written_q[1];
    end
  end

  wire [1:0] written_any = scale_written_q[0] | scale_written_q[1] | scale_written_q[2];
  wire recently_written = cfg_active_bank ? written_any[1] : written_any[0];

`ifdef FORMAL

  // reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  // legal environment
  always_comb begin
    assume (rst_n == !init_q);
    if (out_ref_release) begin
      assume (shadow_q[out_ref_bank] != '0);
    end
    if (cnd_ref_take && cfg_active_valid) begin
      assume (shadow_q[cfg_active_bank] != REFS_MAX);
    end
    if (dly_const_rd_en) begin
      assume (held[dly_const_rd_bank]);
    end
    if (msk_tbl_rd_en) begin
      assume (held[msk_tbl_rd_bank]);
    end
  end

  always_comb begin
    if (!init_q) begin
      p_refs_match : assert (bank_refs == {shadow_q[1], shadow_q[0]});
      p_table_closed :
      assert (!ram_access || !(cfg_active_valid && cfg_active_bank == ram_bank) && !held[ram_bank]);
      p_register_closed :
      assert (!reg_access || !(cfg_active_valid && cfg_active_bank == reg_bank) && !held[reg_bank]);
      p_switch_only : assert (!active_changed || request_q && target_ok_q && cfg_active_valid);
      p_switch_to_free : assert (!active_changed || shadow_q[cfg_active_bank] == '0);
      p_done_bound : assert (!(waiting && wait_q == WAIT_LAST));
      p_switch_settled : assert (!active_changed || !recently_written);
    end
  end

`else

  a_refs_match :
  assert property (@(posedge clk) disable iff (!rst_n) bank_refs == {shadow_q[1], shadow_q[0]})
  else $error("%m: reference counts %h, intakes less releases %h", bank_refs, {shadow_q[1], shadow_q[0]});

  a_table_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_access |-> !(cfg_active_valid && cfg_active_bank == ram_bank) && !held[ram_bank])
  else $error("%m: table access reached bank %0d while active or referenced", ram_bank);

  a_register_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_access |-> !(cfg_active_valid && cfg_active_bank == reg_bank) && !held[reg_bank])
  else $error("%m: bank register access reached bank %0d while active or referenced", reg_bank);

  a_switch_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 active_changed |-> cfg_active_valid && $past(sw_req) && $past(target_ok))
  else $error("%m: active bank changed without an accepted switch");

  a_switch_to_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_changed |-> shadow_q[cfg_active_bank] == '0)
  else $error("%m: bank %0d made active while referenced", cfg_active_bank);

  a_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting && wait_q == '0 |-> ##[0:DONE_CYCLES-1] switch_done)
  else $error("%m: switch-done not raised within %0d cycles of the old bank draining", DONE_CYCLES);

  a_switch_settled :
  assert property (@(posedge clk) disable iff (!rst_n) active_changed |-> !recently_written)
  else $error("%m: bank %0d made active less than three edges after a SUBBANDS or SCALE write", cfg_active_bank);

  c_done_after_drain :
  cover property (@(posedge clk) disable iff (!rst_n) owed_q && out_ref_release ##[1:$] switch_done);

`endif

endmodule
