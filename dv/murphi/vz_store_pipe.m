-- =============================================================================
-- vz_store_pipe.m
-- Store engine step records and write fence, cycle-level model
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------

const
  JOBS        : 2;
  RECORDS     : 2;
  PER_JOB     : 2;
  LIMBS       : 2;
  BEATS       : 2;
  TRACKERS    : 2;
  QUEUE       : 2;
  LIMB_SLOTS  : 2;
  RETRY_LIMIT : 1;
  STEPS       : 1;

  -- side inputs, at most one per cycle
  SIDE_NONE    : 0;
  SIDE_READY   : 1;
  SIDE_ERROR   : SIDE_READY + 1;
  SIDE_RESTART : SIDE_ERROR + 1;
  SIDE_LAST    : SIDE_RESTART + JOBS - 1;

type
  job_t      : 0..JOBS-1;
  rec_t      : 0..RECORDS-1;
  rec_sel_t  : 0..RECORDS;
  attempt_t  : 0..RETRY_LIMIT;
  limb_t     : 0..LIMBS-1;
  progress_t : 0..LIMBS;
  beat_t     : 0..BEATS-1;
  sent_t     : 0..BEATS;
  trk_t      : 0..TRACKERS-1;
  trk_sel_t  : 0..TRACKERS;
  slot_t     : 0..LIMB_SLOTS-1;
  slot_sel_t : 0..LIMB_SLOTS;
  fill_t     : 0..QUEUE;
  place_t    : 0..QUEUE-1;
  count_t    : 0..2;
  step_t     : 0..STEPS-1;
  steps_t    : 0..STEPS;
  side_t     : 0..SIDE_LAST;

  phase_t : enum { PHASE_RUN, PHASE_ABORT, PHASE_OK, PHASE_FAULT };
  kind_t  : enum { KIND_DATA, KIND_TRAILER };

  -- job table and integrity unit, one entry per job
  job_state_t : record
    phase      : phase_t;
    attempt    : attempt_t;
    mask       : boolean;
    dispatched : steps_t;
    reported   : array[step_t] of progress_t;
    close      : boolean;
    error_seen : boolean;
    zeroed     : boolean;
  end;

  -- STORE step record
  step_rec_t : record
    valid   : boolean;
    job     : job_t;
    attempt : attempt_t;
    step    : step_t;
    limb    : limb_t;
    ready   : boolean;
    serving : boolean;
  end;

  -- limb in the burst pipeline
  act_t : record
    valid   : boolean;
    rec     : rec_t;
    job     : job_t;
    attempt : attempt_t;
    step    : step_t;
    limb    : limb_t;
    kind    : kind_t;
    slot    : slot_t;
  end;

  -- limb entry: write count of one limb
  limb_entry_t : record
    valid   : boolean;
    job     : job_t;
    attempt : attempt_t;
    step    : step_t;
    limb    : limb_t;
    count   : count_t;
    closed  : boolean;
    err     : boolean;
  end;

  -- write tracker, the job fields are kept for the checks only
  tracker_t : record
    live     : boolean;
    slot     : slot_t;
    kind     : kind_t;
    job      : job_t;
    attempt  : attempt_t;
    step     : step_t;
    limb     : limb_t;
    accepted : boolean;
    sent     : sent_t;
  end;

  w_reg_t : record
    valid : boolean;
    trk   : trk_t;
    beat  : beat_t;
    last  : boolean;
    strb  : boolean;
  end;

  -- B handshake with the tracker read out
  b_reg_t : record
    valid   : boolean;
    okay    : boolean;
    slot    : slot_t;
    job     : job_t;
    attempt : attempt_t;
    step    : step_t;
    limb    : limb_t;
  end;

  event_t : record
    valid   : boolean;
    job     : job_t;
    attempt : attempt_t;
  end;

  filter_t : record
    reported : boolean;
    attempt  : attempt_t;
  end;

  job_err_t : record
    valid   : boolean;
    attempt : attempt_t;
  end;

  state_t : record
    -- command processor and integrity unit
    jobs     : array[job_t] of job_state_t;
    event_in : event_t;

    -- store engine: records and rotation
    rec      : array[rec_t] of step_rec_t;
    srv_ptr  : rec_t;
    rec_att  : array[job_t] of attempt_t;
    abort_q  : array[job_t] of boolean;
    stale_q  : array[job_t] of boolean;
    act      : act_t;

    -- store engine: limb entries and errors
    lent     : array[slot_t] of limb_entry_t;
    job_err  : array[job_t] of job_err_t;
    filter   : array[job_t] of filter_t;
    event_q  : event_t;
    busy_q   : array[job_t] of boolean;

    -- store engine: port
    aw_valid : boolean;
    aw_trk   : trk_t;
    trk      : array[trk_t] of tracker_t;
    queue    : array[place_t] of trk_t;
    fill     : fill_t;
    w_beat   : beat_t;
    w        : w_reg_t;
    b_q      : b_reg_t;
  end;

