module hvf_ring_view (
    clk,
    rst_n,
    ing_bc_valid,
    ing_bc_beam,
    ing_bc_started,
    ing_bc_issued,
    ing_bc_committed,
    ing_bc_oldest,
    ing_bc_gen_start,
    ing_bc_issued_slot,
    ing_bc_gen,
    ing_bc_range_op,
    ing_bc_range_idx,
    ing_bc_range_first,
    ing_bc_range_last,
    ing_bc_range_clear,
    rv_started,
    rv_issued,
    rv_committed,
    rv_oldest,
    rv_gen_start,
    rv_issued_slot,
    rv_gen,
    rv_range_valid,
    rv_range_beam,
    rv_range_first,
    rv_range_last
);

  `include "hvf_params.vh"
  `include "hvf_defs.vh"

  input wire clk;
  input wire rst_n;

  // ring broadcast
  input wire ing_bc_valid;
  input wire [HVF_BEAM_W-1:0] ing_bc_beam;
  input wire ing_bc_started;
  input wire [HVF_SEQ_W-1:0] ing_bc_issued;
  input wire [HVF_SEQ_W-1:0] ing_bc_committed;
  input wire [HVF_SEQ_W-1:0] ing_bc_oldest;
  input wire [HVF_SEQ_W-1:0] ing_bc_gen_start;
  input wire [HVF_DEPTH_W-1:0] ing_bc_issued_slot;
  input wire [HVF_GEN_W-1:0] ing_bc_gen;
  input wire [HVF_RANGE_OP_W-1:0] ing_bc_range_op;
  input wire [HVF_RANGE_W-1:0] ing_bc_range_idx;
  input wire [HVF_SEQ_W-1:0] ing_bc_range_first;
  input wire [HVF_SEQ_W-1:0] ing_bc_range_last;
  input wire ing_bc_range_clear;

  // per beam, beam b in slice b
  output wire [HVF_BEAMS-1:0] rv_started;
  output wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_issued;
  output wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_committed;
  output wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_oldest;
  output wire [HVF_BEAMS*HVF_SEQ_W-1:0] rv_gen_start;
  output wire [HVF_BEAMS*HVF_DEPTH_W-1:0] rv_issued_slot;
  output wire [HVF_BEAMS*HVF_GEN_W-1:0] rv_gen;

  // per invalid-range entry
  output wire [HVF_INVALID_RANGES-1:0] rv_range_valid;
  output wire [HVF_INVALID_RANGES*HVF_BEAM_W-1:0] rv_range_beam;
  output wire [HVF_INVALID_RANGES*HVF_SEQ_W-1:0] rv_range_first;
  output wire [HVF_INVALID_RANGES*HVF_SEQ_W-1:0] rv_range_last;

  localparam [HVF_RANGE_OP_W-1:0] RANGE_ADD = HVF_RANGE_ADD[HVF_RANGE_OP_W-1:0];
  localparam [HVF_RANGE_OP_W-1:0] RANGE_RETIRE = HVF_RANGE_RETIRE[HVF_RANGE_OP_W-1:0];

  genvar beam;
  genvar entry;

  // beam pointers
  generate
    for (beam = 0; beam < HVF_BEAMS; beam = beam + 1) begin : g_beam
      localparam [HVF_BEAM_W-1:0] BEAM_ID = beam;

      reg                    rv_started_q;
      reg  [  HVF_SEQ_W-1:0] rv_issued_q;
      reg  [  HVF_SEQ_W-1:0] rv_committed_q;
      reg  [  HVF_SEQ_W-1:0] rv_oldest_q;
      reg  [  HVF_SEQ_W-1:0] rv_gen_start_q;
      reg  [HVF_DEPTH_W-1:0] rv_issued_slot_q;
      reg  [  HVF_GEN_W-1:0] rv_gen_q;

      wire                   rv_hit = ing_bc_valid & (ing_bc_beam == BEAM_ID);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rv_started_q     <= 1'b0;
          rv_issued_q      <= {HVF_SEQ_W{1'b0}};
          rv_committed_q   <= {HVF_SEQ_W{1'b0}};
          rv_oldest_q      <= {HVF_SEQ_W{1'b0}};
          rv_gen_start_q   <= {HVF_SEQ_W{1'b0}};
          rv_issued_slot_q <= {HVF_DEPTH_W{1'b0}};
          rv_gen_q         <= {HVF_GEN_W{1'b0}};
        end else if (rv_hit) begin
          rv_started_q     <= ing_bc_started;
          rv_issued_q      <= ing_bc_issued;
          rv_committed_q   <= ing_bc_committed;
          rv_oldest_q      <= ing_bc_oldest;
          rv_gen_start_q   <= ing_bc_gen_start;
          rv_issued_slot_q <= ing_bc_issued_slot;
          rv_gen_q         <= ing_bc_gen;
        end
      end

      assign rv_started[beam]                              = rv_started_q;
      assign rv_issued[beam*HVF_SEQ_W+:HVF_SEQ_W]          = rv_issued_q;
      assign rv_committed[beam*HVF_SEQ_W+:HVF_SEQ_W]       = rv_committed_q;
      assign rv_oldest[beam*HVF_SEQ_W+:HVF_SEQ_W]          = rv_oldest_q;
      assign rv_gen_start[beam*HVF_SEQ_W+:HVF_SEQ_W]       = rv_gen_start_q;
      assign rv_issued_slot[beam*HVF_DEPTH_W+:HVF_DEPTH_W] = rv_issued_slot_q;
      assign rv_gen[beam*HVF_GEN_W+:HVF_GEN_W]             = rv_gen_q;
    end
  endgenerate

  // invalid-range table
  generate
    for (entry = 0; entry < HVF_INVALID_RANGES; entry = entry + 1) begin : g_range
      localparam [HVF_RANGE_W-1:0] ENTRY_ID = entry;

      reg                   rv_valid_q;
      reg  [HVF_BEAM_W-1:0] rv_beam_q;
      reg  [ HVF_SEQ_W-1:0] rv_first_q;
      reg  [ HVF_SEQ_W-1:0] rv_last_q;

      wire                  rv_hit = ing_bc_valid & (ing_bc_range_idx == ENTRY_ID);
      wire                  rv_add = rv_hit & (ing_bc_range_op == RANGE_ADD);
      wire                  rv_retire = rv_hit & (ing_bc_range_op == RANGE_RETIRE);
      wire                  rv_clear = ing_bc_valid & ing_bc_range_clear;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rv_valid_q <= 1'b0;
          rv_beam_q  <= {HVF_BEAM_W{1'b0}};
          rv_first_q <= {HVF_SEQ_W{1'b0}};
          rv_last_q  <= {HVF_SEQ_W{1'b0}};
        end else if (rv_add) begin
          rv_valid_q <= 1'b1;
          rv_beam_q  <= ing_bc_beam;
          rv_first_q <= ing_bc_range_first;
          rv_last_q  <= ing_bc_range_last;
        end else if (rv_retire | rv_clear) begin
          rv_valid_q <= 1'b0;
        end
      end

      assign rv_range_valid[entry]                       = rv_valid_q;
      assign rv_range_beam[entry*HVF_BEAM_W+:HVF_BEAM_W] = rv_beam_q;
      assign rv_range_first[entry*HVF_SEQ_W+:HVF_SEQ_W]  = rv_first_q;
      assign rv_range_last[entry*HVF_SEQ_W+:HVF_SEQ_W]   = rv_last_q;
    end
  endgenerate

endmodule
