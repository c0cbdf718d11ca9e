module hvf_out_chk #(
    parameter int JOB_W = 8,
    parameter int RES_WORDS = 7,
    parameter int VEC_SB_WORDS = 7,
    parameter int DMODE_BIT = 22,
    parameter int DM_SINGULAR_BIT = 21
) (
    input logic             clk,
    input logic             rst_n,
    input logic             cnd_drop_valid,
    input logic             cnd_drop_ready,
    input logic [JOB_W-1:0] cnd_drop_job,
    input logic             fit_res_valid,
    input logic             fit_res_ready,
    input logic             fit_vec_valid,
    input logic             fit_vec_ready,
    input logic [     63:0] fit_vec_data,
    input logic             fit_vec_last,
    input logic             m_axis_rec_tvalid,
    input logic             m_axis_rec_tready,
    input logic [     63:0] m_axis_rec_tdata,
    input logic             m_axis_rec_tlast,
    input logic             out_ref_release,
    input logic             irq
);

  localparam logic [3:0] TYPE_RESULT = 4'd1;
  localparam logic [3:0] TYPE_DROP = 4'd2;
  localparam logic [3:0] TYPE_VECTOR = 4'd3;

  // streams
  hvf_hs_chk #(
      .WIDTH(65)
  ) u_rec_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axis_rec_tvalid),
      .ready(m_axis_rec_tready),
      .data ({m_axis_rec_tlast, m_axis_rec_tdata})
  );

  hvf_hs_chk #(
      .WIDTH(JOB_W)
  ) u_drop_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cnd_drop_valid),
      .ready(cnd_drop_ready),
      .data (cnd_drop_job)
  );

  hvf_hs_chk #(
      .WIDTH(65)
  ) u_vec_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(fit_vec_valid),
      .ready(fit_vec_ready),
      .data ({fit_vec_last, fit_vec_data})
  );

  // a reset held from time zero clears the flops only at the first edge, so skip it
  bit chk_after_first_edge = 1'b0;
  always @(posedge clk) chk_after_first_edge <= 1'b1;

  a_idle_in_reset :
  assert property (@(posedge clk) chk_after_first_edge && !rst_n |-> !m_axis_rec_tvalid && !irq && !out_ref_release)
  else $error("%m: output active during reset");

  a_res_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) fit_res_valid && !fit_res_ready |=> fit_res_valid)
  else $error("%m: result valid dropped before ready");

  a_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cnd_drop_ready && !cnd_drop_valid) && !(fit_res_ready && !fit_res_valid))
  else $error("%m: grant without a waiting record");

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(cnd_drop_ready && fit_res_ready))
  else $error("%m: two records granted in one cycle");

  a_release_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 out_ref_release |-> $past(m_axis_rec_tvalid && m_axis_rec_tready && m_axis_rec_tlast))
  else $error("%m: reference released other than one edge after a record end");

  // record framing
  int         words;
  logic [3:0] kind;
  logic [3:0] prev_kind;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words     <= 0;
      kind      <= 4'd0;
      prev_kind <= 4'd0;
    end else if (m_axis_rec_tvalid && m_axis_rec_tready) begin
      logic [3:0] word_kind;
      word_kind = (words == 0) ? m_axis_rec_tdata[63:60] : kind;
      if (words == 0) begin
        a_known_type :
        assert (word_kind inside {TYPE_RESULT, TYPE_DROP, TYPE_VECTOR})
        else $error("%m: record type %0d", word_kind);
        a_vector_after_result :
        assert (word_kind != TYPE_VECTOR || prev_kind == TYPE_RESULT)
        else $error("%m: vector record not behind its result");
      end
      if (words == 1 && word_kind != TYPE_VECTOR) begin
        a_word1_reserved :
        assert (m_axis_rec_tdata[DM_SINGULAR_BIT-1:16] == '0)
        else $error("%m: reserved bits of word 1 set");
        a_drop_no_mode :
        assert (word_kind != TYPE_DROP || !m_axis_rec_tdata[DMODE_BIT])
        else $error("%m: drop record with a delay mode");
        a_drop_no_dm_singular :
        assert (word_kind != TYPE_DROP || !m_axis_rec_tdata[DM_SINGULAR_BIT])
        else $error("%m: drop record with DM_SINGULAR");
      end
      if (m_axis_rec_tlast) begin
        a_length :
        assert ((word_kind == TYPE_DROP && words == 1) || (word_kind == TYPE_RESULT && words == RES_WORDS - 1) ||
                (word_kind == TYPE_VECTOR && words >= VEC_SB_WORDS && words % VEC_SB_WORDS == 0))
        else $error("%m: record of type %0d with %0d words", word_kind, words + 1);
        words     <= 0;
        prev_kind <= word_kind;
      end else begin
        words <= words + 1;
      end
      kind <= word_kind;
    end
  end

endmodule