var
  st : state_t;

-- -----------------------------------------------------------------------------
-- Job configuration
-- -----------------------------------------------------------------------------

-- Job 0 has a STORE step of one limb, chained on a producer. Job 1 has a
-- STORE step of two limbs with no producer, whose next limb is ready at
-- once.
function waits(j : job_t) : boolean;
begin
  return j = 0;
end;

function steps_of(j : job_t) : steps_t;
begin
  return 1;
end;

-- Only job 0 is retried, and only it sees errors from other units.
function retries_of(j : job_t) : attempt_t;
begin
  return j = 0 ? RETRY_LIMIT : 0;
end;

function limbs_of(j : job_t) : progress_t;
begin
  return j = 0 ? 1 : 2;
end;

-- -----------------------------------------------------------------------------
-- Current-state helpers
-- -----------------------------------------------------------------------------

function records_of(j : job_t) : 0..RECORDS;
var n : 0..RECORDS;
begin
  n := 0;
  for r : rec_t do
    if st.rec[r].valid & st.rec[r].job = j then
      n := n + 1;
    end;
  end;
  return n;
end;

function free_rec() : rec_sel_t;
begin
  for r : rec_t do
    if !st.rec[r].valid then
      return r;
    end;
  end;
  return RECORDS;
end;

function free_trk() : trk_sel_t;
begin
  for i : trk_t do
    if !st.trk[i].live then
      return i;
    end;
  end;
  return TRACKERS;
end;

function free_slot() : slot_sel_t;
begin
  for k : slot_t do
    if !st.lent[k].valid then
      return k;
    end;
  end;
  return LIMB_SLOTS;
end;

function servable(r : rec_t) : boolean;
begin
  return st.rec[r].valid & st.rec[r].ready & !st.rec[r].serving &
         !st.abort_q[st.rec[r].job] & !st.stale_q[st.rec[r].job];
end;

-- issue fence: a limb entry of the job holds another attempt
function older(j : job_t; a : attempt_t) : boolean;
begin
  return exists k : slot_t do
    st.lent[k].valid & st.lent[k].job = j & st.lent[k].attempt != a
  end;
end;

function port_ready() : boolean;
begin
  return !st.aw_valid & free_trk() != TRACKERS & st.fill < QUEUE;
end;

-- The step records and the pipeline have let go of the job.
function quiesced(j : job_t) : boolean;
begin
  return records_of(j) = 0 & !(st.act.valid & st.act.job = j);
end;

function writes_of(j : job_t) : boolean;
begin
  return exists k : slot_t do st.lent[k].valid & st.lent[k].job = j end;
end;

-- Limb entries retire oldest limb first within a job attempt.
function head(k : slot_t) : boolean;
begin
  return !exists m : slot_t do
    m != k & st.lent[m].valid & st.lent[m].job = st.lent[k].job &
    st.lent[m].attempt = st.lent[k].attempt & st.lent[m].step = st.lent[k].step &
    st.lent[m].limb < st.lent[k].limb
  end;
