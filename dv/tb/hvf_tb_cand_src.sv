module hvf_tb_cand_src (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         leaving_reset,
    input  int           era,
    output logic         tvalid,
    output logic [127:0] tdata,
    input  logic         tready
);

  localparam int TAG_LSB = 80;

  int           fd = 0;
  int           log_fd = 0;
  int           released = 0;
  int           started = 0;
  int           accepted = 0;
  int           era_accepted = 0;
  int           flushed = 0;
  bit           busy = 1'b0;
  int           idle_left = 0;
  logic [127:0] beat;
  bit           hold = 1'b0;  // keep a loaded beat back
  bit           keep_on_reset = 1'b0;

  // idle counts as a schedule: a source held back by tready sends its backlog without idles
  bit           catch_up = 1'b0;
  longint       ticks = 0;
  longint       due = -1;

  task automatic open_files(input string dir);
    fd = $fopen({dir, "/cand.txt"}, "r");
    if (fd == 0) $fatal(1, "candidate source: cannot open cand.txt");
    log_fd = $fopen({dir, "/accepted.txt"}, "w");
  endtask

  task automatic release_candidates(input int count);
    released += count;
  endtask

  function automatic bit idle();
    return !busy && started == released;
  endfunction

  task automatic load();
    int items;
    items = $fscanf(fd, "%d %h", idle_left, beat);
    if (items != 2) $fatal(1, "candidate source: bad line in stimulus");
    if (catch_up) begin
      due = (due < 0) ? ticks + longint'(idle_left) : due + longint'(idle_left) + 1;
      idle_left = (due > ticks) ? int'(due - ticks) : 0;
    end
    busy = 1'b1;
    started++;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // a candidate not yet taken is given up with the rest of the reset era
      if (busy && !keep_on_reset) flushed++;
      if (!keep_on_reset) busy = 1'b0;
      if (keep_on_reset) begin
        if (!busy && started < released) load();
        idle_left = 0;
      end
      while (!keep_on_reset && started < released) begin
        load();
        busy = 1'b0;
        flushed++;
      end
      era_accepted = 0;
      tvalid <= 1'b0;
    end else begin
      ticks++;
      if (tvalid && tready) begin
        busy = 1'b0;
        accepted++;
        era_accepted++;
        $fwrite(log_fd, "acc %0d %0d\n", era, tdata[TAG_LSB+:16]);
      end
      if (!busy && started < released && leaving_reset) load();
      if (busy && idle_left > 0) begin
        idle_left--;
        tvalid <= 1'b0;
      end else if (busy && hold) begin
        tvalid <= 1'b0;
      end else if (busy && leaving_reset) begin
        tvalid <= 1'b1;
        tdata  <= beat;
      end else begin
        tvalid <= 1'b0;
      end
    end
  end

endmodule
