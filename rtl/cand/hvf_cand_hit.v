module hvf_cand_hit (
    ev_valid,
    ev_beam,
    ev_started,
    ev_gen,
    ev_gen_start,
    ev_committed,
    ev_oldest_margin,
    hit_beam,
    hit_gen,
    hit_first,
    hit_last,
    hit_gen_bad,
    hit_expired,
    hit_ready
);

  `include "hvf_params.vh"

  input wire ev_valid;
  input wire [HVF_BEAM_W-1:0] ev_beam;
  input wire ev_started;
  input wire [HVF_GEN_W-1:0] ev_gen;
  input wire [HVF_SEQ_W-1:0] ev_gen_start;
  input wire [HVF_SEQ_W-1:0] ev_committed;
  input wire [HVF_SEQ_W-1:0] ev_oldest_margin;
  input wire [HVF_BEAM_W-1:0] hit_beam;
  input wire [HVF_GEN_W-1:0] hit_gen;
  input wire [HVF_SEQ_W-1:0] hit_first;
  input wire [HVF_SEQ_W-1:0] hit_last;
  output wire hit_gen_bad;
  output wire hit_expired;
  output wire hit_ready;

  wire [HVF_SEQ_W-1:0] hit_first_gen = hit_first - ev_gen_start;
  wire [HVF_SEQ_W-1:0] hit_first_oldest = hit_first - ev_oldest_margin;
  wire [HVF_SEQ_W-1:0] hit_last_committed = hit_last - ev_committed;
  wire hit_match = ev_valid & (ev_beam == hit_beam);

  // sequence comparisons are signed differences modulo 2^32
  assign hit_gen_bad = hit_match & (~ev_started | (ev_gen != hit_gen) | hit_first_gen[HVF_SEQ_W-1]);
  assign hit_expired = hit_match & hit_first_oldest[HVF_SEQ_W-1];
  assign hit_ready = hit_match & hit_last_committed[HVF_SEQ_W-1];

endmodule