end;

function err_eff(k : slot_t) : boolean;
var j : job_t;
begin
  j := st.lent[k].job;
  return st.lent[k].err | st.abort_q[j] |
         (st.job_err[j].valid & st.job_err[j].attempt = st.lent[k].attempt);
end;

function side_enabled(s : side_t) : boolean;
var j : job_t;
begin
  if s = SIDE_NONE then
    return true;
  elsif s = SIDE_READY then
    return exists r : rec_t do
      st.rec[r].valid & st.rec[r].job = 0 & !st.rec[r].ready & !st.rec[r].serving
    end;
  elsif s < SIDE_RESTART then
    j := s - SIDE_ERROR;
    return st.jobs[j].phase = PHASE_RUN & !st.jobs[j].mask;
  else
    j := s - SIDE_RESTART;
    return st.jobs[j].phase = PHASE_ABORT & quiesced(j);
  end;
end;

function b_enabled(b : trk_sel_t; okay : boolean) : boolean;
begin
  if b = TRACKERS then
    return okay;
  else
    return st.trk[b].live & st.trk[b].accepted &
           st.trk[b].sent = (st.trk[b].kind = KIND_DATA ? BEATS : 1);
  end;
end;

function quiet() : boolean;
begin
  return (forall j : job_t do
            st.jobs[j].phase = PHASE_OK | st.jobs[j].phase = PHASE_FAULT
          end) &
         (forall r : rec_t do !st.rec[r].valid end) &
         (forall k : slot_t do !st.lent[k].valid end) &
         (forall i : trk_t do !st.trk[i].live end) &
         !st.act.valid & !st.aw_valid & st.fill = 0 & !st.w.valid &
         !st.b_q.valid & !st.event_q.valid & !st.event_in.valid;
end;

-- -----------------------------------------------------------------------------
-- Next-state helpers
-- -----------------------------------------------------------------------------

procedure start_attempt(var nx : state_t; j : job_t; a : attempt_t);
begin
  nx.jobs[j].phase      := PHASE_RUN;
  nx.jobs[j].attempt    := a;
  nx.jobs[j].mask       := false;
  nx.jobs[j].dispatched := 0;
  for s : step_t do
    nx.jobs[j].reported[s] := 0;
  end;
  nx.jobs[j].close      := false;
  nx.jobs[j].error_seen := false;
  nx.jobs[j].zeroed     := false;
end;

procedure abort_job(var nx : state_t; j : job_t);
begin
  nx.jobs[j].phase      := PHASE_ABORT;
  nx.jobs[j].mask       := true;
  nx.jobs[j].close      := false;
  nx.jobs[j].error_seen := true;
end;

procedure push_burst(var nx : state_t; i : trk_t; k : kind_t; s : slot_t);
begin
  for m : trk_t do
    assert !(st.trk[m].live & st.trk[m].job = st.act.job &
             st.trk[m].attempt < st.act.attempt)
      "AW of a retried attempt presented with a write of the aborted attempt outstanding";
  end;
  nx.aw_valid := true;
  nx.aw_trk   := i;
  nx.trk[i].live     := true;
  nx.trk[i].slot     := s;
  nx.trk[i].kind     := k;
  nx.trk[i].job      := st.act.job;
  nx.trk[i].attempt  := st.act.attempt;
  nx.trk[i].step     := st.act.step;
  nx.trk[i].limb     := st.act.limb;
  nx.trk[i].accepted := false;
  nx.trk[i].sent     := 0;
  nx.queue[st.fill]  := i;
  nx.fill := st.fill + 1;
end;

