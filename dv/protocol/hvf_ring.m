const
  DEPTH: 2;
  LAST_SEQ: 5;
  NO_ROW: LAST_SEQ + 1;
  LAST_GEN: 1;
  WRITES: 2;
  BURSTS: 2;

type
  seq_t: 0..LAST_SEQ + 1;
  gen_t: 0..LAST_GEN;
  slot_t: 0..DEPTH - 1;
  write_t: 0..WRITES - 1;
  burst_t: 0..BURSTS - 1;

  job_phase_t: enum { JOB_IDLE, JOB_QUEUED, JOB_SPAN, JOB_BURSTS };
  burst_state_t: enum { BURST_FREE, BURST_WAIT, BURST_DONE };
  read_state_t: enum { READ_IDLE, READ_PENDING, READ_DATA };

  row_t: record
    seq: seq_t;
    gen: gen_t;
  end;

  -- rows first..last, of which only last is written and only when good
  pending_t: record
    first: seq_t;
    last: seq_t;
    good: boolean;
    gen: gen_t;
    landed: boolean;
    stale: boolean;
  end;

  job_t: record
    phase: job_phase_t;
    gen: gen_t;
    first: seq_t;
    last: seq_t;
    next_issue: seq_t;
    next_release: seq_t;
    stopped: boolean;
    gap: boolean;
    race: boolean;
    gen_drop: boolean;
    bad_data: boolean;
  end;

  burst_entry_t: record
    state: burst_state_t;
    row: seq_t;
    race: boolean;
    gen_drop: boolean;
    data_ok: boolean;
  end;

  -- the memory keeps only whether the row it read is the one requested
  read_t: record
    state: read_state_t;
    data_ok: boolean;
  end;

var
  -- ingest pointers
  expected: seq_t;
  issued: seq_t;
  committed: seq_t;
  oldest: seq_t;
  gen: gen_t;
  gen_start: seq_t;
  restart_seq: seq_t;

  row_buffer_full: boolean;
  row_buffer: pending_t;

  write_count: 0..WRITES;
  writes: array [write_t] of pending_t;

  -- the one table entry this beam can hold
  range_valid: boolean;
  range_first: seq_t;
  range_last: seq_t;

  dram: array [slot_t] of row_t;

  -- fetch
  job: job_t;
  rob: array [burst_t] of burst_entry_t;
  issue_ptr: burst_t;
  release_ptr: burst_t;

  memory: array [burst_t] of read_t;

function slot_of(s: seq_t): slot_t;
begin
  return s % DEPTH;
end;

procedure move_oldest(target: 0..LAST_SEQ + 1);
begin
  if target > oldest then
    oldest := target;
  endif;
  if range_valid & range_last < oldest then
    range_valid := false;
    undefine range_first;
    undefine range_last;
  endif;
end;

-- retiring an entry and moving oldest valid past it are one broadcast
procedure retire_range();
begin
  move_oldest(range_last + 1);
  range_valid := false;
  undefine range_first;
  undefine range_last;
end;

procedure record_range(first: seq_t; last: seq_t);
begin
  if range_valid then
    retire_range();
  endif;
  range_valid := true;
  range_first := first;
  range_last := last;
  move_oldest(oldest);
end;

procedure finish_job();
begin
  assert !(job.bad_data & !job.gap & !job.race & !job.gen_drop)
    "row used unflagged but it is not the requested row";
  assert (job.gap | job.race | job.gen_drop) | job.next_release = job.last + 1
    "unflagged job ended without every row";
  undefine job;
  job.phase := JOB_IDLE;
end;

procedure restart(s: seq_t; good: boolean);
begin
  gen := gen + 1;
  gen_start := s;
  expected := s + 1;
  issued := s;
  committed := s;
  oldest := s;
  range_valid := false;
  undefine range_first;
  undefine range_last;
  undefine restart_seq;
  for i: write_t do
    if i < write_count then
      writes[i].stale := true;
    endif;
  endfor;
  row_buffer_full := true;
  row_buffer.first := s;
  row_buffer.last := s;
  row_buffer.good := good;
  row_buffer.gen := gen;
  row_buffer.landed := false;
  row_buffer.stale := false;
end;

procedure reset_block();
begin
  expected := 0;
  issued := 0;
  committed := 0;
  oldest := 0;
  gen := 0;
  gen_start := 0;
  undefine restart_seq;
  row_buffer_full := false;
  undefine row_buffer;
  write_count := 0;
  undefine writes;
  range_valid := false;
  undefine range_first;
  undefine range_last;
  for s: slot_t do
    dram[s].seq := NO_ROW;
    dram[s].gen := 0;
  endfor;
  undefine job;
  job.phase := JOB_IDLE;
  for b: burst_t do
    undefine rob[b];
    rob[b].state := BURST_FREE;
    undefine memory[b];
    memory[b].state := READ_IDLE;
  endfor;
  issue_ptr := 0;
  release_ptr := 0;
