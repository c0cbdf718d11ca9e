module tb_hvf_delay;

  `include "hvf_params.vh"
  `include "hvf_defs.vh"

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int MAX_JOBS = 64;

  logic                                clk = 1'b0;
  logic                                rst_n = 1'b1;

  logic                                cnd_job_valid = 1'b0;
  logic                                cnd_job_ready;
  logic [               HVF_JOB_W-1:0] cnd_job = '0;
  logic                                cnd_job_stale = 1'b0;
  logic                                ing_bc_valid = 1'b0;
  logic [              HVF_BEAM_W-1:0] ing_bc_beam = '0;
  logic [               HVF_GEN_W-1:0] ing_bc_gen = '0;
  logic                                cfg_gen_bump = 1'b0;
  logic [              2*HVF_BP_W-1:0] cfg_bank_param;
  logic [2*HVF_SB_MAX*HVF_SCALE_W-1:0] cfg_bank_scale;
  logic                                dly_const_rd_en;
  logic                                dly_const_rd_bank;
  logic [                HVF_CH_W-3:0] dly_const_rd_addr;
  logic [           4*HVF_CONST_W-1:0] cfg_const_rd_data;
  logic                                int_dly_rd_en = 1'b0;
  logic                                int_dly_rd_slot = 1'b0;
  logic [             HVF_GROUP_W-1:0] int_dly_rd_group = '0;
  logic [             HVF_DWORD_W-1:0] dly_rd_data;
  logic                                int_slot_free = 1'b0;
  logic                                int_slot_free_id = 1'b0;
  logic [             2*HVF_JOB_W-1:0] dly_slot_job;
  logic [                         1:0] dly_slot_stale;
  logic                                dly_span_valid;
  logic                                dly_span_ready = 1'b0;
  logic                                dly_span_slot;
  logic [                HVF_SB_W-1:0] dly_span_sb;
  logic [            HVF_ROWOFF_W-1:0] dly_span_first;
  logic [            HVF_ROWOFF_W-1:0] dly_span_last;
  logic [             HVF_FLAGS_W-1:0] dly_span_flags;
  logic                                dly_span_sb_last;
  logic [               HVF_WIN_W-1:0] dly_span_tail;
  logic [               HVF_JOB_W-1:0] dly_span_job;

  localparam int CLOCK_PERIOD = 10;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  hvf_delay dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cnd_job_valid    (cnd_job_valid),
      .cnd_job_ready    (cnd_job_ready),
      .cnd_job          (cnd_job),
      .cnd_job_stale    (cnd_job_stale),
      .ing_bc_valid     (ing_bc_valid),
      .ing_bc_beam      (ing_bc_beam),
      .ing_bc_gen       (ing_bc_gen),
      .cfg_gen_bump     (cfg_gen_bump),
      .cfg_bank_param   (cfg_bank_param),
      .cfg_bank_scale   (cfg_bank_scale),
      .dly_const_rd_en  (dly_const_rd_en),
      .dly_const_rd_bank(dly_const_rd_bank),
      .dly_const_rd_addr(dly_const_rd_addr),
      .cfg_const_rd_data(cfg_const_rd_data),
      .int_dly_rd_en    (int_dly_rd_en),
      .int_dly_rd_slot  (int_dly_rd_slot),
      .int_dly_rd_group (int_dly_rd_group),
      .dly_rd_data      (dly_rd_data),
      .int_slot_free    (int_slot_free),
      .int_slot_free_id (int_slot_free_id),
      .dly_slot_job     (dly_slot_job),
      .dly_slot_stale   (dly_slot_stale),
      .dly_span_valid   (dly_span_valid),
      .dly_span_ready   (dly_span_ready),
      .dly_span_slot    (dly_span_slot),
      .dly_span_sb      (dly_span_sb),
      .dly_span_first   (dly_span_first),
      .dly_span_last    (dly_span_last),
      .dly_span_flags   (dly_span_flags),
      .dly_span_sb_last (dly_span_sb_last),
      .dly_span_tail    (dly_span_tail),
      .dly_span_job     (dly_span_job)
  );

  int errors = 0;
  int cycle = 0;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  // banks: tables and parameters
  logic [HVF_CONST_W-1:0] const_tbl[2][HVF_CH_MAX];
  int bank_subbands[2];
  int bank_sbch[2];
  int bank_cmax[2];
  int bank_epoch[2];

  function automatic logic [HVF_BP_W-1:0] bank_bundle(input int bank);
    logic [HVF_BP_W-1:0] bundle;
    bundle = '0;
    bundle[HVF_BP_VALID_LSB] = 1'b1;
    bundle[HVF_BP_EPOCH_LSB+:HVF_EPOCH_W] = HVF_EPOCH_W'(bank_epoch[bank]);
    bundle[HVF_BP_CHANNELS_LSB+:HVF_CHCNT_W] = HVF_CHCNT_W'(bank_subbands[bank] * bank_sbch[bank]);
    bundle[HVF_BP_SUBBANDS_LSB+:HVF_SBCNT_W] = HVF_SBCNT_W'(bank_subbands[bank]);
    bundle[HVF_BP_SBCH_LSB+:HVF_SBCH_W] = HVF_SBCH_W'(bank_sbch[bank]);
    bundle[HVF_BP_CMAX_LSB+:HVF_CONST_W] = HVF_CONST_W'(bank_cmax[bank]);
    return bundle;
  endfunction

  logic [HVF_BP_W-1:0] bank_param_q[2];
  assign cfg_bank_param = {bank_param_q[1], bank_param_q[0]};

  // SCALE tables, bank-major
  int bank_scale[2][HVF_SB_MAX];

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int j = 0; j < HVF_SB_MAX; j++) begin
        cfg_bank_scale[(b*HVF_SB_MAX+j)*HVF_SCALE_W+:HVF_SCALE_W] = HVF_SCALE_W'(bank_scale[b][j]);
      end
    end
  end

  function automatic int tail_rows(input int tail, input int scale);
    longint unsigned product;
    product = longint'(tail) * longint'(scale);
    return int'((product + 65535) / 65536);
  endfunction

  // table read port, HVF_TBL_LAT cycles
  logic tbl_en_q  [HVF_TBL_LAT];
  logic tbl_bank_q[HVF_TBL_LAT];
  int   tbl_addr_q[HVF_TBL_LAT];

  always @(posedge clk) begin
    tbl_en_q[0]   <= dly_const_rd_en;
    tbl_bank_q[0] <= dly_const_rd_bank;
    tbl_addr_q[0] <= int'(dly_const_rd_addr);
    for (int i = 1; i < HVF_TBL_LAT; i++) begin
      tbl_en_q[i]   <= tbl_en_q[i-1];
      tbl_bank_q[i] <= tbl_bank_q[i-1];
      tbl_addr_q[i] <= tbl_addr_q[i-1];
    end
    if (rst_n && dly_const_rd_en && (dly_const_rd_addr >= (HVF_CH_MAX / 4)))
      fail($sformatf("constant read beyond the table, quad %0d", dly_const_rd_addr));
  end

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      if (tbl_en_q[HVF_TBL_LAT-1] === 1'b1)
        cfg_const_rd_data[i*HVF_CONST_W+:HVF_CONST_W] =
            const_tbl[tbl_bank_q[HVF_TBL_LAT-1]][4*tbl_addr_q[HVF_TBL_LAT-1]+i];
      else cfg_const_rd_data[i*HVF_CONST_W+:HVF_CONST_W] = 'x;
    end
  end

  // reference delays: whole rows, and 1/256 rows for linear mode
  function automatic longint unsigned raw_delay(input int m, input int c);
    longint unsigned product;
    product = longint'(m) * longint'(c) + (64'd1 << (HVF_CONST_FRAC - 1));
    return product >> HVF_CONST_FRAC;
  endfunction

  function automatic longint unsigned raw_delay8(input int m, input int c);
    longint unsigned product;
    product = longint'(m) * longint'(c) + (64'd1 << (HVF_CONST_FRAC - HVF_DFRAC_W - 1));
    return product >> (HVF_CONST_FRAC - HVF_DFRAC_W);
  endfunction

  function automatic logic [HVF_DENTRY_W-1:0] entry(input longint unsigned rows,
                                                    input longint unsigned frac);
    logic [HVF_DENTRY_W-1:0] packed_entry;
    packed_entry = '0;
    packed_entry[HVF_DENT_ROWS_LSB+:HVF_DELAY_W] = HVF_DELAY_W'(rows);
    packed_entry[HVF_DENT_FRAC_LSB+:HVF_DFRAC_W] = HVF_DFRAC_W'(frac);
    return packed_entry;
  endfunction

  // jobs in flight
  typedef struct {
    logic [HVF_JOB_W-1:0] desc;
    int bank;
    int m;
    bit linear;
    int dmax;
    longint d8max;
    int rows_before;
    int rows_after;
    int tail;
    int tails[HVF_SB_MAX];
    int subbands;
    int sbch;
    int slot;
    int spans;
    bit stale_in;
    longint offered;
    bit freed;
  } job_t;

  job_t to_send[$];
  job_t accepted[$];
  int sent_jobs = 0;
  int checked_spans = 0;
  int checked_words = 0;
  int linear_words = 0;
  int linear_spans = 0;
  int linear_clipped_spans = 0;
  bit fractions_seen[256];
  int clipped_spans = 0;
  int jobs_done = 0;

  // generations as broadcast, and every broadcast with the edge that drove it
  typedef struct {
    longint t;
    int beam;
    int gen;
  } broadcast_t;

  int beam_gen[HVF_BEAMS];
  broadcast_t bc_log[$];
  broadcast_t bc_pending[$];
  int bc_percent = 0;
  int bump_permille = 0;
  int bump_pending = 0;
  int stale_in_percent = 0;

  function automatic job_t make_job(input int bank, input int m, input logic [31:0] seq,
                                    input int on, input int pre, input int post, input int guard,
                                    input int beam, input bit linear = 0, input int tail = 0);
    job_t job;
    logic [HVF_WENT_W-1:0] win;
    logic [31:0] last;
    int tail_max;
    job.bank = bank;
    job.m = m;
    job.linear = linear;
    job.d8max = raw_delay8(m, bank_cmax[bank]);
    job.dmax = linear ? int'(job.d8max >> HVF_DFRAC_W) : int'(raw_delay(m, bank_cmax[bank]));
    job.rows_before = pre + guard;
    job.rows_after = on + int'(linear) + guard + post - 1;
    job.tail = tail;
    tail_max = 0;
    for (int j = 0; j < HVF_SB_MAX; j++) begin
      job.tails[j] = tail_rows(tail, bank_scale[bank][j]);
      if (j < bank_subbands[bank] && job.tails[j] > tail_max) tail_max = job.tails[j];
    end
    job.subbands = bank_subbands[bank];
    job.sbch = bank_sbch[bank];
    job.slot = -1;
    job.spans = 0;
    job.stale_in = ($urandom % 100) < stale_in_percent;
    job.offered = -1;
    job.freed = 0;
    win = '0;
    win[HVF_WENT_ON_LSB+:HVF_WIN_W] = HVF_WIN_W'(on);
    win[HVF_WENT_PRE_LSB+:HVF_WIN_W] = HVF_WIN_W'(pre);
    win[HVF_WENT_POST_LSB+:HVF_WIN_W] = HVF_WIN_W'(post);
    win[HVF_WENT_GUARD_LSB+:HVF_GUARD_W] = HVF_GUARD_W'(guard);
    win[HVF_WENT_TAIL_LSB+:HVF_WIN_W] = HVF_WIN_W'(tail);
    last = seq + 32'(job.dmax) + 32'(job.rows_after) + 32'(tail_max);
    job.desc = '0;
    job.desc[HVF_JOB_BEAM_LSB+:HVF_JOB_BEAM_W] = HVF_JOB_BEAM_W'(beam);
    job.desc[HVF_JOB_SEQ_LSB+:HVF_SEQ_W] = seq;
    job.desc[HVF_JOB_DM_LSB+:HVF_DM_W] = HVF_DM_W'(m);
    job.desc[HVF_JOB_WCODE_LSB+:HVF_WCODE_W] = HVF_WCODE_W'($urandom_range(0, 15));
    job.desc[HVF_JOB_TAG_LSB+:HVF_TAG_W] = HVF_TAG_W'($urandom);
    job.desc[HVF_JOB_SNR_LSB+:HVF_SNR_W] = HVF_SNR_W'($urandom);
    job.desc[HVF_JOB_EPOCH_LSB+:HVF_EPOCH_W] = HVF_EPOCH_W'(bank_epoch[bank]);
    job.desc[HVF_JOB_BANK_LSB] = 1'(bank);
    job.desc[HVF_JOB_GEN_LSB+:HVF_GEN_W] = HVF_GEN_W'(beam_gen[beam]);
    job.desc[HVF_JOB_WIN_LSB+:HVF_WENT_W] = win;
    job.desc[HVF_JOB_FIRST_LSB+:HVF_SEQ_W] = seq - 32'(job.rows_before);
    job.desc[HVF_JOB_LAST_LSB+:HVF_SEQ_W] = last;
    job.desc[HVF_JOB_REF_LSB] = 1'b1;
    job.desc[HVF_JOB_DMODE_LSB] = linear;
    return job;
  endfunction

  // delay entry of a channel, clipped to D (nearest) or D8 (linear)
  function automatic logic [HVF_DENTRY_W-1:0] job_entry(input job_t job, input int channel,
                                                        output bit clipped);
    longint unsigned raw;
    if (job.linear) begin
      raw = raw_delay8(job.m, int'(const_tbl[job.bank][channel]));
      clipped = raw > job.d8max;
      if (clipped) raw = job.d8max;
      return entry(raw >> HVF_DFRAC_W, raw % 256);
    end
    raw = raw_delay(job.m, int'(const_tbl[job.bank][channel]));
    clipped = raw > longint'(job.dmax);
    return entry(clipped ? job.dmax : raw, 0);
  endfunction

  function automatic int job_delay(input job_t job, input int channel, output bit clipped);
    logic [HVF_DENTRY_W-1:0] value;
    value = job_entry(job, channel, clipped);
    return int'(value[HVF_DENT_ROWS_LSB+:HVF_DELAY_W]);
  endfunction

  // job source
  int valid_percent = 100;

  always @(posedge clk) begin
    if (!rst_n) begin
      cnd_job_valid <= 1'b0;
    end else begin
      if (cnd_job_valid && cnd_job_ready) begin
        job_t job;
        job = to_send.pop_front();
        if (job.desc !== cnd_job) fail("job source out of step");
        accepted.push_back(job);
        sent_jobs++;
      end
      if (!cnd_job_valid || cnd_job_ready) begin
        if (to_send.size() > 0 && ($urandom % 100) < valid_percent) begin
          cnd_job_valid <= 1'b1;
          cnd_job       <= to_send[0].desc;
          cnd_job_stale <= to_send[0].stale_in;
          to_send[0].offered = $time;
        end else begin
          cnd_job_valid <= 1'b0;
        end
      end
    end
  end

  // span sink
  int ready_percent = 100;
  int slot_owner[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      dly_span_ready <= 1'b0;
    end else begin
      dly_span_ready <= ($urandom % 100) < ready_percent;
      if (dly_span_valid && dly_span_ready) check_span();
    end
  end

  task automatic check_span();
    int index;
    int sb;
    int dmin;
    int dmax;
    bit table_flag;
    logic [HVF_FLAGS_W-1:0] flags;
    logic [HVF_ROWOFF_W-1:0] first;
    logic [HVF_ROWOFF_W-1:0] last;
    index = -1;
    for (int i = 0; i < accepted.size(); i++) begin
      if (accepted[i].spans < accepted[i].subbands) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      fail("span with no job waiting for one");
      return;
    end
    sb = accepted[index].spans;
    if (accepted[index].slot < 0) begin
      if (slot_owner[dly_span_slot] >= 0)
        fail($sformatf("job %0d given slot %0d that is not free", index, dly_span_slot));
      accepted[index].slot = int'(dly_span_slot);
      slot_owner[dly_span_slot] = 1;
    end
    if (int'(dly_span_slot) != accepted[index].slot)
      fail($sformatf("span slot %0d, job holds slot %0d", dly_span_slot, accepted[index].slot));
    if (int'(dly_span_sb) != sb) fail($sformatf("span subband %0d, expected %0d", dly_span_sb, sb));
    if (dly_span_sb_last !== (sb == accepted[index].subbands - 1))
      fail($sformatf(
           "sb_last %b on subband %0d of %0d", dly_span_sb_last, sb, accepted[index].subbands));
    if (dly_span_job !== accepted[index].desc) fail("span descriptor differs from the job");
    if (dly_slot_job[dly_span_slot*HVF_JOB_W+:HVF_JOB_W] !== accepted[index].desc)
      fail("slot descriptor differs from the job");
    dmin = 1 << 30;
    dmax = -1;
    table_flag = 0;
    for (int k = sb * accepted[index].sbch; k < (sb + 1) * accepted[index].sbch; k++) begin
      bit clipped;
      int d;
      d = job_delay(accepted[index], k, clipped);
      table_flag |= clipped;
      if (d < dmin) dmin = d;
      if (d > dmax) dmax = d;
    end
    first = HVF_ROWOFF_W'(dmin - accepted[index].rows_before);
    last = HVF_ROWOFF_W'(dmax + accepted[index].rows_after + accepted[index].tails[sb]);
    flags = '0;
    flags[HVF_FLAG_TABLE] = table_flag;
    if (dly_span_first !== first || dly_span_last !== last)
      fail($sformatf(
           "job %0d subband %0d span %0d..%0d, expected %0d..%0d",
           index,
           sb,
           $signed(
               dly_span_first
           ),
           $signed(
               dly_span_last
           ),
           $signed(
               first
           ),
           $signed(
               last
           )
           ));
    if (dly_span_flags !== flags)
      fail($sformatf("job %0d subband %0d flags %b, expected %b", index, sb, dly_span_flags, flags
           ));
    if (dly_span_tail !== HVF_WIN_W'(accepted[index].tails[sb]))
      fail($sformatf(
           "job %0d subband %0d tail %0d, expected %0d (TAIL %0d)",
           index,
           sb,
           dly_span_tail,
           accepted[index].tails[sb],
           accepted[index].tail
           ));
    note_tail(accepted[index], sb);
    clipped_spans += table_flag;
    if (accepted[index].linear) begin
      linear_spans++;
      linear_clipped_spans += table_flag;
    end
    accepted[index].spans++;
    checked_spans++;
  endtask

  // tail cases seen on checked spans
  int tail_spans = 0;
  int tail_linear_spans = 0;
  int tail_full_spans = 0;
  int tail_zero_scale_spans = 0;
  int tail_round_up_spans = 0;
  int tail_widest_spans = 0;

  task automatic note_tail(input job_t job, input int sb);
    longint unsigned product;
    int on;
    on = int'(job.desc[HVF_JOB_WIN_LSB+HVF_WENT_ON_LSB+:HVF_WIN_W]);
    product = longint'(job.tail) * longint'(bank_scale[job.bank][sb]);
    if (job.tail == 0) return;
    if (job.tails[sb] > 0) tail_spans++;
    if (job.tails[sb] > 0 && job.linear) tail_linear_spans++;
    if (bank_scale[job.bank][sb] == 32'h10000) tail_full_spans++;
    if (bank_scale[job.bank][sb] == 0) tail_zero_scale_spans++;
    if (product % 65536 == 1 && product > 65536) tail_round_up_spans++;
    if (on + job.tail == HVF_WIN_MAX && job.tails[sb] > 0) tail_widest_spans++;
  endtask

  // integration model: reads each subband once its span is out, then frees the slot
  int   read_gap_percent = 20;
  int   free_delay_max = 20;
  int   rd_job = 0;
  int   rd_sb = 0;
  int   rd_group = 0;
  int   free_wait = -1;
  int   rd_issue_job;
  logic rd_check_q = 1'b0;
  int   rd_check_job;
  int   rd_check_group;

  always @(posedge clk) begin
    int_slot_free <= 1'b0;
    int_dly_rd_en <= 1'b0;
    if (!rst_n) begin
      rd_job <= 0;
      rd_sb <= 0;
      rd_group <= 0;
      free_wait <= -1;
      rd_check_q <= 1'b0;
    end else begin
      // read data of the previous cycle
      rd_check_q <= int_dly_rd_en;
      rd_check_job <= rd_issue_job;
      rd_check_group <= int'(int_dly_rd_group);
      if (rd_check_q) check_word(rd_check_job, rd_check_group);
      if (rd_job < accepted.size()) begin
        job_t job;
        int   groups_per_sb;
        job = accepted[rd_job];
        groups_per_sb = job.sbch / HVF_LANES;
        if (free_wait > 0) begin
          free_wait <= free_wait - 1;
        end else if (free_wait == 0) begin
          int_slot_free <= 1'b1;
          int_slot_free_id <= 1'(job.slot);
          slot_owner[job.slot]   = -1;
          accepted[rd_job].freed = 1;
          rd_job <= rd_job + 1;
          rd_sb <= 0;
          rd_group <= 0;
          free_wait <= -1;
          jobs_done++;
        end else if (rd_sb < job.spans && ($urandom % 100) >= read_gap_percent) begin
          int_dly_rd_en <= 1'b1;
          int_dly_rd_slot <= 1'(job.slot);
          int_dly_rd_group <= HVF_GROUP_W'(rd_sb * groups_per_sb + rd_group);
          rd_issue_job <= rd_job;
          if (rd_group == groups_per_sb - 1) begin
            rd_group <= 0;
            rd_sb <= rd_sb + 1;
            if (rd_sb == job.subbands - 1) free_wait <= $urandom_range(1, free_delay_max);
          end else begin
            rd_group <= rd_group + 1;
          end
        end
      end
    end
  end

  task automatic check_word(input int index, input int group);
    for (int i = 0; i < HVF_LANES; i++) begin
      bit clipped;
      logic [HVF_DENTRY_W-1:0] expected;
      logic [HVF_DENTRY_W-1:0] got;
      expected = job_entry(accepted[index], group * HVF_LANES + i, clipped);
      got = dly_rd_data[i*HVF_DENTRY_W+:HVF_DENTRY_W];
      if (got !== expected) begin
        fail($sformatf(
             "job %0d channel %0d delay %0d + %0d/256, expected %0d + %0d/256",
             index,
             group * HVF_LANES + i,
             got[HVF_DENT_ROWS_LSB+:HVF_DELAY_W],
             got[HVF_DENT_FRAC_LSB+:HVF_DFRAC_W],
             expected[HVF_DENT_ROWS_LSB+:HVF_DELAY_W],
             expected[HVF_DENT_FRAC_LSB+:HVF_DFRAC_W]
             ));
        break;
      end
      if (accepted[index].linear)
        fractions_seen[int'(expected[HVF_DENT_FRAC_LSB+:HVF_DFRAC_W])] = 1;
    end
    checked_words++;
    if (accepted[index].linear) linear_words++;
  endtask

  // ring broadcast: queued ones first, otherwise random ones when enabled, a tenth of them
  // moving the beam to its next generation
  always @(posedge clk) begin
    broadcast_t b;
    ing_bc_valid <= 1'b0;
    if (rst_n) begin
      if (bc_pending.size() > 0) begin
        b = bc_pending.pop_front();
      end else if (($urandom % 100) < bc_percent) begin
        b.beam = $urandom_range(0, 31);
        if ($urandom % 10 == 0) beam_gen[b.beam] = (beam_gen[b.beam] + 1) % 256;
        b.gen = beam_gen[b.beam];
      end else begin
        b.beam = -1;
      end
      if (b.beam >= 0) begin
        b.t = $time;
        bc_log.push_back(b);
        ing_bc_valid <= 1'b1;
        ing_bc_beam  <= HVF_BEAM_W'(b.beam);
        ing_bc_gen   <= HVF_GEN_W'(b.gen);
      end
    end
  end

  // bumps, logged as a broadcast of every beam (beam -1)
  always @(posedge clk) begin
    broadcast_t b;
    cfg_gen_bump <= 1'b0;
    if (rst_n && (bump_pending > 0 || ($urandom % 1000) < bump_permille)) begin
      if (bump_pending > 0) bump_pending--;
      b.t = $time;
      b.beam = -1;
      b.gen = 0;
      bc_log.push_back(b);
      cfg_gen_bump <= 1'b1;
    end
  end

  // two jobs in the slots and a third offered, none of them taken on
  task automatic hold_three_jobs(input logic [31:0] seq, input int beam0, input int beam1,
                                 input int beam2, output int first);
    first = accepted.size();
    valid_percent = 100;
    ready_percent = 0;
    set_bank(0, 4, HVF_LANES, 1 << 18, 0);
    to_send.push_back(make_job(0, 100, seq, 4, 4, 4, 0, beam0));
    to_send.push_back(make_job(0, 100, seq + 1000, 4, 4, 4, 0, beam1));
    to_send.push_back(make_job(0, 100, seq + 2000, 4, 4, 4, 0, beam2));
    while (accepted.size() < first + 2 || !cnd_job_valid) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  task automatic take_third_job(input int first);
    ready_percent = 100;
    while (accepted.size() < first + 3 || accepted[first+2].slot < 0) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic broadcast(input int beam, input int gen);
    broadcast_t b;
    b.beam = beam;
    b.gen  = gen;
    bc_pending.push_back(b);
  endtask

  // A broadcast driven at edge E is seen by the unit in the cycle that ends at E + 1 and shows
  // on the mark after that edge, so the value sampled at edge t holds the broadcasts driven
  // from the job's offer to t - 2 cycles.
  function automatic bit stale_model(input job_t job, input longint t);
    int beam;
    int gen;
    beam = int'(job.desc[HVF_JOB_BEAM_LSB+:HVF_BEAM_W]);
    gen  = int'(job.desc[HVF_JOB_GEN_LSB+:HVF_GEN_W]);
    if (job.stale_in) return 1'b1;
    for (int i = bc_log.size() - 1; i >= 0 && bc_log[i].t >= job.offered; i--) begin
      if (bc_log[i].t <= t - 2 * CLOCK_PERIOD &&
          (bc_log[i].beam == -1 || bc_log[i].beam == beam && bc_log[i].gen != gen))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // the mark of every job that holds a slot, the slot found from its descriptor after the take
  int stale_checks = 0;
  int stale_marked = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < accepted.size(); i++) begin
        if (accepted[i].freed) continue;
        if (accepted[i].slot < 0) begin
          for (int k = 0; k < 2; k++) begin
            if (slot_owner[k] < 0 && dly_slot_job[k*HVF_JOB_W+:HVF_JOB_W] === accepted[i].desc) begin
              accepted[i].slot = k;
              slot_owner[k] = 1;
            end
          end
        end
        if (accepted[i].slot >= 0) begin
          bit expected;
          expected = stale_model(accepted[i], $time);
          if (dly_slot_stale[accepted[i].slot] !== expected)
            fail($sformatf(
                 "job %0d slot %0d stale mark %b, expected %b",
                 i,
                 accepted[i].slot,
                 dly_slot_stale[accepted[i].slot],
                 expected
                 ));
          stale_checks++;
          stale_marked += int'(expected);
        end
      end
    end
  end

  // slots in use never exceed two
  always @(posedge clk) begin
    if (rst_n && (accepted.size() - jobs_done > 2))
      fail($sformatf("%0d jobs hold slots", accepted.size() - jobs_done));
  end

  // watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no progress after %0d cycles", cycle);
      $finish;
    end
  end

  // stimulus helpers
  task automatic set_bank(input int bank, input int subbands, input int sbch, input int cmax,
                          input int clip_percent);
    bank_subbands[bank] = subbands;
    bank_sbch[bank] = sbch;
    bank_cmax[bank] = cmax;
    bank_epoch[bank] = (bank_epoch[bank] % 255) + 1;
    for (int k = 0; k < HVF_CH_MAX; k++) begin
      int pick;
      pick = $urandom % 100;
      if (pick < clip_percent)
        const_tbl[bank][k] = HVF_CONST_W'($urandom_range(cmax, (1 << HVF_CONST_W) - 1));
      else if (pick < clip_percent + 3) const_tbl[bank][k] = HVF_CONST_W'(cmax);
      else if (pick < clip_percent + 6) const_tbl[bank][k] = '0;
      else const_tbl[bank][k] = HVF_CONST_W'($urandom_range(0, cmax));
    end
    bank_param_q[bank] = bank_bundle(bank);
  endtask

  int tail_percent = 0;

  task automatic random_layout(input int bank, input int cmax, input int clip_percent);
    int subbands;
    int sbch;
    do begin
      subbands = $urandom_range(4, HVF_SB_MAX);
      sbch = HVF_LANES * $urandom_range(1, HVF_SBCH_MAX / HVF_LANES);
    end while (subbands * sbch > HVF_CH_MAX);
    set_bank(bank, subbands, sbch, cmax, clip_percent);
    if (tail_percent > 0) random_scales(bank);
  endtask

  // scales from 0 to 1.0, the ends and the largest below 1.0 among them
  task automatic random_scales(input int bank);
    for (int j = 0; j < HVF_SB_MAX; j++) begin
      case ($urandom % 8)
        0: bank_scale[bank][j] = 0;
        1: bank_scale[bank][j] = 32'h10000;
        2: bank_scale[bank][j] = 32'hFFFF;
        default: bank_scale[bank][j] = $urandom_range(0, 32'h10000);
      endcase
    end
  endtask

  function automatic int window_max();
    return HVF_WIN_MAX;
  endfunction

  int linear_percent = 0;

  task automatic queue_job(input int bank, input int m, input int linear_choice = -1);
    bit linear;
    int on;
    int pre;
    int post;
    int guard;
    int tail;
    int beam;
    logic [31:0] seq;
    on = $urandom_range(1, window_max());
    pre = $urandom_range(0, window_max());
    post = $urandom_range((pre >= 2) ? 0 : 2 - pre, window_max());
    guard = $urandom_range(0, 1023);
    seq = ($urandom % 4 == 0) ? 32'hFFFF_FF00 + 32'($urandom_range(0, 511)) : 32'($urandom);
    linear = (linear_choice < 0) ? ($urandom % 100) < linear_percent : linear_choice != 0;
    if ($urandom % 8 == 0) on = 1;
    tail = 0;
    if (tail_percent > 0 && ($urandom % 100) < tail_percent) begin
      tail = ($urandom % 4 == 0) ? HVF_WIN_MAX - on : $urandom_range(0, HVF_WIN_MAX - on);
    end
    beam = $urandom_range(0, 31);
    to_send.push_back(make_job(bank, m, seq, on, pre, post, guard, beam, linear, tail));
  endtask

  // largest DM code whose D stays below 65,536 for this C_MAX
  function automatic int dm_limit(input int cmax);
    int m;
    m = 65535;
    while (m > 0 && raw_delay(m, cmax) >= 65536) m = m - 1;
    return m;
  endfunction

  // the same in linear mode, where D = D8 >> 8
  function automatic int dm_limit8(input int cmax);
    int m;
    m = 65535;
    while (m > 0 && (raw_delay8(m, cmax) >> HVF_DFRAC_W) >= 65536) m = m - 1;
    return m;
  endfunction

  function automatic int dm_limit_both(input int cmax);
    return (dm_limit8(cmax) < dm_limit(cmax)) ? dm_limit8(cmax) : dm_limit(cmax);
  endfunction

  // constants that give chosen d8 values at DM code 1: fractions 0, 1, 128 and 255 among random
  // ones, with the rounding edges at 2,047 and 2,048 above a multiple of 4,096
  task automatic set_bank_fractions(input int bank, input int subbands, input int sbch);
    int fractions[4] = '{0, 1, 128, 255};
    int largest;
    largest = 0;
    bank_subbands[bank] = subbands;
    bank_sbch[bank] = sbch;
    bank_epoch[bank] = (bank_epoch[bank] % 255) + 1;
    for (int k = 0; k < HVF_CH_MAX; k++) begin
      int d8;
      int c;
      d8 = 256 * $urandom_range(0, 14) + ((k % 8 < 4) ? fractions[k%4] : $urandom_range(0, 255));
      case ($urandom % 4)
        0: c = 4096 * d8;
        1: c = 4096 * d8 + 2047;
        2: c = (d8 > 0) ? 4096 * d8 - 2048 : 0;
        default: c = 4096 * d8 + $urandom_range(0, 2047);
      endcase
      const_tbl[bank][k] = HVF_CONST_W'(c);
      if (c > largest) largest = c;
    end
    bank_cmax[bank] = largest;
    bank_param_q[bank] = bank_bundle(bank);
  endtask

  // random layouts, handshakes and jobs, with DM codes that every mode in use admits
  task automatic random_phases(input int phases, input bit both_modes);
    for (int phase = 0; phase < phases; phase++) begin
      random_layout(0, $urandom_range(1, 1 << 20), $urandom_range(0, 5));
      random_layout(1, $urandom_range(1, (1 << HVF_CONST_W) - 1), $urandom_range(0, 5));
      valid_percent = $urandom_range(30, 100);
      ready_percent = $urandom_range(20, 100);
      read_gap_percent = $urandom_range(0, 60);
      free_delay_max = $urandom_range(1, 300);
      for (int i = 0; i < 6; i++) begin
        int bank;
        bank = $urandom_range(0, 1);
        queue_job(bank, $urandom_range(0, both_modes ? dm_limit_both(bank_cmax[bank]) :
                                              dm_limit(bank_cmax[bank])));
      end
      drain(200000);
    end
  endtask

  task automatic drain(input int limit);
    int waited;
    waited = 0;
    while ((to_send.size() > 0 || jobs_done < accepted.size() || cnd_job_valid) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail($sformatf("jobs not done after %0d cycles", limit));
  endtask

  task automatic reset_models();
    to_send.delete();
    accepted.delete();
    jobs_done = 0;
    slot_owner[0] = -1;
    slot_owner[1] = -1;
  endtask

  int busy_cycles;

  // constant reads of each job in a row, one quad per cycle from quad 0 to its last
  bit read_watch = 0;
  int read_first_cycle;
  int read_count;
  int read_runs = 0;

  always @(posedge clk) begin
    if (rst_n && read_watch && dly_const_rd_en) begin
      if (dly_const_rd_addr == '0) begin
        read_first_cycle = cycle;
        read_count = 0;
      end
      read_count++;
      if (int'(dly_const_rd_addr) == bank_subbands[dly_const_rd_bank] * bank_sbch[dly_const_rd_bank] / 4 - 1) begin
        if (cycle - read_first_cycle != read_count - 1)
          fail($sformatf(
               "%0d constant reads took %0d cycles", read_count, cycle - read_first_cycle + 1));
        read_runs++;
      end
    end
  end

  // jobs of both banks and modes, given once with tails and once without
  task automatic tail_rate_run(input bit with_tails, output int cycles);
    int start;
    start = cycle;
    for (int i = 0; i < 8; i++) begin
      int on;
      int m;
      int tail;
      logic [31:0] seq;
      on = 1 + (i * 7) % HVF_WIN_MAX;
      m = 500 + 97 * i;
      seq = 32'd20000 + 32'(100 * i);
      tail = with_tails ? HVF_WIN_MAX - on : 0;
      to_send.push_back(make_job(i % 2, m, seq, on, 2, 3, 1, i, (i / 2) % 2 == 1, tail));
    end
    drain(40000);
    cycles = cycle - start;
  endtask

  initial begin
    slot_owner[0] = -1;
    slot_owner[1] = -1;
    foreach (beam_gen[b]) beam_gen[b] = $urandom_range(0, 255);
    bank_epoch[0] = 0;
    bank_epoch[1] = 0;
    set_bank(0, 4, HVF_LANES, 1 << 18, 0);
    set_bank(1, 4, HVF_LANES, 1 << 18, 0);
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // DM 0 and the largest DM, constants up to C_MAX
    set_bank(0, HVF_SB_MAX, HVF_CH_MAX / HVF_SB_MAX, (1 << 20) - 1, 0);
    queue_job(0, 0);
    queue_job(0, dm_limit((1 << 20) - 1));
    queue_job(0, 65535);
    drain(20000);

    // clipping against a C_MAX below some constants
    set_bank(1, 4, HVF_CH_MAX / 4 > HVF_SBCH_MAX ? HVF_SBCH_MAX : HVF_CH_MAX / 4, 700000, 10);
    for (int i = 0; i < 4; i++) queue_job(1, $urandom_range(0, dm_limit(700000)));
    queue_job(1, dm_limit(700000));
    drain(40000);

    // linear mode at DM code 1: chosen fractions, rounding edges and on = 1, then DM 0 and the
    // largest DM of the table
    read_gap_percent = 20;
    free_delay_max   = 20;
    set_bank_fractions(0, 4, HVF_CH_MAX / 4 > HVF_SBCH_MAX ? HVF_SBCH_MAX : HVF_CH_MAX / 4);
    to_send.push_back(make_job(0, 1, 32'd7000, 1, 3, 2, 5, 3, 1'b1));
    to_send.push_back(make_job(0, 1, 32'd7000, 1, 0, 2, 0, 3, 1'b1));
    to_send.push_back(make_job(0, 1, 32'd7000, 1, 3, 2, 5, 3, 1'b0));
    queue_job(0, 1, 1);
    queue_job(0, 0, 1);
    queue_job(0, dm_limit8(bank_cmax[0]), 1);
    queue_job(0, $urandom_range(2, dm_limit8(bank_cmax[0])), 1);
    drain(40000);

    // linear TABLE clip: at DM code 1, C_MAX + 1 stays at D8 unclipped, while 1,001 x 4,096
    // clips in linear mode but not against the nearest D
    set_bank(1, 4, HVF_CH_MAX / 4 > HVF_SBCH_MAX ? HVF_SBCH_MAX : HVF_CH_MAX / 4, 1000 * 4096, 8);
    const_tbl[1][3] = HVF_CONST_W'(1000 * 4096 + 1);
    const_tbl[1][bank_sbch[1]+5] = HVF_CONST_W'(1001 * 4096);
    to_send.push_back(make_job(1, 1, 32'd9000, 1, 2, 2, 0, 4, 1'b1));
    to_send.push_back(make_job(1, 1, 32'd9000, 1, 2, 2, 0, 4, 1'b0));
    queue_job(1, dm_limit8(1000 * 4096), 1);
    queue_job(1, dm_limit(1000 * 4096), 0);
    for (int i = 0; i < 3; i++) queue_job(1, $urandom_range(0, dm_limit8(1000 * 4096)), 1);
    drain(40000);

    // back-to-back short jobs on four wide subbands, slots freed at once
    set_bank(0, 4, HVF_CH_MAX / 4 > HVF_SBCH_MAX ? HVF_SBCH_MAX : HVF_CH_MAX / 4, 1 << 19, 2);
    read_gap_percent = 0;
    free_delay_max = 1;
    busy_cycles = cycle;
    for (int i = 0; i < 8; i++) queue_job(0, $urandom_range(0, 2000));
    drain(40000);
    busy_cycles = cycle - busy_cycles;
    $display("FIGURE wide_subband_cycles_per_job %0d", busy_cycles / 8);

    // 256 generation changes of one beam while one of its jobs holds a slot and another waits
    // to be taken; a job of another beam sees only broadcasts of its own generation
    begin
      int first;
      int gen5;
      int gen6;
      read_gap_percent = 0;
      free_delay_max   = 1;
      hold_three_jobs(32'd5000, 5, 6, 5, first);
      if (cnd_job_ready !== 1'b0) fail("third job taken while both slots are busy");
      gen5 = beam_gen[5];
      gen6 = beam_gen[6];
      for (int n = 1; n <= 256; n++) begin
        broadcast(5, (gen5 + n) % 256);
        broadcast(6, gen6);
      end
      while (bc_pending.size() > 0) @(posedge clk);
      repeat (3) @(posedge clk);
      if (dly_slot_stale[accepted[first].slot] !== 1'b1)
        fail("job of beam 5 not marked after 256 generation changes");
      if (dly_slot_stale[accepted[first+1].slot] !== 1'b0)
        fail("job of beam 6 marked by changes of beam 5");
      take_third_job(first);
      if (dly_slot_stale[accepted[first+2].slot] !== 1'b1)
        fail("job of beam 5 offered during the changes not marked when taken");
      drain(20000);
    end

    // a bump marks the jobs of every beam, in a slot or waiting to be taken
    begin
      int first;
      hold_three_jobs(32'd8000, 7, 8, 9, first);
      if (dly_slot_stale !== 2'b00) fail("jobs marked before the bump");
      bump_pending = 1;
      while (bump_pending > 0) @(posedge clk);
      repeat (3) @(posedge clk);
      if (dly_slot_stale !== 2'b11) fail("jobs in both slots not marked by a bump");
      take_third_job(first);
      if (dly_slot_stale[accepted[first+2].slot] !== 1'b1)
        fail("job waiting during a bump not marked when taken");
      drain(20000);
    end

    // random layouts on both banks with backpressure everywhere, with broadcasts, bumps and
    // stale jobs from the candidate unit
    bc_percent = 40;
    bump_permille = 2;
    stale_in_percent = 10;
    random_phases(4, 1'b0);

    // the same in both delay modes
    linear_percent = 50;
    random_phases(3, 1'b1);
    linear_percent = 0;

    // tails: X_j at SCALE 0 and 1.0, at and beside the rounding edges, with TAIL 0 and at the
    // widest window, in both delay modes
    begin
      int scales[8];
      int half;
      int rest;
      half = HVF_WIN_MAX / 2;
      rest = HVF_WIN_MAX - half;
      scales = '{0, 32'h10000, 32'hAAAB, 32'hAAAA, 32'h8000, 1, 32'hFFFF, 32'h4000};
      valid_percent = 100;
      ready_percent = 70;
      read_gap_percent = 20;
      free_delay_max = 20;
      set_bank(0, 8, 2 * HVF_LANES, 1 << 19, 2);
      set_bank(1, 8, 2 * HVF_LANES, 3 << 18, 2);
      for (int j = 0; j < 8; j++) begin
        bank_scale[0][j] = scales[j];
        bank_scale[1][j] = scales[7-j];
      end
      for (int linear = 0; linear < 2; linear++) begin
        // 3 x 0xAAAB is 2 x 2^16 + 1 and rounds up to 3, 3 x 0xAAAA rounds up to 2
        to_send.push_back(make_job(0, 300, 32'd12000, 4, 3, 3, 2, 9, linear, 3));
        to_send.push_back(make_job(0, 300, 32'd12000, 4, 3, 3, 2, 9, linear, 4));
        to_send.push_back(make_job(0, 300, 32'd12000, 4, 3, 3, 2, 9, linear, 0));
        to_send.push_back(make_job(0, 300, 32'd12000, 1, 0, 2, 0, 9, linear, HVF_WIN_MAX - 1));
        to_send.push_back(make_job(1, 300, 32'd12000, 1, 0, 2, 0, 9, linear, HVF_WIN_MAX - 1));
        to_send.push_back(make_job(1, 411, 32'hFFFF_FFF0, half, 5, 0, 7, 10, linear, rest));
      end
      drain(40000);
      if (tail_full_spans == 0 || tail_zero_scale_spans == 0 || tail_round_up_spans == 0 ||
          tail_widest_spans == 0 || tail_linear_spans == 0)
        fail($sformatf(
             "tail cases: full %0d zero %0d round-up %0d widest %0d linear %0d",
             tail_full_spans,
             tail_zero_scale_spans,
             tail_round_up_spans,
             tail_widest_spans,
             tail_linear_spans
             ));
    end

    // back-to-back jobs of both banks with different scales: the tails cost no cycle
    begin
      int tailed_cycles;
      int plain_cycles;
      int runs;
      valid_percent = 100;
      ready_percent = 100;
      read_gap_percent = 0;
      free_delay_max = 1;
      set_bank(0, 4, HVF_CH_MAX / 4 > HVF_SBCH_MAX ? HVF_SBCH_MAX : HVF_CH_MAX / 4, 1 << 19, 2);
      set_bank(1, 4, HVF_CH_MAX / 4 > HVF_SBCH_MAX ? HVF_SBCH_MAX : HVF_CH_MAX / 4, 1 << 18, 2);
      read_watch = 1;
      runs = read_runs;
      tail_rate_run(1'b1, tailed_cycles);
      tail_rate_run(1'b0, plain_cycles);
      read_watch = 0;
      $display("FIGURE tail_cycles_per_job %0d", tailed_cycles / 8);
      if (tailed_cycles != plain_cycles)
        fail($sformatf(
             "8 jobs took %0d cycles with tails and %0d without", tailed_cycles, plain_cycles));
      if (read_runs - runs != 16)
        fail($sformatf("%0d of 16 jobs read their constants in one run", read_runs - runs));
    end

    // random tails and scales on random layouts, both delay modes
    tail_percent   = 70;
    linear_percent = 50;
    random_phases(3, 1'b1);
    linear_percent = 0;
    tail_percent = 0;

    // reset with jobs in flight, a job offered in the first cycle after it
    valid_percent = 100;
    ready_percent = 60;
    read_gap_percent = 30;
    free_delay_max = 50;
    set_bank(0, 4, HVF_LANES * 2, 1 << 19, 0);
    for (int i = 0; i < 4; i++) queue_job(0, $urandom_range(0, 30000));
    repeat (150) @(posedge clk);
    #1 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    reset_models();
    queue_job(0, 1234);
    queue_job(0, 0);
    #1 rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (cnd_job_ready !== 1'b1) fail("job not taken in the first cycle after reset");
    drain(20000);

    if (checked_spans < 60) fail($sformatf("only %0d spans checked", checked_spans));
    if (checked_words < 200) fail($sformatf("only %0d delay words checked", checked_words));
    if (clipped_spans == 0) fail("no clipped subband was seen");
    if (linear_clipped_spans == 0) fail("no clipped subband was seen in linear mode");
    if (linear_words < 50)
      fail($sformatf("only %0d delay words of linear jobs checked", linear_words));
    foreach (fractions_seen[f]) begin
      if ((f == 0 || f == 1 || f == 128 || f == 255) && !fractions_seen[f])
        fail($sformatf("fraction %0d never seen", f));
    end
    if (stale_marked == 0 || stale_marked == stale_checks)
      fail($sformatf("stale marks %0d of %0d checks, both values needed", stale_marked, stale_checks
           ));
    $display("stale mark checked %0d times, %0d of them set", stale_checks, stale_marked);
    $display("jobs %0d spans %0d words %0d clipped %0d", sent_jobs, checked_spans, checked_words,
             clipped_spans);
    $display("linear mode: spans %0d words %0d clipped %0d", linear_spans, linear_words,
             linear_clipped_spans);
    if (tail_spans < 100) fail($sformatf("only %0d spans with a tail checked", tail_spans));
    $display("tails: spans %0d linear %0d round-up %0d widest %0d", tail_spans, tail_linear_spans,
             tail_round_up_spans, tail_widest_spans);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