procedure canonical(var nx : state_t);
begin
  for r : rec_t do
    if !nx.rec[r].valid then
      undefine nx.rec[r];
      nx.rec[r].valid := false;
    end;
  end;
  for j : job_t do
    if !nx.job_err[j].valid then
      undefine nx.job_err[j].attempt;
    end;
    if !nx.filter[j].reported then
      undefine nx.filter[j].attempt;
    end;
    if nx.jobs[j].phase = PHASE_OK | nx.jobs[j].phase = PHASE_FAULT then
      undefine nx.jobs[j].dispatched;
      undefine nx.jobs[j].reported;
      undefine nx.jobs[j].close;
      undefine nx.jobs[j].error_seen;
      undefine nx.jobs[j].zeroed;
    end;
  end;
  for k : slot_t do
    if !nx.lent[k].valid then
      undefine nx.lent[k];
      nx.lent[k].valid := false;
    end;
  end;
  for i : trk_t do
    if !nx.trk[i].live then
      undefine nx.trk[i];
      nx.trk[i].live := false;
    end;
  end;
  for p : place_t do
    if p >= nx.fill then
      undefine nx.queue[p];
    end;
  end;
  if !nx.aw_valid then
    undefine nx.aw_trk;
  end;
  if !nx.act.valid then
    undefine nx.act;
    nx.act.valid := false;
  end;
  if !nx.w.valid then
    undefine nx.w;
    nx.w.valid := false;
  end;
  if !nx.b_q.valid then
    undefine nx.b_q;
    nx.b_q.valid := false;
  end;
  if !nx.event_q.valid then
    undefine nx.event_q;
    nx.event_q.valid := false;
  end;
  if !nx.event_in.valid then
    undefine nx.event_in;
    nx.event_in.valid := false;
  end;
end;

procedure reset_all();
begin
  undefine st;
  for j : job_t do
    st.jobs[j].phase      := PHASE_RUN;
    st.jobs[j].attempt    := 0;
    st.jobs[j].mask       := false;
    st.jobs[j].dispatched := 0;
    for s : step_t do
      st.jobs[j].reported[s] := 0;
    end;
    st.jobs[j].close      := false;
    st.jobs[j].error_seen := false;
    st.jobs[j].zeroed     := false;
    st.rec_att[j]         := 0;
    st.abort_q[j]         := false;
    st.stale_q[j]         := false;
    st.job_err[j].valid   := false;
    st.filter[j].reported := false;
    st.busy_q[j]          := false;
  end;
  for r : rec_t do
    st.rec[r].valid := false;
  end;
  for k : slot_t do
    st.lent[k].valid := false;
  end;
  for i : trk_t do
    st.trk[i].live := false;
  end;
  st.srv_ptr        := 0;
  st.act.valid      := false;
  st.aw_valid       := false;
  st.fill           := 0;
  st.w_beat         := 0;
  st.w.valid        := false;
  st.b_q.valid      := false;
  st.event_q.valid  := false;
  st.event_in.valid := false;
end;

startstate "reset"
begin
  reset_all();
end;

-- The end state loops back to reset, so deadlock detection flags only
-- states that stop short of it.
rule "host restarts after quiescence"
  quiet()
==>
begin
  reset_all();
end;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------