end;

startstate "reset"
begin
  reset_block();
end;

-- the model runs out of sequence numbers here, so it starts over as after a
-- block reset instead of stopping, to keep deadlock detection meaningful
rule "end of sequence space"
  expected = LAST_SEQ + 1 & job.phase = JOB_IDLE & !row_buffer_full
  & write_count = 0
==>
begin
  reset_block();
end;

-- packets
ruleset s: 0..LAST_SEQ; good: boolean do
  rule "packet in window"
    !row_buffer_full & s >= expected & s < expected + DEPTH
  ==>
  begin
    row_buffer_full := true;
    row_buffer.first := expected;
    row_buffer.last := s;
    row_buffer.good := good;
    row_buffer.gen := gen;
    row_buffer.landed := false;
    row_buffer.stale := false;
    expected := s + 1;
    undefine restart_seq;
  end;

  -- a backward step or a jump of a depth or more restarts the beam only when
  -- the next packet follows it; the model jumps back to zero or a depth ahead
  rule "packet out of window"
    !row_buffer_full & gen < LAST_GEN & (s < expected | s >= expected + DEPTH)
    & (s = 0 | s = expected + DEPTH
       | (!isundefined(restart_seq) & s = restart_seq + 1))
  ==>
  begin
    if !isundefined(restart_seq) & s = restart_seq + 1 then
      restart(s, good);
    else
      restart_seq := s;
    endif;
  end;
end;

rule "generation bump"
  gen < LAST_GEN
==>
begin
  gen := gen + 1;
  gen_start := expected;
  move_oldest(expected);
end;

rule "another beam takes the range entry"
  range_valid
==>
begin
  retire_range();
end;

-- write path
-- a row waits for the response of the row a depth earlier, and for every write
-- of an older generation, because the memory may apply writes to one slot in
-- any order
rule "start row write"
  row_buffer_full & write_count < WRITES
  & row_buffer.last < committed + DEPTH
  & forall i: write_t do i >= write_count | writes[i].gen = row_buffer.gen endforall
==>
begin
  if !row_buffer.good then
    record_range(row_buffer.first, row_buffer.last);
  elsif row_buffer.first < row_buffer.last then
    record_range(row_buffer.first, row_buffer.last - 1);
  endif;
  issued := row_buffer.last + 1;
  if issued >= DEPTH then
    move_oldest(issued - DEPTH);
  endif;
  writes[write_count] := row_buffer;
  writes[write_count].landed := !row_buffer.good;
  write_count := write_count + 1;
  row_buffer_full := false;
  undefine row_buffer;
end;

ruleset i: write_t do
  rule "write lands"
    i < write_count & writes[i].good & !writes[i].landed
  ==>
  begin
    dram[slot_of(writes[i].last)].seq := writes[i].last;
    dram[slot_of(writes[i].last)].gen := writes[i].gen;
    writes[i].landed := true;
  end;
end;

ruleset slave_error: boolean do
  rule "write response"
    write_count > 0 & writes[0].landed & (!slave_error | writes[0].good)
  ==>
  var head: pending_t;
  begin
    head := writes[0];
    for i: write_t do
      if i + 1 < write_count then
        writes[i] := writes[i + 1];
      endif;
    endfor;
    write_count := write_count - 1;
    undefine writes[write_count];
    if !head.stale then
      if slave_error then
        record_range(head.last, head.last);
      endif;
      committed := head.last + 1;
    endif;
  end;
end;

-- candidates and dispatch
-- intake drops (EXPIRED, FUTURE, GENERATION) never reach the ring and are left out
ruleset first: 0..LAST_SEQ - 1 do
  rule "admit"
    job.phase = JOB_IDLE
    & first >= oldest & first >= gen_start & first + 1 <= committed + DEPTH
  ==>
  begin
    job.phase := JOB_QUEUED;
    job.gen := gen;
    job.first := first;
    job.last := first + 1;
    job.stopped := false;
    job.gap := false;
    job.race := false;
    job.gen_drop := false;
    job.bad_data := false;
  end;
end;

rule "drop from queue"
  job.phase = JOB_QUEUED
  & (job.gen != gen | job.first < gen_start | job.first < oldest)
