module hvf_ingest_buf_chk #(
    parameter int BUF_ROWS  = 4,
    parameter int BUF_ROW_W = 2,
    parameter int WORDS_MAX = 128,
    parameter int BUF_AW    = 9
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 buf_wr,
    input logic [   BUF_AW-1:0] buf_wr_addr,
    input logic                 buf_rd,
    input logic [   BUF_AW-1:0] buf_rd_addr,
    input logic                 place_taken,
    input logic [BUF_ROW_W-1:0] place_pick,
    input logic                 tk_push,
    input logic                 tk_ok,
    input logic [BUF_ROW_W-1:0] tk_bslot,
    input logic                 slot_free,
    input logic [BUF_ROW_W-1:0] slot_free_idx,
    input logic                 m_axi_wvalid,
    input logic                 m_axi_wready
);

  localparam int DEPTH = BUF_ROWS * WORDS_MAX;

  // words written and not yet read, and rows handed over for writing
  logic [DEPTH-1:0] unread;
  logic [BUF_ROWS-1:0] to_write;
  logic [BUF_ROWS-1:0] row_unread;
  logic [BUF_ROWS-1:0] row_left;
  logic [WORDS_MAX-1:0] rd_word;
  int wr_row;
  int rd_row;

  assign wr_row = int'(buf_wr_addr) / WORDS_MAX;
  assign rd_row = int'(buf_rd_addr) / WORDS_MAX;

  assign rd_word = buf_rd ? WORDS_MAX'(1) << (int'(buf_rd_addr) % WORDS_MAX) : '0;

  always_comb begin
    for (int r = 0; r < BUF_ROWS; r++) begin
      row_unread[r] = |unread[r*WORDS_MAX+:WORDS_MAX];
      row_left[r] = |(unread[r*WORDS_MAX+:WORDS_MAX] & ~(rd_row == r ? rd_word : '0));
    end
  end

  // a row stays handed over until none of its words is left to read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unread   <= '0;
      to_write <= '0;
    end else begin
      // words a short or long packet left behind are dropped when the place is taken again
      if (place_taken && !to_write[place_pick])
        unread[int'(place_pick)*WORDS_MAX+:WORDS_MAX] <= '0;
      if (buf_wr) unread[buf_wr_addr] <= 1'b1;
      if (buf_rd) unread[buf_rd_addr] <= 1'b0;
      for (int r = 0; r < BUF_ROWS; r++) begin
        if (tk_push && tk_ok && int'(tk_bslot) == r) to_write[r] <= 1'b1;
        else if (!row_left[r]) to_write[r] <= 1'b0;
      end
    end
  end

  a_write_unread :
  assert property (@(posedge clk) disable iff (!rst_n) buf_wr |-> !to_write[wr_row])
  else $error("%m: word %0d written into buffer row %0d, which still has words to read",
              buf_wr_addr, wr_row);

  a_take_unread :
  assert property (@(posedge clk) disable iff (!rst_n) place_taken |-> !to_write[place_pick])
  else $error("%m: buffer row %0d taken while it still has words to read", place_pick);

  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) buf_rd |->
      to_write[rd_row] && unread[buf_rd_addr])
  else $error("%m: read of word %0d, which holds no row waiting to be written", buf_rd_addr);

  a_free_read :
  assert property (@(posedge clk) disable iff (!rst_n) slot_free |-> !row_unread[slot_free_idx])
  else $error("%m: buffer row %0d freed with words left to read", slot_free_idx);

  // a place taken while beats wait on the data channel
  c_take_behind_w :
  cover property (@(posedge clk) disable iff (!rst_n) place_taken && m_axi_wvalid && !m_axi_wready);

endmodule
