module tb_hvf_top;

  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int CLOCK_HALF_PS = 1176;

  // clock, reset, the block and the outside devices
  `include "hvf_tb_bench.svh"

  // cycle count and watchdog
  longint cycle = 0;
  longint watchdog = 3_000_000;
  string  phase = "start";

  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog) begin
      $error("watchdog: %0d cycles without finishing (at %s)", cycle, phase);
      $finish;
    end
  end

  // interrupt edge for the switch-done watch
  logic   irq_seen = 1'b0;
  longint irq_rise = -1;
  always @(posedge clk) begin
    if (sink.watch_epoch != 0 && irq && !irq_seen && irq_rise < 0) irq_rise = cycle;
    irq_seen <= irq;
  end

  // figures
  int figures_fd = 0;

  task automatic figure(input string name, input real value);
    $display("FIGURE %s %0g", name, value);
    $fwrite(figures_fd, "%s %0g\n", name, value);
  endtask

  // barriers
  task automatic wait_until_cands(input longint limit);
    longint start;
    start = cycle;
    while (!cand.idle()) begin
      @(posedge clk);
      if (cycle - start > limit) $fatal(1, "candidates not taken within %0d cycles", limit);
    end
  endtask

  task automatic wait_ingest(input int quiet);
    int calm;
    calm = 0;
    while (calm < quiet) begin
      @(posedge clk);
      if (spec.idle() && !s_axis_spec_tvalid && dram.write_idle() && !m_axi_awvalid && !m_axi_wvalid)
        calm++;
      else calm = 0;
    end
  endtask

  task automatic wait_records(input longint limit);
    longint start;
    wait_until_cands(limit);
    start = cycle;
    while (sink.era_records < cand.era_accepted) begin
      @(posedge clk);
      if (cycle - start > limit)
        $fatal(
            1,
            "%0d records after %0d cycles, %0d candidates taken",
            sink.era_records,
            limit,
            cand.era_accepted
        );
    end
    // a trailing fluence vector or extra record starts within these cycles
    repeat (200) @(posedge clk);
    start = cycle;
    while (sink.words.size() != 0) begin
      @(posedge clk);
      if (cycle - start > limit) $fatal(1, "a record still open after %0d cycles", limit);
    end
  endtask

  // held reads
  int held_expected = 0;

  task automatic wait_reads_held(input int beats, input longint limit);
    longint start;
    start = cycle;
    while (dram.held_read_beats() < beats || dram.reads_open != dram.held_read_bursts()) begin
      @(posedge clk);
      if (cycle - start > limit)
        $fatal(
            1,
            "%0d read beats held after %0d cycles, %0d expected",
            dram.held_read_beats(),
            limit,
            beats
        );
    end
    held_expected = beats;
  endtask

  task automatic release_reads();
    if (dram.held_read_beats() != held_expected)
      $error("%0d read beats held at release, %0d expected", dram.held_read_beats(), held_expected);
    dram.release_reads();
  endtask

  // reads stopped behind a stalled sink, part of the counted job returned
  longint stall_cycle = -1;

  task automatic wait_read_stall(input int least, input int most, input int quiet,
                                 input longint limit);
    longint start;
    longint since;
    start = cycle;
    since = dram.cycle;
    while (dram.reads_open != 0 || m_axi_arvalid ||
           dram.cycle - ((dram.last_read > since) ? dram.last_read : since) < quiet) begin
      @(posedge clk);
      if (cycle - start > limit) $fatal(1, "reads still moving after %0d cycles", limit);
    end
    figure("stall_beats", real'(dram.counted_beats));
    if (dram.counted_beats < least || dram.counted_beats > most)
      $error(
          "%0d read beats of the counted job returned before the stall, %0d to %0d needed",
          dram.counted_beats,
          least,
          most
      );
    stall_cycle = dram.last_read;
  endtask

  task automatic check_reads_still();
    if (dram.last_read != stall_cycle)
      $error("a read moved at cycle %0d while the job was stalled", dram.last_read);
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    #(CLOCK_HALF_PS / 3 * 1ps);
    rst_n = 1'b0;
    era++;
    repeat (cycles) @(posedge clk);
    #(CLOCK_HALF_PS / 2 * 1ps);
    rst_n = 1'b1;
  endtask

  // the setup phase sits in the last reset cycle, the access phase in the first cycle after it
  task automatic read_first(input logic [17:0] addr);
    if (!leaving_reset) @(posedge leaving_reset);
    apb.read(addr);
  endtask

  // intake and switch cycles for the same-cycle test
  longint cand_take_cycle = -1;
  longint switch_take_cycle = -1;
  always @(posedge clk) begin
    if (s_axis_cand_tvalid && s_axis_cand_tready) cand_take_cycle = cycle;
    if (psel && penable && pready && pwrite && paddr == 18'h00018 && pwdata[0])
      switch_take_cycle = cycle;
  end

  // one candidate presented in the access phase of a switch write
  task automatic switch_with_candidate(input int delay);
    wait_until_cands(100000);
    cand.hold = 1'b1;
    cand.release_candidates(1);
    @(posedge clk);
    fork
      begin
        @(apb.setup_ev);
        repeat (delay) @(negedge clk);
        cand.hold = 1'b0;
      end
      apb.write(18'h00018, 32'h1, 4'hF);
    join
    wait_until_cands(100000);
    figure("intake_after_switch", real'(cand_take_cycle - switch_take_cycle));
  endtask

  int watches = 0;

  task automatic finish_switch_watch();
    longint reference;
    string suffix;
    watches++;
    suffix = (watches > 1) ? $sformatf("_%0d", watches) : "";
    reference = (sink.watch_last_retire > apb.switch_cycle) ? sink.watch_last_retire : apb.switch_cycle;
    if (irq_rise < 0) begin
      figure({"switch_done_cycles", suffix}, 1.0e9);
    end else begin
      figure({"switch_done_cycles", suffix}, real'(irq_rise - reference));
      figure({"switch_done_early", suffix}, (irq_rise < sink.watch_last_retire) ? 1.0 : 0.0);
    end
    sink.watch_epoch = 0;
    irq_rise = -1;
  endtask

  task automatic report_measure();
    real data_use;
    if (dram.r_first < 0 || dram.r_last <= dram.r_first) begin
      figure("read_data_use", 0.0);
    end else begin
      data_use = real'(dram.r_beats) / real'(dram.r_last - dram.r_first + 1);
      figure("read_data_use", data_use);
    end
    figure("integ_stall_cycles", real'(dram.idle_cycles));
    figure("read_beats", real'(dram.r_beats));
  endtask

  // port edges of the timing cases: each transfer stamped with the rising edge that takes it
  int          edge_fd = 0;
  longint      port_edge = 0;
  int          spec_beat = 0;
  logic [ 5:0] spec_beam = '0;

  always @(posedge clk) begin
    port_edge++;
    if (!rst_n) spec_beat = 0;
    if (edge_fd != 0) begin
      if (s_axis_cand_tvalid && s_axis_cand_tready)
        $fwrite(edge_fd, "C %0d %0d\n", port_edge, s_axis_cand_tdata[95:80]);
      else if (s_axis_cand_tvalid) $fwrite(edge_fd, "c %0d\n", port_edge);
      if (s_axis_spec_tvalid && s_axis_spec_tready && spec_beat == 1)
        $fwrite(edge_fd, "S %0d %0d %0d\n", port_edge, spec_beam, s_axis_spec_tdata);
      if (s_axis_spec_tvalid && s_axis_spec_tready && s_axis_spec_tlast)
        $fwrite(edge_fd, "L %0d %0d\n", port_edge, spec_beam);
      if (m_axi_awvalid && m_axi_awready)
        $fwrite(edge_fd, "A %0d %0h %0d\n", port_edge, m_axi_awaddr, m_axi_awlen);
      if (m_axi_wvalid && m_axi_wready) $fwrite(edge_fd, "W %0d %0d\n", port_edge, m_axi_wlast);
    end
    if (s_axis_spec_tvalid && s_axis_spec_tready) begin
      if (spec_beat == 0) spec_beam = s_axis_spec_tdata[5:0];
      spec_beat = s_axis_spec_tlast ? 0 : spec_beat + 1;
    end
  end

  // W gate: closed, or open at one edge in w_period from edge w_open on. The
  // memory draws wready at the edge after this negedge, so the setting made
  // here decides the transfer two edges on.
  int          w_period = 0;
  longint      w_open = -1;
  int          w_stall_setting = 0;

  always @(negedge clk) begin
    if (w_period > 0) begin
      if (w_open >= 0 && port_edge + 2 >= w_open &&
          (port_edge + 2 - w_open) % longint'(w_period) == 0)
        dram.w_stall = 0;
      else dram.w_stall = 100;
    end
  end

  // script
  string case_dir;
  int    script_fd;

  initial begin
    string cmd;
    int a;
    int b;
    int c;
    int d;
    int e;
    int f;
    int g;
    int items;
    logic [63:0] addr;
    logic [63:0] addr_end;
    logic [31:0] data;
    int line;

    rst_n = 1'b1;
    #1ns rst_n = 1'b0;

    if (!$value$plusargs("case_dir=%s", case_dir)) $fatal(1, "no +case_dir given");
    void'($value$plusargs("watchdog=%d", watchdog));
    script_fd = $fopen({case_dir, "/script.txt"}, "r");
    if (script_fd == 0) $fatal(1, "cannot open %s/script.txt", case_dir);
    spec.open_file({case_dir, "/spec.txt"});
    cand.open_files(case_dir);
    apb.open_log({case_dir, "/apb.txt"});
    sink.open_log({case_dir, "/records.txt"});
    figures_fd = $fopen({case_dir, "/figures.txt"}, "w");

    repeat (4) @(posedge clk);
    #(CLOCK_HALF_PS / 2 * 1ps);
    rst_n = 1'b1;
    while (!blk_running) @(posedge clk);

    line = 0;
    forever begin
      items = $fscanf(script_fd, "%s", cmd);
      if (items != 1) $fatal(1, "script ends without an end command");
      line++;
      phase = $sformatf("script line %0d (%s)", line, cmd);
      case (cmd)
        "apbw": begin
          items = $fscanf(script_fd, "%h %h %h", addr, data, a);
          apb.write(addr[17:0], data, a[3:0]);
        end
        "apbr": begin
          items = $fscanf(script_fd, "%h", addr);
          apb.read(addr[17:0]);
        end
        "apbr_first": begin
          items = $fscanf(script_fd, "%h", addr);
          read_first(addr[17:0]);
        end
        "spec": begin
          items = $fscanf(script_fd, "%d", a);
          spec.release_packets(a);
        end
        "cand": begin
          items = $fscanf(script_fd, "%d", a);
          cand.release_candidates(a);
        end
        "wcand": wait_until_cands(100000);
        "wingest": begin
          items = $fscanf(script_fd, "%d", a);
          wait_ingest(a);
        end
        "wrec": begin
          items = $fscanf(script_fd, "%d", a);
          wait_records(longint'(a));
        end
        "wait": begin
          items = $fscanf(script_fd, "%d", a);
          repeat (a) @(posedge clk);
        end
        "reset": begin
          items = $fscanf(script_fd, "%d", a);
          do_reset(a);
        end
        "mem": begin
          items = $fscanf(script_fd, "%d %d %d %d %d %d %d", a, b, c, d, e, f, g);
          dram.configure(a, b, c[0], d[0], e, f, g);
          w_stall_setting = g;
        end
        "edges": edge_fd = $fopen({case_dir, "/edges.txt"}, "w");
        "sync": @(negedge clk);
        "wgate": begin
          items = $fscanf(script_fd, "%d %d", a, b);
          w_period = a;
          w_open = (b < 0) ? -1 : port_edge + longint'(b);
          if (a == 0) dram.w_stall = w_stall_setting;
        end
        "sink": begin
          items = $fscanf(script_fd, "%d", a);
          sink.stall = a;
        end
        "rderr": begin
          items = $fscanf(script_fd, "%h", addr);
          dram.read_error[longint'(addr>>5)] = 1'b1;
        end
        "wrhold": begin
          items = $fscanf(script_fd, "%h %d", addr, a);
          dram.write_hold[longint'(addr>>5)] = a;
        end
        "rdhold": begin
          items = $fscanf(script_fd, "%h %h", addr, addr_end);
          dram.hold_reads(longint'(addr), longint'(addr_end));
        end
        "rdwait": begin
          items = $fscanf(script_fd, "%d %d", a, b);
          wait_reads_held(a, longint'(b));
        end
        "rdrelease": release_reads();
        "rdcount": begin
          items = $fscanf(script_fd, "%h %h", addr, addr_end);
          dram.count_reads(longint'(addr), longint'(addr_end));
        end
        "rdstall": begin
          items = $fscanf(script_fd, "%d %d %d %d", a, b, c, d);
          wait_read_stall(a, b, c, longint'(d));
        end
        "rdstill": check_reads_still();
        "swcand": begin
          items = $fscanf(script_fd, "%d", a);
          switch_with_candidate(a);
        end
        "wrerr": begin
          items = $fscanf(script_fd, "%h", addr);
          dram.write_error[longint'(addr>>5)] = 1'b1;
        end
        "meas": begin
          items = $fscanf(script_fd, "%d", a);
          if (a == 0) report_measure();
          dram.measure(a != 0);
        end
        "swatch": begin
          items = $fscanf(script_fd, "%d", a);
          if (a == 0) finish_switch_watch();
          else begin
            sink.watch_epoch = a;
            sink.watch_last_retire = -1;
            irq_rise = -1;
          end
        end
        "end": begin
          int fd;
          dram.dump({case_dir, "/dram.txt"});
          dut.u_hvf_top_chk.final_check(cand.era_accepted, sink.era_records);
          fd = $fopen({case_dir, "/done.txt"}, "w");
          $fwrite(fd, "done %0d\n", cycle);
          $fclose(fd);
          $fclose(figures_fd);
          if (edge_fd != 0) $fclose(edge_fd);
          $display("testbench: script done after %0d cycles, %0d candidates taken, %0d records",
                   cycle, cand.accepted, sink.records);
          $finish;
        end
        default: $fatal(1, "unknown script command %s", cmd);
      endcase
      if (items < 1) $fatal(1, "script line %0d: missing arguments", line);
    end
  end

endmodule
