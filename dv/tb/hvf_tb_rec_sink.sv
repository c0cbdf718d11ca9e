module hvf_tb_rec_sink (
    input  logic        clk,
    input  logic        rst_n,
    input  int          era,
    input  logic        tvalid,
    output logic        tready,
    input  logic [63:0] tdata,
    input  logic        tlast
);

  localparam logic [3:0] TYPE_RESULT = 4'd1;
  localparam logic [3:0] TYPE_DROP = 4'd2;
  localparam logic [3:0] TYPE_VECTOR = 4'd3;
  localparam int RESULT_WORDS = 7;
  localparam int DROP_WORDS = 2;

  int            stall = 0;
  int            log_fd = 0;
  int            records = 0;
  int            era_records = 0;
  int            words_total = 0;
  logic   [63:0] words                  [$];
  longint        cycle = 0;

  // long stalls and a forced ready, for the random traffic
  int            long_ppm = 0;
  int            long_min = 0;
  int            long_max = 0;
  int            stall_left = 0;
  bit            force_ready = 1'b0;

  // switch-done watch
  int            watch_epoch = 0;
  longint        watch_last_retire = -1;

  task automatic open_log(input string path);
    log_fd = $fopen(path, "w");
  endtask

  function automatic bit ready_draw();
    if (force_ready) return 1'b1;
    if (stall_left > 0) begin
      stall_left--;
      return 1'b0;
    end
    if (long_ppm > 0 && int'($urandom % 1_000_000) < long_ppm) begin
      stall_left = long_min + int'($urandom % (long_max - long_min + 1));
      return 1'b0;
    end
    return int'($urandom % 100) >= stall;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words.delete();
      era_records = 0;
      tready <= 1'b0;
    end else begin
      cycle++;
      if (tvalid && tready) begin
        words.push_back(tdata);
        words_total++;
        if (tlast) begin
          logic [3:0] kind;
          kind = words[0][63:60];
          if (kind == TYPE_RESULT && words.size() != RESULT_WORDS)
            $error("sink: result record of %0d words", words.size());
          if (kind == TYPE_DROP && words.size() != DROP_WORDS)
            $error("sink: drop record of %0d words", words.size());
          if (kind != TYPE_RESULT && kind != TYPE_DROP && kind != TYPE_VECTOR)
            $error("sink: record of type %0d", kind);
          $fwrite(log_fd, "rec %0d %0d", era, words.size());
          foreach (words[i]) $fwrite(log_fd, " %016h", words[i]);
          $fwrite(log_fd, "\n");
          if (kind == TYPE_RESULT || kind == TYPE_DROP) begin
            records++;
            era_records++;
          end
          // the reference retires at the edge after the one that accepts the last word
          if (watch_epoch != 0 && int'(words[0][59:52]) == watch_epoch)
            watch_last_retire = cycle + 1;
          words.delete();
        end
      end
      tready <= ready_draw();
    end
  end

endmodule
