module hvf_cfg_chk #(
    parameter int BP_W = 8,
    parameter int BP_DMODE_LSB = 0,
    parameter int DECODE_W = 8,
    parameter int EDGE_BANK_W = 8,
    parameter int REF_BANK_W = 8,
    parameter int SB_MAX = 4,
    parameter int SCALE_W = 17,
    parameter int BP_SMAX_LSB = 0,
    parameter int BP_SUBBANDS_LSB = 0,
    parameter int SBCNT_W = 3
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     psel,
    input logic                     penable,
    input logic                     pwrite,
    input logic [             17:0] paddr,
    input logic [             31:0] pwdata,
    input logic [              3:0] pstrb,
    input logic [     DECODE_W-1:0] decode,
    input logic [     DECODE_W-1:0] decode_q,
    input logic [             31:0] wdata_q,
    input logic                     pready,
    input logic                     pslverr,
    input logic                     cfg_ob_wr,
    input logic                     cfg_ob_rd,
    input logic                     cfg_active_valid,
    input logic                     cfg_active_bank,
    input logic [             31:0] bank_refs,
    input logic                     cnd_ref_take,
    input logic                     out_ref_release,
    input logic                     out_ref_bank,
    input logic                     cfg_gen_bump,
    input logic                     cfg_intake_hold,
    input logic                     ing_bump_busy,
    input logic [       2*BP_W-1:0] cfg_bank_param,
    input logic [2*EDGE_BANK_W-1:0] cfg_bank_edge,
    input logic [ 2*REF_BANK_W-1:0] cfg_bank_ref,
    input logic [2*SB_MAX*SCALE_W-1:0] cfg_bank_scale
);

  logic [15:0] refs[2];
  assign refs[0] = bank_refs[15:0];
  assign refs[1] = bank_refs[31:16];

  wire [1:0] bank_dmode = {cfg_bank_param[BP_W+BP_DMODE_LSB], cfg_bank_param[BP_DMODE_LSB]};

  // apb response
  // a reset held from time zero clears the flops only at the first edge, so skip it
  bit chk_after_first_edge = 1'b0;
  always @(posedge clk) chk_after_first_edge <= 1'b1;

  a_idle_in_reset :
  assert property (@(posedge clk) chk_after_first_edge && !rst_n |-> !pready && !pslverr)
  else $error("%m: pready or pslverr during reset");

  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("%m: pready outside an access phase");

  a_pready_once :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready)
  else $error("%m: pready held for two cycles");

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("%m: pslverr without pready");

  a_access_bound :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> ##[0:3] pready)
  else $error("%m: access not complete within 4 cycles of its setup");

  // the cycle before on the bus
  logic        running_q = 1'b0;
  logic        open_q = 1'b0;
  logic [54:0] setup_q;
  always @(posedge clk) begin
    running_q <= rst_n;
    open_q    <= psel && !(penable && pready);
    setup_q   <= {paddr, pwrite, pwdata, pstrb};
  end

  wire held = {paddr, pwrite} == setup_q[54:36] && (!pwrite || {pwdata, pstrb} == setup_q[35:0]);

  a_access_bound_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !running_q |-> ##[0:4] pready)
  else $error("%m: access whose setup phase was in reset not complete within 5 cycles");

  // accesses are served from the decode registers, so the master must hold its setup
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && running_q |-> open_q)
  else $error("%m: access phase without a setup phase");

  a_setup_held :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> held)
  else $error("%m: address, direction, data or strobes changed in the access phase");

  a_decode_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && running_q |-> decode_q == decode && (!pwrite || wdata_q == pwdata))
  else $error("%m: access at %h served from the decode of another access", paddr);

  a_ob_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(cfg_ob_wr && cfg_ob_rd))
  else $error("%m: forwarded read and write together");

  // references
  a_take_needs_bank :
  assert property (@(posedge clk) disable iff (!rst_n) cnd_ref_take |-> cfg_active_valid)
  else $error("%m: reference taken with no active bank");

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_ref_release |-> refs[out_ref_bank] != 16'd0 ||
      (cnd_ref_take && cfg_active_bank == out_ref_bank))
  else $error("%m: release on bank %0d without a reference", out_ref_bank);

  a_take_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnd_ref_take |-> refs[cfg_active_bank] != 16'hFFFF)
  else $error("%m: reference count overflow");

  // bank isolation
  a_bank_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready && !pslverr && paddr[17] |->
      !(cfg_active_valid && cfg_active_bank == paddr[16]) && refs[paddr[16]] == 16'd0)
  else $error("%m: access to bank %0d accepted while active or referenced", paddr[16]);

  a_switch_to_free :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      cfg_active_valid
  ) || (cfg_active_valid && $changed(
      cfg_active_bank
  )) |-> refs[cfg_active_bank] == 16'd0)
  else $error("%m: switched to a referenced bank");

  // the delay mode, edges and reference delays of a bank that is active or referenced hold
  for (genvar b = 0; b < 2; b++) begin : g_dmode
    wire  locked = refs[b] != 16'd0 || cfg_active_valid && cfg_active_bank == b;
    logic locked_q;
    always_ff @(posedge clk) locked_q <= locked;

    a_dmode_held :
    assert property (@(posedge clk) disable iff (!rst_n) locked_q && locked |-> $stable(
        bank_dmode[b]
    ))
    else $error("%m: delay mode of bank %0d changed while it is in use", b);

    a_edge_held :
    assert property (@(posedge clk) disable iff (!rst_n) locked_q && locked |-> $stable(
        cfg_bank_edge[b*EDGE_BANK_W+:EDGE_BANK_W]
    ))
    else $error("%m: edge margins of bank %0d changed while it is in use", b);

    a_ref_held :
    assert property (@(posedge clk) disable iff (!rst_n) locked_q && locked |-> $stable(
        cfg_bank_ref[b*REF_BANK_W+:REF_BANK_W]
    ))
    else $error("%m: reference delays of bank %0d changed while it is in use", b);
  end

  // largest scale over the subbands below SUBBANDS of each bank
  logic [SCALE_W-1:0] scale_max_ref[2];
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      int subbands;
      subbands = cfg_bank_param[b*BP_W+BP_SUBBANDS_LSB+:SBCNT_W];
      scale_max_ref[b] = '0;
      for (int j = 0; j < SB_MAX; j++) begin
        if (j < subbands && cfg_bank_scale[(b*SB_MAX+j)*SCALE_W+:SCALE_W] > scale_max_ref[b])
          scale_max_ref[b] = cfg_bank_scale[(b*SB_MAX+j)*SCALE_W+:SCALE_W];
      end
    end
  end

  // a bank is only switched to when consistent, so its SUBBANDS fits the bundle field, and its
  // SCALE_max must be settled from the first cycle it is active
  for (genvar b = 0; b < 2; b++) begin : g_scale
    wire locked = refs[b] != 16'd0 || cfg_active_valid && cfg_active_bank == b;

    a_scale_max_settled :
    assert property (@(posedge clk) disable iff (!rst_n)
        locked |-> cfg_bank_param[b*BP_W+BP_SMAX_LSB+:SCALE_W] == scale_max_ref[b])
    else
      $error(
          "%m: bank %0d in use with SCALE_max %h, its subbands give %h",
          b,
          cfg_bank_param[b*BP_W+BP_SMAX_LSB+:SCALE_W],
          scale_max_ref[b]
      );

    a_scale_held :
    assert property (@(posedge clk) disable iff (!rst_n) locked && $past(locked) |-> $stable(
        cfg_bank_scale[b*SB_MAX*SCALE_W+:SB_MAX*SCALE_W]
    ))
    else $error("%m: scales of bank %0d changed while it is in use", b);
  end

  // generation bump
  a_bump_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_gen_bump |=> !cfg_gen_bump)
  else $error("%m: gen bump longer than one cycle");

  a_bump_holds :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_gen_bump |-> cfg_intake_hold)
  else $error("%m: gen bump without intake hold");

  a_bump_answered :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_gen_bump |-> ##[0:3] ing_bump_busy)
  else $error("%m: ingest did not announce the bump");

  a_hold_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ing_bump_busy |-> cfg_intake_hold)
  else $error("%m: intake released while the bump is announced");

  c_switch_with_take :
  cover property (@(posedge clk) disable iff (!rst_n) cnd_ref_take && cfg_active_valid && $changed(
      cfg_active_bank
  ));

endmodule
