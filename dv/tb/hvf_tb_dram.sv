module hvf_tb_dram #(
    parameter int ADDR_WIDTH = 40
) (
    input logic clk,
    input logic rst_n,

    input  logic [           1:0] awid,
    input  logic [ADDR_WIDTH-1:0] awaddr,
    input  logic [           7:0] awlen,
    input  logic                  awvalid,
    output logic                  awready,
    input  logic [         255:0] wdata,
    input  logic                  wlast,
    input  logic                  wvalid,
    output logic                  wready,
    output logic [           1:0] bid,
    output logic [           1:0] bresp,
    output logic                  bvalid,
    input  logic                  bready,

    input  logic [           1:0] arid,
    input  logic [ADDR_WIDTH-1:0] araddr,
    input  logic [           7:0] arlen,
    input  logic                  arvalid,
    output logic                  arready,
    output logic [           1:0] rid,
    output logic [         255:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast,
    output logic                  rvalid,
    input  logic                  rready
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int READ_IDS = 4;

  typedef struct {
    logic [1:0]            id;
    logic [ADDR_WIDTH-1:0] addr;
    int                    beats;
    int                    done;
    longint                due;
    logic                  error;
    int                    hold;
  } burst_t;

  typedef struct {
    logic [1:0] id;
    logic [1:0] resp;
    longint     due;
    longint     held_key;
    int         held_beats;
    longint     failed_key;
    int         failed_beats;
  } response_t;

  // settings
  int                lat_min = 20;
  int                lat_max = 40;
  bit                reorder = 1'b1;
  bit                interleave = 1'b1;
  int                ar_stall = 0;
  int                aw_stall = 0;
  int                w_stall = 0;

  // random traffic settings, all off unless set
  int                tail_pct = 0;
  int                tail_max = 0;
  int                b_gap = 0;
  int                r_gap = 0;
  int                read_faults = 0;
  int                write_faults = 0;
  bit                drop_failed = 1'b0;
  bit                fresh_reads = 1'b0;

  // storage and error injection
  logic      [255:0] mem               [longint unsigned];
  bit                read_error        [longint unsigned];
  bit                write_error       [longint unsigned];
  // held writes: data and response wait this many extra cycles
  int                write_hold        [longint unsigned];
  logic      [255:0] held_mem          [longint unsigned];
  bit                held_open         [longint unsigned];
  // beats of bursts that will be answered with SLVERR
  logic      [255:0] failed_mem        [longint unsigned];
  // held reads: a burst that starts in one of these ranges returns nothing until release_reads
  longint            read_hold_lo      [       $];
  longint            read_hold_hi      [       $];
  // read beats returned from one range, and the last cycle of any read handshake
  longint            count_lo = 0;
  longint            count_hi = 0;
  int                counted_beats = 0;
  longint            last_read = 0;

  // queues
  burst_t            reads             [READ_IDS]         [$];
  burst_t            writes            [       $];
  logic      [255:0] wbeats            [       $];
  logic              wlasts            [       $];
  response_t         responses         [       $];

  longint            cycle = 0;
  int                reads_open = 0;
  int                writes_open = 0;
  int                current = -1;
  longint            last_due = 0;
  bit                presented = 1'b0;
  longint            presented_key = 0;

  // measurement
  bit                measuring = 1'b0;
  longint            r_first = -1;
  longint            r_last = -1;
  longint            r_beats = 0;
  longint            ar_first = -1;
  longint            idle_cycles = 0;
  longint            idle_pending = 0;

  function automatic int latency();
    if (tail_pct > 0 && tail_max > lat_max && int'($urandom % 100) < tail_pct)
      return lat_max + 1 + int'($urandom % (tail_max - lat_max));
    if (lat_max <= lat_min) return lat_min;
    return lat_min + int'($urandom % (lat_max - lat_min + 1));
  endfunction

  // beats are kept by 32-byte word address
  function automatic longint unsigned address_key(logic [ADDR_WIDTH-1:0] addr, int beat);
    longint unsigned base;
    base = 64'(addr) >> 5;
    return base + longint'(beat);
  endfunction

  function automatic logic [255:0] fill_pattern(longint unsigned key);
    return {8{key[31:0] ^ 32'hDEAD_BEEF}};
  endfunction

  function automatic bit write_idle();
    return writes.size() == 0 && wbeats.size() == 0 && responses.size() == 0 && !bvalid;
  endfunction

  task automatic configure(input int min_latency, input int max_latency, input bit reorder_ids,
                           input bit interleave_beats, input int ar_pct, input int aw_pct,
                           input int w_pct);
    lat_min = min_latency;
    lat_max = max_latency;
    reorder = reorder_ids;
    interleave = interleave_beats;
    ar_stall = ar_pct;
    aw_stall = aw_pct;
    w_stall = w_pct;
  endtask

  task automatic configure_traffic(input int tail_percent, input int tail_latency,
                                   input int b_gap_pct, input int r_gap_pct, input int read_errors,
                                   input int write_errors);
    tail_pct = tail_percent;
    tail_max = tail_latency;
    b_gap = b_gap_pct;
    r_gap = r_gap_pct;
    read_faults = read_errors;
    write_faults = write_errors;
    drop_failed = 1'b1;
    fresh_reads = 1'b1;
  endtask

  function automatic bit draw(input int percent);
    return percent > 0 && int'($urandom % 100) < percent;
  endfunction

  task automatic measure(input bit on);
    measuring = on;
    if (on) begin
      r_first = -1;
      r_last = -1;
      r_beats = 0;
      ar_first = -1;
      idle_cycles = 0;
      idle_pending = 0;
    end
  endtask

  task automatic dump(input string path);
    int fd;
    fd = $fopen(path, "w");
    foreach (mem[key]) $fwrite(fd, "%0h %064h\n", key << 5, mem[key]);
    $fclose(fd);
  endtask

  task automatic hold_reads(input longint lo, input longint hi);
    read_hold_lo.push_back(lo);
    read_hold_hi.push_back(hi);
  endtask

  task automatic release_reads();
    read_hold_lo.delete();
    read_hold_hi.delete();
    for (int id = 0; id < READ_IDS; id++)
      for (int i = 0; i < reads[id].size(); i++) reads[id][i].hold = 0;
  endtask

  task automatic count_reads(input longint lo, input longint hi);
    count_lo = lo;
    count_hi = hi;
    counted_beats = 0;
  endtask

  function automatic bit read_held(logic [ADDR_WIDTH-1:0] addr);
    foreach (read_hold_lo[i])
    if (longint'(addr) >= read_hold_lo[i] && longint'(addr) < read_hold_hi[i]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int held_read_beats();
    int beats;
    beats = 0;
    for (int id = 0; id < READ_IDS; id++)
    for (int i = 0; i < reads[id].size(); i++)
    if (reads[id][i].hold != 0) beats += reads[id][i].beats;
    return beats;
  endfunction

  function automatic int held_read_bursts();
    int bursts;
    bursts = 0;
    for (int id = 0; id < READ_IDS; id++)
    for (int i = 0; i < reads[id].size(); i++) if (reads[id][i].hold != 0) bursts++;
    return bursts;
  endfunction

  // pick the next read beat to present
  function automatic int choose_id();
    int ready[$];
    if (!interleave && current >= 0 && reads[current].size() > 0 && reads[current][0].done > 0)
      return current;
    for (int id = 0; id < READ_IDS; id++)
    if (reads[id].size() > 0 && reads[id][0].due <= cycle && reads[id][0].hold == 0)
      ready.push_back(id);
    if (ready.size() == 0) return -1;
    if (!reorder) begin
      // oldest burst first across every ID
      int best;
      best = ready[0];
      foreach (ready[i]) if (reads[ready[i]][0].due < reads[best][0].due) best = ready[i];
      return best;
    end
    return ready[$urandom%ready.size()];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < READ_IDS; id++) reads[id].delete();
      writes.delete();
      wbeats.delete();
      wlasts.delete();
      responses.delete();
      held_mem.delete();
      held_open.delete();
      // a burst cut by the reset gets no response, so its beats stay stored
      foreach (failed_mem[key]) mem[key] = failed_mem[key];
      failed_mem.delete();
      presented = 1'b0;
      reads_open = 0;
      writes_open = 0;
      current = -1;
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      rid <= '0;
      rresp <= '0;
      rdata <= '0;
      bid <= '0;
      bresp <= '0;
    end else begin
      cycle++;

      // read address
      if (arvalid && arready) begin
        burst_t b;
        last_read = cycle;
        b.id = arid;
        b.addr = araddr;
        b.beats = int'(arlen) + 1;
        b.done = 0;
        b.due = cycle + longint'(latency());
        b.error = read_faults > 0 && int'($urandom % 1000) < read_faults;
        b.hold = read_held(araddr) ? 1 : 0;
        // without reordering, bursts complete in the order they were taken
        if (!reorder && b.due < last_due) b.due = last_due;
        last_due = b.due;
        reads[arid].push_back(b);
        reads_open++;
        if (measuring) begin
          if (ar_first < 0) ar_first = cycle;
          idle_cycles += idle_pending;
          idle_pending = 0;
        end
      end
      if (measuring && ar_first >= 0 && reads_open == 0 && !arvalid) idle_pending++;

      // read data
      if (rvalid && rready) begin
        int id;
        id = int'(rid);
        last_read = cycle;
        if (longint'(reads[id][0].addr) >= count_lo && longint'(reads[id][0].addr) < count_hi)
          counted_beats++;
        reads[id][0].done++;
        if (measuring) begin
          if (r_first < 0) r_first = cycle;
          r_last = cycle;
          r_beats++;
        end
        if (reads[id][0].done == reads[id][0].beats) begin
          void'(reads[id].pop_front());
          reads_open--;
          current = -1;
        end else begin
          current = id;
        end
      end
      presented = 1'b0;
      if (!rvalid || rready) begin
        int id;
        id = choose_id();
        if (draw(r_gap)) id = -1;
        if (id >= 0) begin
          longint unsigned key;
          key = address_key(reads[id][0].addr, reads[id][0].done);
          rvalid <= 1'b1;
          rid <= id[1:0];
          rdata <= mem.exists(key) ? mem[key] : fill_pattern(key);
          rresp <= (read_error.exists(key) || reads[id][0].error) ? RESP_SLVERR : RESP_OKAY;
          presented = 1'b1;
          presented_key = key;
          rlast <= (reads[id][0].done + 1 == reads[id][0].beats);
          current = id;
        end else begin
          rvalid <= 1'b0;
          rlast  <= 1'b0;
        end
      end

      // write address and data
      if (awvalid && awready) begin
        burst_t b;
        b.id = awid;
        b.addr = awaddr;
        b.beats = int'(awlen) + 1;
        b.done = 0;
        b.due = 0;
        b.error = 1'b0;
        b.hold = 0;
        if (held_open.exists(address_key(awaddr, 0)))
          $display("dram: write to %0h at cycle %0d before the held write there has its response",
                   awaddr, cycle);
        if (write_hold.exists(address_key(awaddr, 0))) begin
          b.hold = write_hold[address_key(awaddr, 0)];
          write_hold.delete(address_key(awaddr, 0));
          held_open[address_key(awaddr, 0)] = 1'b1;
        end
        for (int i = 0; i < b.beats; i++) begin
          longint unsigned key;
          key = address_key(awaddr, i);
          if (write_error.exists(key)) begin
            b.error = 1'b1;
            write_error.delete(key);
          end
        end
        if (write_faults > 0 && int'($urandom % 1000) < write_faults) b.error = 1'b1;
        writes.push_back(b);
        writes_open++;
      end
      if (wvalid && wready) begin
        wbeats.push_back(wdata);
        wlasts.push_back(wlast);
      end
      while (writes.size() > 0 && wbeats.size() > 0) begin
        longint unsigned key;
        logic last;
        key = address_key(writes[0].addr, writes[0].done);
        if (writes[0].hold > 0) held_mem[key] = wbeats.pop_front();
        else if (drop_failed && writes[0].error) failed_mem[key] = wbeats.pop_front();
        else mem[key] = wbeats.pop_front();
        last = wlasts.pop_front();
        writes[0].done++;
        if (last != (writes[0].done == writes[0].beats))
          $error(
              "dram: wlast %0d on beat %0d of a %0d-beat burst at %0h",
              last,
              writes[0].done,
              writes[0].beats,
              writes[0].addr
          );
        if (writes[0].done == writes[0].beats) begin
          response_t r;
          r.id   = writes[0].id;
          r.resp = writes[0].error ? RESP_SLVERR : RESP_OKAY;
          r.due  = cycle + longint'(latency()) + longint'(writes[0].hold);
          r.held_key = address_key(writes[0].addr, 0);
          r.held_beats = (writes[0].hold > 0) ? writes[0].beats : 0;
          r.failed_key = address_key(writes[0].addr, 0);
          r.failed_beats = (drop_failed && writes[0].error) ? writes[0].beats : 0;
          responses.push_back(r);
          void'(writes.pop_front());
        end
      end

      // write response, in order
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        writes_open--;
      end
      if ((!bvalid || bready) && responses.size() > 0 && responses[0].due <= cycle && !draw(b_gap))
      begin
        response_t r;
        r = responses.pop_front();
        for (int i = 0; i < r.failed_beats; i++) failed_mem.delete(r.failed_key + longint'(i));
        // a held burst lands in memory with its response
        if (r.held_beats > 0) held_open.delete(r.held_key);
        for (int i = 0; i < r.held_beats; i++) begin
          mem[r.held_key+longint'(i)] = held_mem[r.held_key+longint'(i)];
          held_mem.delete(r.held_key + longint'(i));
        end
        bvalid <= 1'b1;
        bid <= r.id;
        bresp <= r.resp;
      end

      // read data as it is after this edge's write beats
      if (fresh_reads && presented)
        rdata <= mem.exists(presented_key) ? mem[presented_key] : fill_pattern(presented_key);

      // backpressure
      arready <= (int'($urandom % 100) >= ar_stall);
      awready <= (int'($urandom % 100) >= aw_stall);
      wready  <= (int'($urandom % 100) >= w_stall);
    end
  end

endmodule
