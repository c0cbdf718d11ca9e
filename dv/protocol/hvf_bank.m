const
  JOBS: 3;
  EPOCHS: 4;

type
  bank_t: 0..1;
  job_t: 0..JOBS - 1;
  count_t: 0..JOBS;
  epoch_t: 0..EPOCHS - 1;

  stage_t: enum { STAGE_FREE, STAGE_INTAKE, STAGE_DECIDE, STAGE_QUEUED,
                  STAGE_DOWNSTREAM, STAGE_RECORD };
  apb_t: enum { APB_IDLE, APB_WRITE_0, APB_WRITE_1, APB_SWITCH };

  -- latched is the job's use of its bank's tables, has_ref the count it holds
  job_entry_t: record
    stage: stage_t;
    latched: boolean;
    has_ref: boolean;
    bank: bank_t;
    epoch: epoch_t;
  end;

var
  active: bank_t;
  active_valid: boolean;
  written: array [bank_t] of boolean;
  count: array [bank_t] of count_t;
  epoch: array [bank_t] of epoch_t;
  switch_pending: boolean;

  jobs: array [job_t] of job_entry_t;

  -- what the last cycle did, for the cover points only
  seen_switch_with_intake: boolean;
  seen_write_refused: boolean;
  seen_switch_refused_busy: boolean;
  seen_done_with_switch: boolean;

function references(b: bank_t): count_t;
var n: count_t;
begin
  n := 0;
  for j: job_t do
    if jobs[j].stage != STAGE_FREE & jobs[j].has_ref & jobs[j].bank = b then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function holders(b: bank_t): boolean;
begin
  return exists j: job_t do
    jobs[j].stage != STAGE_FREE & jobs[j].latched & jobs[j].bank = b
  endexists;
end;

procedure read_tables(j: job_t);
begin
  if jobs[j].latched then
    assert epoch[jobs[j].bank] = jobs[j].epoch "job reads tables of another epoch";
  endif;
end;

procedure free_job(j: job_t);
begin
  undefine jobs[j];
  jobs[j].stage := STAGE_FREE;
end;

startstate "reset"
begin
  active := 1;
  active_valid := false;
  for b: bank_t do
    written[b] := false;
    count[b] := 0;
    epoch[b] := 0;
  endfor;
  switch_pending := false;
  for j: job_t do
    free_job(j);
  endfor;
  seen_switch_with_intake := false;
  seen_write_refused := false;
  seen_switch_refused_busy := false;
  seen_done_with_switch := false;
end;

-- one clock cycle; go bit j lets job j advance or, in decide, be admitted
ruleset intake: boolean; apb: apb_t; retire: 0..JOBS; go: 0..(1 << JOBS) - 1 do
  rule "cycle"
    (!intake | exists j: job_t do jobs[j].stage = STAGE_FREE endexists)
    & (retire = JOBS | jobs[retire].stage = STAGE_RECORD)
  ==>
  var
    start_active: bank_t;
    start_valid: boolean;
    start_count: array [bank_t] of count_t;
    start_pending: boolean;
    slot: 0..JOBS;
    target: bank_t;
    b: bank_t;
  begin
    start_active := active;
    start_valid := active_valid;
    start_count := count;
    start_pending := switch_pending;
    seen_switch_with_intake := false;
    seen_write_refused := false;
    seen_switch_refused_busy := false;
    seen_done_with_switch := false;

    slot := JOBS;
    for j: job_t do
      if slot = JOBS & jobs[j].stage = STAGE_FREE then
        slot := j;
      endif;
    endfor;

    -- pipeline stages
    for j: job_t do
      switch jobs[j].stage
      case STAGE_INTAKE:
        read_tables(j);
        jobs[j].stage := STAGE_DECIDE;
      case STAGE_DECIDE:
        read_tables(j);
        if ((go >> j) & 1) = 1 then
          jobs[j].stage := STAGE_QUEUED;
        else
          jobs[j].stage := STAGE_RECORD;
        endif;
      case STAGE_QUEUED:
        if ((go >> j) & 1) = 1 then
          jobs[j].stage := STAGE_DOWNSTREAM;
        endif;
      case STAGE_DOWNSTREAM:
        read_tables(j);
        if ((go >> j) & 1) = 1 then
          jobs[j].stage := STAGE_RECORD;
        endif;
      endswitch;
    endfor;

    -- record retirement releases the reference
    if retire != JOBS then
      if jobs[retire].latched then
        assert epoch[jobs[retire].bank] = jobs[retire].epoch
          "record carries an epoch other than its tables";
      endif;
      if jobs[retire].has_ref then
        count[jobs[retire].bank] := count[jobs[retire].bank] - 1;
      endif;
      free_job(retire);
    endif;

    -- intake latches the bank active at the start of the cycle and takes its
    -- reference in the same cycle; with no valid bank it is dropped unreferenced
    if intake then
      if start_valid then
        jobs[slot].stage := STAGE_INTAKE;
        jobs[slot].latched := true;
        jobs[slot].has_ref := true;
        jobs[slot].bank := start_active;
        jobs[slot].epoch := epoch[start_active];
        count[start_active] := count[start_active] + 1;
      else
        jobs[slot].stage := STAGE_RECORD;
        jobs[slot].latched := false;
        jobs[slot].has_ref := false;
      endif;
    endif;

    -- switch-done once the old bank's registered count is zero
    if start_pending & start_count[1 - start_active] = 0 then
      switch_pending := false;
      if apb = APB_SWITCH then
        seen_done_with_switch := true;
      endif;
    endif;

    -- one APB access per cycle
    switch apb
    case APB_WRITE_0, APB_WRITE_1:
      if apb = APB_WRITE_0 then
        b := 0;
      else
        b := 1;
      endif;
      if (!start_valid | b != start_active) & start_count[b] = 0 then
        assert !holders(b) "table write reaches a bank a job references";
        written[b] := true;
      else
        seen_write_refused := true;
      endif;
    case APB_SWITCH:
      target := 1 - start_active;
      if written[target] & start_count[target] = 0 then
        assert !holders(target) "switch activates a bank a job references";
        if start_valid then
          epoch[target] := (epoch[start_active] + 1) % EPOCHS;
          switch_pending := true;
        else
          epoch[target] := 0;
        endif;
        active := target;
        active_valid := true;
        seen_switch_with_intake := intake;
      elsif start_count[target] != 0 & start_count[start_active] != 0 then
        seen_switch_refused_busy := true;
      endif;
    endswitch;
  end;
end;

invariant "reference counts match their holders"
  forall b: bank_t do count[b] = references(b) endforall;

invariant "active bank is written"
  !active_valid | written[active];

liveness "switch completes"
  !switch_pending;

liveness "every job retires"
  forall j: job_t do jobs[j].stage = STAGE_FREE endforall;

cover "switch in the cycle of an intake"
  seen_switch_with_intake;

cover "table write refused"
  seen_write_refused;

cover "switch refused while both banks are referenced"
  seen_switch_refused_busy;

cover "switch-done in the cycle of the next switch"
  seen_done_with_switch;

cover "both banks referenced"
  count[0] != 0 & count[1] != 0;