ruleset side : side_t; b_id : trk_sel_t; b_okay : boolean;
        awready : boolean; wready : boolean do
  rule "clock"
    side_enabled(side) & b_enabled(b_id, b_okay) &
    (st.aw_valid | !awready) & (st.w.valid | !wready)
  ==>
  var nx      : state_t;
      j       : job_t;
      a       : attempt_t;
      r       : rec_sel_t;
      i       : trk_sel_t;
      k       : slot_sel_t;
      n       : fill_t;
      taken   : boolean;
  begin
    nx := st;

    -- integrity: error events of the store engine and of other units
    if st.event_in.valid then
      j := st.event_in.job;
      if st.jobs[j].phase = PHASE_RUN & st.jobs[j].attempt = st.event_in.attempt then
        abort_job(nx, j);
      else
        assert !(st.jobs[j].phase = PHASE_OK & st.jobs[j].attempt = st.event_in.attempt)
          "write error of an attempt that already closed OK";
      end;
    end;
    nx.event_in := st.event_q;
    if side >= SIDE_ERROR & side < SIDE_RESTART then
      abort_job(nx, side - SIDE_ERROR);
    end;

    -- integrity: close_rsp, an error taken in this cycle already counts
    for f : job_t do
      if st.jobs[f].phase = PHASE_RUN & st.jobs[f].close & nx.jobs[f].phase = PHASE_RUN then
        assert !st.jobs[f].error_seen "attempt closed OK after an uncorrected error";
        assert !st.jobs[f].zeroed "attempt closed OK with a beat sent without strobes";
        nx.jobs[f].phase := PHASE_OK;
      end;
    end;

    -- integrity: retry or fault once the store engine has dropped the job
    if side >= SIDE_RESTART then
      j := side - SIDE_RESTART;
      if st.jobs[j].attempt < retries_of(j) then
        start_attempt(nx, j, st.jobs[j].attempt + 1);
      else
        nx.jobs[j].phase := PHASE_FAULT;
      end;
    end;

    -- command processor: close_req
    for f : job_t do
      if st.jobs[f].phase = PHASE_RUN & !st.jobs[f].mask & !st.jobs[f].close &
         (forall s : step_t do s >= steps_of(f) | st.jobs[f].reported[s] = limbs_of(f) end) &
         !st.busy_q[f] then
        nx.jobs[f].close := true;
      end;
    end;

    -- store engine: fence mask, registered
    for f : job_t do
      nx.abort_q[f] := st.jobs[f].mask;
    end;

    -- command processor: one STORE step per cycle, only into room
    taken := false;
    r := free_rec();
    for f : job_t do
      if !taken & st.jobs[f].phase = PHASE_RUN & !st.jobs[f].mask &
         st.jobs[f].dispatched < steps_of(f) & r != RECORDS & records_of(f) < PER_JOB then
        taken := true;
        nx.jobs[f].dispatched := st.jobs[f].dispatched + 1;
        nx.rec[r].valid   := true;
        nx.rec[r].job     := f;
        nx.rec[r].attempt := st.jobs[f].attempt;
        nx.rec[r].step    := st.jobs[f].dispatched;
        nx.rec[r].limb    := 0;
        nx.rec[r].ready   := !waits(f);
        nx.rec[r].serving := false;
        nx.rec_att[f]     := st.jobs[f].attempt;
      end;
    end;

    -- store engine: records of an aborted job are dropped
    for q : rec_t do
      if st.rec[q].valid & !st.rec[q].serving & st.abort_q[st.rec[q].job] then
        undefine nx.rec[q];
        nx.rec[q].valid := false;
      end;
    end;

    -- store engine: producer limb finished
    if side = SIDE_READY then
      for q : rec_t do
        if st.rec[q].valid & st.rec[q].job = 0 & !st.rec[q].ready & !st.rec[q].serving then
          nx.rec[q].ready := true;
        end;
      end;
    end;

    -- store engine: burst issue for the limb in service
    if st.act.valid then
      j := st.act.job;
      a := st.act.attempt;
      i := free_trk();
      if st.abort_q[j] then
        if st.act.kind = KIND_TRAILER then
          nx.lent[st.act.slot].closed := true;
          nx.lent[st.act.slot].err    := true;
        end;
        undefine nx.rec[st.act.rec];
        nx.rec[st.act.rec].valid := false;
        nx.act.valid := false;
      elsif port_ready() & !older(j, a) then
        if st.act.kind = KIND_DATA then
          k := free_slot();
          if k != LIMB_SLOTS then
            nx.lent[k].valid   := true;
            nx.lent[k].job     := j;
            nx.lent[k].attempt := a;
            nx.lent[k].step    := st.act.step;
            nx.lent[k].limb    := st.act.limb;
            nx.lent[k].count   := 1;
            nx.lent[k].closed  := false;
            nx.lent[k].err     := false;
            push_burst(nx, i, KIND_DATA, k);
            nx.act.kind := KIND_TRAILER;
            nx.act.slot := k;
          end;
        else
          nx.lent[st.act.slot].count  := st.lent[st.act.slot].count + 1;
          nx.lent[st.act.slot].closed := true;
          push_burst(nx, i, KIND_TRAILER, st.act.slot);
          nx.act.valid := false;
          if st.act.limb = limbs_of(j) - 1 then
            undefine nx.rec[st.act.rec];
            nx.rec[st.act.rec].valid := false;
          else
            nx.rec[st.act.rec].limb    := st.act.limb + 1;
            nx.rec[st.act.rec].serving := false;
            nx.rec[st.act.rec].ready   := !waits(j);
          end;
        end;
      end;
    end;

    -- store engine: next limb, ready records in rotation
    if !st.act.valid then
      taken := false;
      for d : rec_t do
        r := (st.srv_ptr + d) % RECORDS;
        if !taken & servable(r) then
          taken := true;
          nx.srv_ptr := (r + 1) % RECORDS;
          nx.rec[r].serving := true;
          nx.act.valid   := true;
          nx.act.rec     := r;
          nx.act.job     := st.rec[r].job;
          nx.act.attempt := st.rec[r].attempt;
          nx.act.step    := st.rec[r].step;
          nx.act.limb    := st.rec[r].limb;
          nx.act.kind    := KIND_DATA;
          undefine nx.act.slot;
        end;
      end;
    end;

    -- store engine: AW handshake
    if st.aw_valid & awready then
      nx.trk[st.aw_trk].accepted := true;
      nx.aw_valid := false;
    end;

    -- store engine: W handshake
    if st.w.valid & wready then
      i := st.w.trk;
      assert st.trk[i].live & st.trk[i].sent = st.w.beat "W beat out of order within its burst";
      assert st.w.last = (st.trk[i].kind = KIND_TRAILER | st.w.beat = BEATS - 1)
        "WLAST on the wrong beat";
      nx.trk[i].sent := st.trk[i].sent + 1;
      if !st.w.strb & st.jobs[st.trk[i].job].phase = PHASE_RUN &
         st.trk[i].attempt = st.jobs[st.trk[i].job].attempt then
        nx.jobs[st.trk[i].job].zeroed := true;
      end;
      nx.w.valid := false;
    end;

    -- store engine: W register loaded from the oldest queued burst, which
    -- leaves the queue with its last beat
    if st.fill > 0 & (!st.w.valid | wready) then
      i := st.queue[0];
      nx.w.valid := true;
      nx.w.trk   := i;
      nx.w.beat  := st.w_beat;
      nx.w.strb  := !st.abort_q[st.trk[i].job];
      nx.w.last  := st.trk[i].kind = KIND_TRAILER | st.w_beat = BEATS - 1;
      if nx.w.last then
        nx.w_beat := 0;
        n := 0;
        for p : place_t do
          if p > 0 & p < nx.fill then
            nx.queue[n] := nx.queue[p];
            n := n + 1;
          end;
        end;
        nx.fill := n;
      else
        nx.w_beat := st.w_beat + 1;
      end;
    end;

    -- store engine: B handshake reads the tracker and frees it
    undefine nx.b_q;
    nx.b_q.valid := false;
    if b_id != TRACKERS then
      nx.b_q.valid   := true;
      nx.b_q.okay    := b_okay;
      nx.b_q.slot    := st.trk[b_id].slot;
      nx.b_q.job     := st.trk[b_id].job;
      nx.b_q.attempt := st.trk[b_id].attempt;
      nx.b_q.step    := st.trk[b_id].step;
      nx.b_q.limb    := st.trk[b_id].limb;
      undefine nx.trk[b_id];
      nx.trk[b_id].live := false;
    end;

    -- store engine: limb count and first-error filter
    undefine nx.event_q;
    nx.event_q.valid := false;
    if st.b_q.valid then
      k := st.b_q.slot;
      j := st.b_q.job;
      a := st.b_q.attempt;
      assert st.lent[k].valid & st.lent[k].job = j & st.lent[k].attempt = a &
             st.lent[k].step = st.b_q.step & st.lent[k].limb = st.b_q.limb
        "B response counted against another limb";
      nx.lent[k].count := nx.lent[k].count - 1;
      if !st.b_q.okay then
        nx.lent[k].err := true;
        nx.job_err[j].valid   := true;
        nx.job_err[j].attempt := a;
        if st.jobs[j].phase = PHASE_RUN & st.jobs[j].attempt = a then
          nx.jobs[j].error_seen := true;
        end;
        if !(st.filter[j].reported & st.filter[j].attempt = a) then
          nx.filter[j].reported := true;
          nx.filter[j].attempt  := a;
          nx.event_q.valid   := true;
          nx.event_q.job     := j;
          nx.event_q.attempt := a;
        end;
      end;
    end;

    -- store engine: one limb entry retires per cycle, oldest limb of its
    -- step first; a report of an attempt that is not running is dropped
    taken := false;
    for m : slot_t do
      if !taken & st.lent[m].valid & st.lent[m].closed & st.lent[m].count = 0 & head(m) then
        taken := true;
        j := st.lent[m].job;
        if !err_eff(m) & st.jobs[j].phase = PHASE_RUN &
           st.jobs[j].attempt = st.lent[m].attempt then
          assert st.jobs[j].reported[st.lent[m].step] = st.lent[m].limb
            "STORE limbs finished out of order";
          nx.jobs[j].reported[st.lent[m].step] := st.lent[m].limb + 1;
        end;
        undefine nx.lent[m];
        nx.lent[m].valid := false;
      end;
    end;

    -- store engine: the job error flag lasts until the abort is released
    for f : job_t do
      if st.abort_q[f] & !nx.abort_q[f] then
        nx.job_err[f].valid := false;
      end;
    end;

    -- store engine: registered stale and busy levels
    for f : job_t do
      nx.stale_q[f] := exists m : slot_t do
        st.lent[m].valid & st.lent[m].job = f & st.lent[m].attempt != nx.rec_att[f]
      end;
      nx.busy_q[f] := (exists q : rec_t do nx.rec[q].valid & nx.rec[q].job = f end) |
                      (exists m : slot_t do nx.lent[m].valid & nx.lent[m].job = f end) |
                      (nx.act.valid & nx.act.job = f) |
                      (nx.event_q.valid & nx.event_q.job = f);
    end;

    canonical(nx);
    st := nx;
  end;
end;

-- -----------------------------------------------------------------------------
-- Invariants
-- -----------------------------------------------------------------------------

invariant "at most two records per job"
  forall j : job_t do records_of(j) <= PER_JOB end;

-- A record that waits for its producer or its turn holds no limb entry,
-- tracker or queue place.
invariant "only the limb in service holds an open limb entry"
  forall k : slot_t do
    !st.lent[k].valid | st.lent[k].closed |
    (st.act.valid & st.act.kind = KIND_TRAILER & st.act.slot = k)
  end;

invariant "every live tracker is counted in its limb entry"
  forall i : trk_t do
    !st.trk[i].live |
    (st.lent[st.trk[i].slot].valid & st.lent[st.trk[i].slot].job = st.trk[i].job &
     st.lent[st.trk[i].slot].attempt = st.trk[i].attempt)
  end;

invariant "a fenced record never enters the burst pipeline"
  !st.act.valid | !older(st.act.job, st.act.attempt) | st.abort_q[st.act.job];

invariant "the AW register holds a live tracker"
  !st.aw_valid | (st.trk[st.aw_trk].live & !st.trk[st.aw_trk].accepted);

liveness "every job reaches its end state"
  quiet();
