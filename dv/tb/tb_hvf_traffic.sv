module tb_hvf_traffic;

  /* verilator lint_off UNUSEDPARAM */
  `include "hvf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int CLOCK_HALF_PS = 1176;
  localparam int READS_MAX = 32;
  localparam int COUNTERS = 31;
  localparam int TABLE_SETS = 32;
  // well inside the 100-cycle bound, since one service call can hold the bus for about 12 cycles
  localparam int DRAIN_POLL = 60;
  localparam int SWITCH_TRIES = 8;

  localparam logic [17:0] REG_CTRL = 18'h00010;
  localparam logic [17:0] REG_STATUS = 18'h00014;
  localparam logic [17:0] REG_SWITCH = 18'h00018;
  localparam logic [17:0] REG_BANK_REFS = 18'h0001C;
  localparam logic [17:0] REG_IRQ_STATUS = 18'h00040;
  localparam logic [17:0] REG_COUNTER = 18'h00100;
  localparam logic [17:0] BANK_BASE[2] = '{18'h20000, 18'h30000};
  localparam logic [17:0] TBL_DET_THRESH = 18'h0F018;

  // clock, reset, the block and the outside devices
  `include "hvf_tb_bench.svh"

  // settings
  string case_dir;
  int setting[string];

  function automatic int get(input string name);
    if (!setting.exists(name)) $fatal(1, "settings.txt has no %s", name);
    return setting[name];
  endfunction

  task automatic read_settings();
    int fd;
    string name;
    int value;
    fd = $fopen({case_dir, "/settings.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/settings.txt", case_dir);
    while ($fscanf(fd, "%s %d", name, value) == 2) setting[name] = value;
    $fclose(fd);
  endtask

  // logs
  int spec_fd;
  int cand_fd;
  int apb_fd;
  int rec_fd;
  int dram_fd;
  int irq_fd;
  int reset_fd;
  int start_fd;
  int figures_fd;

  function automatic int open_write(input string name);
    int fd;
    fd = $fopen({case_dir, "/", name}, "w");
    if (fd == 0) $fatal(1, "cannot write %s/%s", case_dir, name);
    return fd;
  endfunction

  task automatic figure(input string name, input real value);
    $display("FIGURE %s %0g", name, value);
    $fwrite(figures_fd, "%s %0g\n", name, value);
  endtask

  // port monitor: one edge counter for every log
  typedef struct {
    logic [1:0]  id;
    logic [63:0] addr;
    int          beats;
    int          done;
  } burst_t;

  typedef struct {
    longint       cycle;
    logic [255:0] data;
    logic         last;
  } wbeat_t;

  longint cycle = 0;
  longint start_cycle = -1;
  longint watchdog = 10_000_000;

  int packet_index = 0;
  longint packet_first = -1;
  int packet_beats = 0;
  int packets_cut = 0;
  longint aw_seen = -1;
  longint ar_seen = -1;
  burst_t aw_open[$];
  burst_t b_wait[$];
  burst_t ar_open[4][$];
  wbeat_t w_early[$];
  int reads_open = 0;
  int reads_open_max = 0;
  int w_before_aw = 0;
  int read_bursts = 0;
  int write_bursts = 0;
  int read_slverr = 0;
  int write_slverr = 0;
  logic irq_logged = 1'b0;
  bit port_reset_seen = 1'b0;
  longint rec_stall = 0;
  longint rec_stall_max = 0;
  longint cand_wait = 0;
  longint cand_wait_max = 0;
  logic cand_ready_logged = 1'b0;

  task automatic log_w(input longint at, input logic [255:0] data, input logic last);
    $fwrite(dram_fd, "W %0d %0h %064h\n", at, aw_open[0].addr + 64'(aw_open[0].done * 32), data);
    aw_open[0].done++;
    if (last != (aw_open[0].done == aw_open[0].beats))
      $error(
          "tb: wlast %0d on beat %0d of a %0d-beat burst at %0h",
          last,
          aw_open[0].done,
          aw_open[0].beats,
          aw_open[0].addr
      );
    if (aw_open[0].done == aw_open[0].beats) void'(aw_open.pop_front());
  endtask

  always @(posedge clk) begin
    cycle++;

    // the memory port and the testbench's view of the block are reset with rst_n
    if (!rst_n) begin
      if (!port_reset_seen && packet_beats > 0) begin
        $fwrite(spec_fd, "A %0d %0d %0d\n", packet_index, packet_first, packet_beats);
        packet_index++;
        packets_cut++;
      end
      port_reset_seen = 1'b1;
      packet_beats = 0;
      aw_seen = -1;
      ar_seen = -1;
      aw_open.delete();
      b_wait.delete();
      for (int id = 0; id < 4; id++) ar_open[id].delete();
      w_early.delete();
      reads_open = 0;
    end else begin
      port_reset_seen = 1'b0;
    end

    // interrupt level, stamped with the edge that changed it
    if (cycle == 1 || (irq === 1'b1) != irq_logged) begin
      irq_logged = (irq === 1'b1);
      $fwrite(irq_fd, "I %0d %0d\n", cycle - 1, irq_logged);
    end

    // spectrum packets
    if (s_axis_spec_tvalid && s_axis_spec_tready) begin
      if (packet_beats == 0) packet_first = cycle;
      packet_beats++;
      if (s_axis_spec_tlast) begin
        $fwrite(spec_fd, "P %0d %0d %0d\n", packet_index, packet_first, cycle);
        packet_index++;
        packet_beats = 0;
      end
    end

    // candidates
    if (s_axis_cand_tvalid && s_axis_cand_tready)
      $fwrite(cand_fd, "C %0d %032h\n", cycle, s_axis_cand_tdata);
    if ((s_axis_cand_tready === 1'b1) != cand_ready_logged) begin
      cand_ready_logged = (s_axis_cand_tready === 1'b1);
      $fwrite(cand_fd, "T %0d %0d\n", cycle, cand_ready_logged);
    end

    // APB
    if (psel && penable && pready) begin
      if (pwrite)
        $fwrite(apb_fd, "W %0d %05h %08h %1h %0d\n", cycle, paddr, pwdata, pstrb, pslverr);
      else $fwrite(apb_fd, "R %0d %05h %08h %0d\n", cycle, paddr, prdata, pslverr);
    end

    // records
    if (m_axis_rec_tvalid && m_axis_rec_tready)
      $fwrite(rec_fd, "D %0d %016h %0d\n", cycle, m_axis_rec_tdata, m_axis_rec_tlast);

    // write address
    if (m_axi_awvalid && aw_seen < 0) aw_seen = cycle;
    if (m_axi_awvalid && m_axi_awready) begin
      burst_t b;
      b.id = m_axi_awid;
      b.addr = 64'(m_axi_awaddr);
      b.beats = int'(m_axi_awlen) + 1;
      b.done = 0;
      $fwrite(dram_fd, "AW %0d %0d %0d %0h %0d\n", aw_seen, cycle, m_axi_awid, m_axi_awaddr,
              m_axi_awlen);
      aw_open.push_back(b);
      b_wait.push_back(b);
      write_bursts++;
      aw_seen = -1;
    end

    // write data, in the order of the addresses
    if (m_axi_wvalid && m_axi_wready) begin
      wbeat_t w;
      w.cycle = cycle;
      w.data  = m_axi_wdata;
      w.last  = m_axi_wlast;
      if (aw_open.size() == 0) w_before_aw++;
      w_early.push_back(w);
    end
    while (aw_open.size() > 0 && w_early.size() > 0) begin
      wbeat_t w;
      w = w_early.pop_front();
      log_w(w.cycle, w.data, w.last);
    end

    // write response
    if (m_axi_bvalid && m_axi_bready) begin
      int match;
      match = -1;
      foreach (b_wait[i]) if (match < 0 && b_wait[i].id == m_axi_bid) match = i;
      if (match < 0) begin
        $error("tb: write response on ID %0d with no burst open", m_axi_bid);
      end else begin
        $fwrite(dram_fd, "B %0d %0d %0d %0h\n", cycle, m_axi_bid, m_axi_bresp, b_wait[match].addr);
        if (m_axi_bresp != 2'b00) write_slverr++;
        b_wait.delete(match);
      end
    end

    // read address
    if (m_axi_arvalid && ar_seen < 0) ar_seen = cycle;
    if (m_axi_arvalid && m_axi_arready) begin
      burst_t b;
      b.id = m_axi_arid;
      b.addr = 64'(m_axi_araddr);
      b.beats = int'(m_axi_arlen) + 1;
      b.done = 0;
      $fwrite(dram_fd, "AR %0d %0d %0d %0h %0d\n", ar_seen, cycle, m_axi_arid, m_axi_araddr,
              m_axi_arlen);
      ar_open[m_axi_arid].push_back(b);
      reads_open++;
      read_bursts++;
      ar_seen = -1;
    end

    // read data
    if (m_axi_rvalid && m_axi_rready) begin
      int id;
      id = int'(m_axi_rid);
      if (ar_open[id].size() == 0) begin
        $error("tb: read beat on ID %0d with no burst open", id);
      end else begin
        $fwrite(dram_fd, "R %0d %0d %0h %0d %0d %064h\n", cycle, id,
                ar_open[id][0].addr + 64'(ar_open[id][0].done * 32), m_axi_rresp, m_axi_rlast,
                m_axi_rdata);
        if (m_axi_rresp != 2'b00 && m_axi_rlast) read_slverr++;
        ar_open[id][0].done++;
        if (m_axi_rlast != (ar_open[id][0].done == ar_open[id][0].beats))
          $error(
              "tb: rlast %0d on beat %0d of a %0d-beat read at %0h",
              m_axi_rlast,
              ar_open[id][0].done,
              ar_open[id][0].beats,
              ar_open[id][0].addr
          );
        if (ar_open[id][0].done == ar_open[id][0].beats) begin
          void'(ar_open[id].pop_front());
          reads_open--;
        end
      end
    end
    if (reads_open > READS_MAX) $error("tb: %0d read bursts outstanding", reads_open);
    if (reads_open > reads_open_max) reads_open_max = reads_open;

    // stall lengths seen by the sources and the sink
    if (m_axis_rec_tvalid && !m_axis_rec_tready) rec_stall++;
    else rec_stall = 0;
    if (rec_stall > rec_stall_max) rec_stall_max = rec_stall;
    if (s_axis_cand_tvalid && !s_axis_cand_tready) cand_wait++;
    else cand_wait = 0;
    if (cand_wait > cand_wait_max) cand_wait_max = cand_wait;

    if (cycle > watchdog) begin
      $error("tb: watchdog, %0d cycles without finishing", cycle);
      finish_run();
    end
  end

  // handshake rules: a valid stays up until its transfer, with its payload unchanged
  typedef struct {
    logic         valid;
    logic         ready;
    logic [511:0] payload;
  } channel_t;

  channel_t previous[9];
  string channel_name[9] = '{
      "s_axis_spec",
      "s_axis_cand",
      "m_axis_rec",
      "m_axi_aw",
      "m_axi_w",
      "m_axi_ar",
      "m_axi_b",
      "m_axi_r",
      "apb"
  };

  function automatic channel_t sample (input int index);
    channel_t c;
    c.payload = '0;
    case (index)
      0: begin
        c.valid = s_axis_spec_tvalid;
        c.ready = s_axis_spec_tready;
        c.payload[32:0] = {s_axis_spec_tlast, s_axis_spec_tdata};
      end
      1: begin
        c.valid = s_axis_cand_tvalid;
        c.ready = s_axis_cand_tready;
        c.payload[127:0] = s_axis_cand_tdata;
      end
      2: begin
        c.valid = m_axis_rec_tvalid;
        c.ready = m_axis_rec_tready;
        c.payload[64:0] = {m_axis_rec_tlast, m_axis_rec_tdata};
      end
      3: begin
        c.valid = m_axi_awvalid;
        c.ready = m_axi_awready;
        c.payload[HVF_AXI_AW+9:0] = {m_axi_awid, m_axi_awlen, m_axi_awaddr};
      end
      4: begin
        c.valid = m_axi_wvalid;
        c.ready = m_axi_wready;
        c.payload[288:0] = {m_axi_wlast, m_axi_wstrb, m_axi_wdata};
      end
      5: begin
        c.valid = m_axi_arvalid;
        c.ready = m_axi_arready;
        c.payload[HVF_AXI_AW+9:0] = {m_axi_arid, m_axi_arlen, m_axi_araddr};
      end
      6: begin
        c.valid = m_axi_bvalid;
        c.ready = m_axi_bready;
        c.payload[3:0] = {m_axi_bid, m_axi_bresp};
      end
      7: begin
        c.valid = m_axi_rvalid;
        c.ready = m_axi_rready;
        c.payload[260:0] = {m_axi_rid, m_axi_rresp, m_axi_rlast, m_axi_rdata};
      end
      default: begin
        c.valid = psel;
        c.ready = penable && pready;
        c.payload[57:0] = {pwrite, paddr, pwdata, pstrb, pprot};
      end
    endcase
    return c;
  endfunction

  // a channel is judged only while both of its ends are out of reset
  function automatic bit port_in_reset();
    return !rst_n || !blk_running;
  endfunction

  always @(posedge clk) begin
    for (int i = 0; i < 9; i++) begin
      channel_t now;
      now = sample (i);
      if (port_in_reset()) begin
        if (now.valid === 1'b1 && now.ready === 1'b1)
          $error(
              "tb: %s transfer at cycle %0d while the block is in reset", channel_name[i], cycle
          );
        now.valid = 1'b0;
      end else if (previous[i].valid === 1'b1 && previous[i].ready !== 1'b1) begin
        if (now.valid !== 1'b1)
          $error("tb: %s valid dropped without a transfer at cycle %0d", channel_name[i], cycle);
        else if (now.payload !== previous[i].payload)
          $error("tb: %s payload changed while waiting at cycle %0d", channel_name[i], cycle);
      end
      previous[i] = now;
    end
  end

  // every port transfers in the first cycle after a reset in mid-traffic, but
  // the candidate port, whose registered tready takes the beat in the second
  logic was_running = 1'b0;
  logic cand_due = 1'b0;
  always @(posedge clk) begin
    if (cand_due && !(s_axis_cand_tvalid && s_axis_cand_tready))
      $error("tb: no candidate in the second cycle after reset");
    cand_due = 1'b0;
    if (era > 0 && blk_running && !was_running) begin
      if (!spec.idle() && !(s_axis_spec_tvalid && s_axis_spec_tready))
        $error("tb: no spectrum beat in the first cycle after reset");
      if (!cand.idle()) begin
        if (!s_axis_cand_tvalid) $error("tb: no candidate offered in the first cycle after reset");
        if (s_axis_cand_tready) $error("tb: candidate tready high in the first cycle after reset");
        cand_due = 1'b1;
      end
      if (!(psel && penable)) $error("tb: no APB access phase in the first cycle after reset");
      if (!m_axis_rec_tready) $error("tb: sink not ready in the first cycle after reset");
    end
    was_running = blk_running;
  end

  // APB host program
  typedef struct {
    string  name;
    longint value;
  } command_t;

  command_t host_commands[$];
  int program_at = 0;
  bit program_done = 1'b0;
  bit host_finished = 1'b0;
  logic [17:0] table_offset[TABLE_SETS][$];
  logic [31:0] table_data[TABLE_SETS][$];
  logic [17:0] setup_addr[$];
  logic [31:0] setup_data[$];
  int current_table = 0;
  int bank_table[2] = '{-1, -1};
  int loaded_bank = -1;
  int loaded_table = -1;

  // last values the host read
  logic [31:0] status_seen = 32'h2;
  logic [31:0] refs_seen = '0;
  longint status_cycle = 0;
  int switches_requested = 0;
  int switches_taken = 0;
  int refused_writes = 0;
  int both_switches = 0;
  int irq_services = 0;

  task automatic read_program();
    int fd;
    string name;
    longint value;
    fd = $fopen({case_dir, "/host.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/host.txt", case_dir);
    while ($fscanf(fd, "%s %d", name, value) == 2) host_commands.push_back('{name, value});
    $fclose(fd);
  endtask

  task automatic read_tables();
    int fd;
    logic [17:0] addr;
    logic [31:0] data;
    for (int t = 0; t < get("tables"); t++) begin
      fd = $fopen({case_dir, $sformatf("/table_%0d.txt", t)}, "r");
      if (fd == 0) $fatal(1, "cannot open table_%0d.txt", t);
      while ($fscanf(
          fd, "%h %h", addr, data
      ) == 2) begin
        table_offset[t].push_back(addr);
        table_data[t].push_back(data);
      end
      $fclose(fd);
    end
    fd = $fopen({case_dir, "/setup.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/setup.txt", case_dir);
    while ($fscanf(
        fd, "%h %h", addr, data
    ) == 2) begin
      setup_addr.push_back(addr);
      setup_data.push_back(data);
    end
    $fclose(fd);
  endtask

  task automatic host_read(input logic [17:0] addr, output logic [31:0] data);
    bit err;
    apb.access(1'b0, addr, 32'h0, 4'h0, data, err);
    if (addr == REG_STATUS) begin
      status_seen  = data;
      status_cycle = cycle;
    end
    if (addr == REG_BANK_REFS) refs_seen = data;
  endtask

  task automatic host_write(input logic [17:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    apb.access(1'b1, addr, data, 4'hF, rdata, err);
  endtask

  // interrupt service, and the STATUS reads that bound a draining switch
  task automatic service();
    logic [31:0] data;
    if (irq === 1'b1) begin
      host_read(REG_IRQ_STATUS, data);
      if (data != 0) host_write(REG_IRQ_STATUS, data);
      irq_services++;
    end
    if (status_seen[2] && cycle - status_cycle >= DRAIN_POLL) host_read(REG_STATUS, data);
  endtask

  task automatic host_wait(input longint cycles);
    longint until_cycle;
    until_cycle = cycle + cycles;
    while (cycle < until_cycle) begin
      repeat (8) @(posedge clk);
      service();
    end
  endtask

  function automatic int active_bank();
    return int'(status_seen[1]);
  endfunction

  function automatic int bank_refs(input int bank);
    return bank ? int'(refs_seen[31:16]) : int'(refs_seen[15:0]);
  endfunction

  task automatic load_table(input int bank, input int index);
    for (int i = 0; i < table_offset[index].size(); i++) begin
      host_write(BANK_BASE[bank] + table_offset[index][i], table_data[index][i]);
      service();
    end
    bank_table[bank] = index;
  endtask

  // wait until the inactive bank is neither draining nor referenced, then load it
  task automatic load_inactive(input int index);
    logic [31:0] data;
    int bank;
    forever begin
      host_read(REG_STATUS, data);
      host_read(REG_BANK_REFS, data);
      bank = 1 - active_bank();
      if (status_seen[0] && !status_seen[2] && bank_refs(bank) == 0) break;
      host_wait(40);
    end
    load_table(bank, index);
    loaded_bank  = bank;
    loaded_table = index;
  endtask

  task automatic wait_bump_over();
    logic [31:0] data;
    do begin
      host_wait(16);
      host_read(REG_STATUS, data);
    end while (status_seen[3]);
  endtask

  // a refused switch is tried again once the bump it met is over
  task automatic request_switch();
    logic [31:0] data;
    if (loaded_bank < 0) return;
    for (int attempt = 0; attempt < SWITCH_TRIES; attempt++) begin
      host_write(REG_SWITCH, 32'h1);
      switches_requested++;
      host_read(REG_STATUS, data);
      if (status_seen[0] && active_bank() == loaded_bank) begin
        switches_taken++;
        current_table = loaded_table;
        loaded_bank   = -1;
        return;
      end
      wait_bump_over();
    end
  endtask

  // a table word to a bank just seen referenced or active, which must be refused
  task automatic refused_write();
    logic [31:0] data;
    int bank;
    int index;
    host_read(REG_STATUS, data);
    host_read(REG_BANK_REFS, data);
    bank = active_bank();
    if (bank_refs(1 - bank) > 0) bank = 1 - bank;
    index = (bank_table[bank] >= 0) ? bank_table[bank] : current_table;
    data  = 32'h0;
    for (int i = 0; i < table_offset[index].size(); i++)
      if (table_offset[index][i] == TBL_DET_THRESH) data = table_data[index][i];
    host_write(BANK_BASE[bank] + TBL_DET_THRESH, data);
    refused_writes++;
  endtask

  // a switch while both banks hold references
  task automatic both_referenced_switch(input int tries);
    logic [31:0] data;
    for (int attempt = 0; attempt < tries; attempt++) begin
      host_read(REG_BANK_REFS, data);
      if (refs_seen[15:0] != 0 && refs_seen[31:16] != 0) begin
        host_write(REG_SWITCH, 32'h1);
        switches_requested++;
        both_switches++;
        host_read(REG_STATUS, data);
        return;
      end
      host_wait(24);
    end
  endtask

  task automatic bring_up();
    logic [31:0] data;
    // the access phase of this read is the first cycle after reset
    if (!leaving_reset) @(posedge leaving_reset);
    host_read(REG_STATUS, data);
    for (int i = 0; i < setup_addr.size(); i++) host_write(setup_addr[i], setup_data[i]);
    bank_table  = '{-1, -1};
    loaded_bank = -1;
    load_table(0, current_table);
    loaded_bank  = 0;
    loaded_table = current_table;
    request_switch();
    host_write(REG_CTRL, get("ctrl"));
    wait_bump_over();
  endtask

  task automatic run_program();
    logic [31:0] data;
    while (program_at < host_commands.size()) begin
      command_t c;
      c = host_commands[program_at];
      case (c.name)
        "wait": host_wait(c.value);
        "until": if (cycle < start_cycle + c.value) host_wait(start_cycle + c.value - cycle);
        "status": begin
          host_read(REG_STATUS, data);
          host_read(REG_BANK_REFS, data);
        end
        "counter": host_read(REG_COUNTER + 18'(4 * c.value), data);
        "load": load_inactive(int'(c.value));
        "switch": request_switch();
        "refused": refused_write();
        "both": both_referenced_switch(int'(c.value));
        default: $fatal(1, "host.txt: unknown command %s", c.name);
      endcase
      program_at++;
    end
    program_done = 1'b1;
  endtask

  // after the sources stop and the block has drained, every counter is read
  task automatic host_main(input bit first);
    logic [31:0] data;
    bring_up();
    if (first) begin
      start_cycle = cycle;
      $fwrite(start_fd, "S %0d\n", start_cycle);
      spec.release_packets(get("packets"));
      cand.release_candidates(get("candidates"));
    end
    run_program();
    while (!drained()) host_wait(16);
    for (int i = 0; i < COUNTERS; i++) host_read(REG_COUNTER + 18'(4 * i), data);
    host_finished = 1'b1;
  endtask

  // drained: sources done, a record for every candidate taken, memory port quiet
  int quiet = 0;
  always @(posedge clk) begin
    if (start_cycle >= 0 && spec.idle() && cand.idle() && !s_axis_spec_tvalid
        && !s_axis_cand_tvalid && sink.era_records >= cand.era_accepted && reads_open == 0
        && dram.write_idle() && !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid
        && !m_axis_rec_tvalid)
      quiet++;
    else quiet = 0;
  end

  function automatic bit drained();
    return program_done && quiet >= get("quiet");
  endfunction

  process host_thread;

  task automatic start_host(input bit first);
    fork
      begin
        host_thread = process::self();
        host_main(first);
      end
    join_none
  endtask

  // reset in mid-traffic: the host is stopped and brings the block up again
  task automatic mid_reset(input int cycles);
    @(negedge clk);
    #(CLOCK_HALF_PS / 3 * 1ps);
    rst_n = 1'b0;
    era++;
    // rst_n moves between edges, so it is stamped with the first edge that samples the new level
    $fwrite(reset_fd, "X %0d", cycle + 1);
    if (host_thread != null) host_thread.kill();
    apb.idle_bus();
    sink.force_ready = 1'b1;
    if (program_at < host_commands.size()) program_at++;
    start_host(1'b0);
    repeat (cycles) @(posedge clk);
    #(CLOCK_HALF_PS / 2 * 1ps);
    rst_n = 1'b1;
    $fwrite(reset_fd, " %0d\n", cycle + 1);
    while (!blk_running) @(posedge clk);
    repeat (2) @(posedge clk);
    sink.force_ready = 1'b0;
  endtask

  task automatic finish_run();
    figure("traffic_cycles", real'(cycle - start_cycle));
    figure("spec_packets", real'(packet_index));
    figure("spec_packets_cut", real'(packets_cut));
    figure("cand_accepted", real'(cand.accepted));
    figure("records", real'(sink.records));
    figure("resets", real'(era));
    figure("write_bursts", real'(write_bursts));
    figure("read_bursts", real'(read_bursts));
    figure("write_slverr", real'(write_slverr));
    figure("read_slverr", real'(read_slverr));
    figure("reads_open_max", real'(reads_open_max));
    figure("w_before_aw", real'(w_before_aw));
    figure("switches_requested", real'(switches_requested));
    figure("switches_taken", real'(switches_taken));
    figure("refused_writes_tried", real'(refused_writes));
    figure("both_referenced_switches", real'(both_switches));
    figure("irq_services", real'(irq_services));
    figure("rec_stall_longest", real'(rec_stall_max));
    figure("cand_wait_longest", real'(cand_wait_max));
    $fwrite(start_fd, "E %0d\n", cycle);
    $fclose(spec_fd);
    $fclose(cand_fd);
    $fclose(apb_fd);
    $fclose(rec_fd);
    $fclose(dram_fd);
    $fclose(irq_fd);
    $fclose(reset_fd);
    $fclose(start_fd);
    $fclose(figures_fd);
    $finish;
  endtask

  initial begin
    rst_n = 1'b1;
    #1ns rst_n = 1'b0;

    if (!$value$plusargs("case_dir=%s", case_dir)) $fatal(1, "no +case_dir given");
    read_settings();
    watchdog = longint'(get("watchdog"));
    spec_fd = open_write("spec_log.txt");
    cand_fd = open_write("cand_log.txt");
    apb_fd = open_write("apb_log.txt");
    rec_fd = open_write("rec_log.txt");
    dram_fd = open_write("dram_log.txt");
    irq_fd = open_write("irq_log.txt");
    reset_fd = open_write("reset_log.txt");
    start_fd = open_write("start.txt");
    figures_fd = open_write("figures.txt");
    read_program();
    read_tables();

    spec.open_file({case_dir, "/spec.txt"});
    spec.keep_on_reset = 1'b1;
    cand.open_files(case_dir);
    cand.keep_on_reset = 1'b1;
    cand.catch_up = 1'b1;
    apb.open_log({case_dir, "/apb.txt"});
    sink.open_log({case_dir, "/records.txt"});
    sink.stall = get("sink_stall");
    sink.long_ppm = get("sink_long_ppm");
    sink.long_min = get("sink_long_min");
    sink.long_max = get("sink_long_max");
    dram.configure(get("lat_min"), get("lat_max"), get("reorder") != 0, get("interleave") != 0, get(
                   "ar_stall"), get("aw_stall"), get("w_stall"));
    dram.configure_traffic(get("tail_pct"), get("tail_max"), get("b_gap"), get("r_gap"), get(
                           "read_errors"), get("write_errors"));

    start_host(1'b1);
    repeat (4) @(posedge clk);
    #(CLOCK_HALF_PS / 2 * 1ps);
    rst_n = 1'b1;
    $fwrite(reset_fd, "X 1 %0d\n", cycle + 1);

    for (int i = 0; i < get("resets"); i++) begin
      while (start_cycle < 0 || cycle < start_cycle + get(
          $sformatf("reset_at_%0d", i)
      ))
      @(posedge clk);
      mid_reset(get($sformatf("reset_cycles_%0d", i)));
    end

    wait (host_finished);
    repeat (8) @(posedge clk);
    dut.u_hvf_top_chk.final_check(cand.era_accepted, sink.era_records);
    $display("testbench: %0d cycles, %0d packets, %0d candidates taken, %0d records, %0d resets",
             cycle, packet_index, cand.accepted, sink.records, era);
    finish_run();
  end

endmodule
