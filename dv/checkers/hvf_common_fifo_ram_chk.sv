module hvf_common_fifo_ram_chk #(
    parameter int WIDTH       = 32,
    parameter int DEPTH       = 4,
    parameter int AFULL_LEVEL = DEPTH - 1,
    parameter int PTR_WIDTH   = $clog2(DEPTH),
    parameter int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push,
    input logic [      WIDTH-1:0] push_data,
    input logic                   pop,
    input logic [      WIDTH-1:0] pop_data,
    input logic                   full,
    input logic                   empty,
    input logic                   almost_full,
    input logic [COUNT_WIDTH-1:0] count,
    input logic [            1:0] out_cnt,
    input logic                   rd_busy,
    input logic [COUNT_WIDTH-1:0] ram_cnt,
    input logic                   ram_wen,
    input logic [  PTR_WIDTH-1:0] ram_waddr,
    input logic                   ram_ren,
    input logic [  PTR_WIDTH-1:0] ram_raddr
);

  // the port rules are those of hvf_fifo
  hvf_common_fifo_chk #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .AFULL_LEVEL(AFULL_LEVEL),
      .COUNT_WIDTH(COUNT_WIDTH)
  ) u_port_chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (push),
      .pop        (pop),
      .full       (full),
      .empty      (empty),
      .almost_full(almost_full),
      .count      (count)
  );

  // words in order, from the ports alone
  logic [WIDTH-1:0] model_q[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q.delete();
    end else begin
      if (pop && !empty && model_q.size() > 0) void'(model_q.pop_front());
      if (push && !full) model_q.push_back(push_data);
    end
  end

  a_head_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      !empty && model_q.size() > 0 |-> pop_data === model_q[0])
  else $error("%m: pop_data %h, oldest word %h", pop_data, model_q[0]);

  a_model_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == model_q.size())
  else $error("%m: count %0d, %0d words pushed and not popped", count, model_q.size());

  // every word is in the stage, on its way from the ram, or in the ram
  a_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(count) == int'(out_cnt) + int'(rd_busy) + int'(ram_cnt))
  else $error("%m: count %0d, stage %0d, read %0d, ram %0d", count, out_cnt, rd_busy, ram_cnt);

  a_stage_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_cnt <= 2'd2)
  else $error("%m: output stage holds %0d words", out_cnt);

  a_head_at_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (out_cnt == 2'd0))
  else $error("%m: empty %b with %0d words in the output stage", empty, out_cnt);

  a_stage_full_behind :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_cnt != '0 |-> int'(out_cnt) + int'(rd_busy) == 2)
  else $error("%m: ram holds %0d words with stage %0d and read %0d", ram_cnt, out_cnt, rd_busy);

  a_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_wen && ram_ren |-> ram_waddr != ram_raddr)
  else $error("%m: ram word %0d read while written", ram_raddr);

  c_ram_read :
  cover property (@(posedge clk) disable iff (!rst_n) ram_ren && pop);

  c_two_arrivals :
  cover property (@(posedge clk) disable iff (!rst_n) rd_busy && push && !full && ram_cnt == '0);

endmodule