==>
begin
  undefine job;
  job.phase := JOB_IDLE;
end;

rule "dispatch"
  job.phase = JOB_QUEUED & job.gen = gen & job.first >= gen_start
  & job.first >= oldest & job.last < committed
==>
begin
  job.phase := JOB_SPAN;
end;

rule "span check"
  job.phase = JOB_SPAN
==>
begin
  if job.gen != gen then
    job.gen_drop := true;
    finish_job();
  elsif job.first < oldest
        | (range_valid & range_first <= job.last & range_last >= job.first) then
    job.gap := true;
    finish_job();
  else
    job.phase := JOB_BURSTS;
    job.next_issue := job.first;
    job.next_release := job.first;
  endif;
end;

-- read bursts, one row each
rule "burst issue"
  job.phase = JOB_BURSTS & !job.stopped & job.next_issue <= job.last
  & rob[issue_ptr].state = BURST_FREE
==>
begin
  if job.gen != gen then
    job.gen_drop := true;
    job.stopped := true;
  elsif job.next_issue < oldest | job.next_issue >= committed then
    job.race := true;
    job.stopped := true;
  else
    memory[issue_ptr].state := READ_PENDING;
    rob[issue_ptr].state := BURST_WAIT;
    rob[issue_ptr].row := job.next_issue;
    rob[issue_ptr].race := false;
    rob[issue_ptr].gen_drop := false;
    issue_ptr := (issue_ptr + 1) % BURSTS;
    job.next_issue := job.next_issue + 1;
  endif;
end;

ruleset b: burst_t do
  rule "memory reads row"
    memory[b].state = READ_PENDING
  ==>
  begin
    memory[b].data_ok := dram[slot_of(rob[b].row)].seq = rob[b].row
                         & dram[slot_of(rob[b].row)].gen = job.gen;
    memory[b].state := READ_DATA;
  end;

  rule "last beat returns"
    memory[b].state = READ_DATA
  ==>
  begin
    assert rob[b].state = BURST_WAIT "read data for a burst that is not outstanding";
    rob[b].data_ok := memory[b].data_ok;
    if job.gen != gen then
      rob[b].gen_drop := true;
    elsif issued > rob[b].row + DEPTH | rob[b].row < oldest then
      rob[b].race := true;
    endif;
    rob[b].state := BURST_DONE;
    undefine memory[b];
    memory[b].state := READ_IDLE;
  end;
end;

rule "release burst"
  rob[release_ptr].state = BURST_DONE
==>
begin
  assert job.phase = JOB_BURSTS & rob[release_ptr].row = job.next_release
    "burst released out of order";
  if !rob[release_ptr].race & !rob[release_ptr].gen_drop
     & !rob[release_ptr].data_ok then
    job.bad_data := true;
  endif;
  job.race := job.race | rob[release_ptr].race;
  job.gen_drop := job.gen_drop | rob[release_ptr].gen_drop;
  job.next_release := job.next_release + 1;
  undefine rob[release_ptr];
  rob[release_ptr].state := BURST_FREE;
  release_ptr := (release_ptr + 1) % BURSTS;
end;

rule "job end"
  job.phase = JOB_BURSTS & job.next_release = job.next_issue
  & (job.stopped | job.next_issue > job.last)
==>
begin
  finish_job();
end;

invariant "pointer order"
  committed <= issued & issued <= expected;

invariant "no burst without a job"
  job.phase = JOB_BURSTS
  | forall b: burst_t do rob[b].state = BURST_FREE endforall;

liveness "job completes and writes drain"
  job.phase = JOB_IDLE & !row_buffer_full & write_count = 0;

cover "clean row released"
  rob[release_ptr].state = BURST_DONE & rob[release_ptr].data_ok
  & !rob[release_ptr].race & !rob[release_ptr].gen_drop;

cover "overwritten row caught at return"
  exists b: burst_t do
    rob[b].state = BURST_DONE & rob[b].race & !rob[b].data_ok
  endexists;

cover "stale generation caught at return"
  exists b: burst_t do rob[b].state = BURST_DONE & rob[b].gen_drop endexists;

cover "burst refused at issue"
  job.phase = JOB_BURSTS & job.stopped & job.race;

cover "span meets an invalid range"
  job.phase = JOB_SPAN & range_valid
  & range_first <= job.last & range_last >= job.first;

cover "restart with writes outstanding"
  exists i: write_t do i < write_count & writes[i].stale endexists;

cover "returns out of order"
  rob[release_ptr].state = BURST_WAIT
  & rob[(release_ptr + 1) % BURSTS].state = BURST_DONE;
