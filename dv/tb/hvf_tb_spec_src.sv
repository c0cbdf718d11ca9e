module hvf_tb_spec_src (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        leaving_reset,
    output logic        tvalid,
    output logic [31:0] tdata,
    output logic        tlast,
    input  logic        tready
);

  int          fd = 0;
  int          released = 0;
  int          started = 0;
  int          sent = 0;
  int          abandoned = 0;
  bit          busy = 1'b0;
  int          idle_left = 0;
  int          index = 0;
  logic [31:0] beat_data     [$];
  logic        beat_last     [$];

  // keep the file going across a reset, with the next beat ready for the first cycle after it
  bit          keep_on_reset = 1'b0;

  task automatic open_file(input string path);
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "spec source: cannot open %s", path);
  endtask

  task automatic release_packets(input int count);
    released += count;
  endtask

  function automatic bit idle();
    return !busy && started == released;
  endfunction

  // read one packet from the file; its beats are kept until it is sent
  task automatic load();
    int count;
    int items;
    string tag;
    logic [31:0] data;
    int last;
    items = $fscanf(fd, "%s %d %d", tag, idle_left, count);
    if (items != 3 || tag != "p") $fatal(1, "spec source: bad packet header in stimulus");
    beat_data.delete();
    beat_last.delete();
    for (int i = 0; i < count; i++) begin
      items = $fscanf(fd, "%h %d", data, last);
      if (items != 2) $fatal(1, "spec source: stimulus ends inside a packet");
      beat_data.push_back(data);
      beat_last.push_back(last != 0);
    end
    index = 0;
    busy  = 1'b1;
    started++;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // the packet in progress and every packet not yet started are lost
      if (busy && !(keep_on_reset && index == 0)) begin
        abandoned++;
        busy = 1'b0;
      end
      if (keep_on_reset) begin
        if (!busy && started < released) load();
        idle_left = 0;
      end
      while (!keep_on_reset && started < released) begin
        load();
        busy = 1'b0;
        abandoned++;
      end
      tvalid <= 1'b0;
      tlast  <= 1'b0;
    end else begin
      if (tvalid && tready) index++;
      if (busy && index == beat_data.size()) begin
        busy = 1'b0;
        sent++;
      end
      if (!busy && started < released && leaving_reset) load();
      if (busy && idle_left > 0) begin
        idle_left--;
        tvalid <= 1'b0;
      end else if (busy && leaving_reset) begin
        tvalid <= 1'b1;
        tdata  <= beat_data[index];
        tlast  <= beat_last[index];
      end else begin
        tvalid <= 1'b0;
        tlast  <= 1'b0;
      end
    end
  end

endmodule
