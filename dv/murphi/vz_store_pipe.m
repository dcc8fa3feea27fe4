-- =============================================================================
-- vz_store_pipe.m
-- Store write tracking and retirement, cycle-level model
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------

const
  RING        : 3;
  ENTRIES     : 2;
  LIMBS       : 2;
  RETRY_LIMIT : 1;
  PORT_IDS    : 2;
  FIFO_DEPTH  : 2;

  -- side inputs, at most one per cycle
  SIDE_NONE      : 0;
  SIDE_LIMB      : 1;
  SIDE_RESIDUE   : SIDE_LIMB + ENTRIES;
  SIDE_TIMEOUT   : SIDE_RESIDUE + ENTRIES;
  SIDE_WATCHDOG  : SIDE_TIMEOUT + ENTRIES;
  SIDE_HOST      : SIDE_WATCHDOG + ENTRIES;

type
  ring_t     : 0..RING-1;
  pointer_t  : 0..RING;
  entry_t    : 0..ENTRIES-1;
  id_t       : 0..PORT_IDS-1;
  id_sel_t   : 0..PORT_IDS;
  attempt_t  : 0..RETRY_LIMIT;
  limb_t     : 0..LIMBS-1;
  progress_t : 0..LIMBS;
  count_t    : 0..PORT_IDS;
  fifo_t     : 0..FIFO_DEPTH-1;
  fill_t     : 0..FIFO_DEPTH;
  window_t   : 0..RING-2;
  epoch_t    : 0..RING*(RETRY_LIMIT+1)-1;
  side_t     : 0..SIDE_HOST;

  job_state_t  : enum { JOB_POSTED, JOB_WAITING, JOB_RUNNING, JOB_DONE, JOB_RETIRED };
  status_t     : enum { STATUS_NONE, STATUS_OK, STATUS_FAULT, STATUS_DEPENDENCY };
  write_kind_t : enum { WRITE_DATA, WRITE_RECORD };
  record_t     : enum { RECORD_IDLE, RECORD_WANTED, RECORD_OUT };

  job_t : record
    state  : job_state_t;
    entry  : entry_t;
    status : status_t;
  end;

  -- job table entry: command processor and integrity unit fields
  table_t : record
    used       : boolean;
    ring       : ring_t;
    attempt    : attempt_t;
    abort      : boolean;
    fatal      : boolean;
    produced   : progress_t;
    stored     : progress_t;
    pending    : boolean;
    close      : boolean;
    error_seen : boolean;
  end;

  command_t : record
    valid   : boolean;
    entry   : entry_t;
    attempt : attempt_t;
  end;

  exec_t : record
    valid   : boolean;
    entry   : entry_t;
    attempt : attempt_t;
    limb    : limb_t;
  end;

  tracker_t : record
    valid     : boolean;
    accepted  : boolean;
    responded : boolean;
    kind      : write_kind_t;
    entry     : entry_t;
    attempt   : attempt_t;
    ring      : ring_t;
  end;

  -- per-entry write table of the store engine
  writes_t : record
    count       : count_t;
    attempt     : attempt_t;
    reported    : boolean;
    rep_attempt : attempt_t;
  end;

  b_stage_t : record
    valid : boolean;
    id    : id_t;
    okay  : boolean;
  end;

  event_t : record
    valid   : boolean;
    entry   : entry_t;
    attempt : attempt_t;
  end;

  result_t : record
    valid : boolean;
    okay  : boolean;
  end;

  aw_t : record
    valid : boolean;
    id    : id_t;
  end;

  state_t : record
    -- command processor
    jobs     : array[ring_t] of job_t;
    tab      : array[entry_t] of table_t;
    dispatch : command_t;
    fetch    : pointer_t;
    tail     : pointer_t;
    failed   : boolean;
    stopped  : boolean;
    records  : record_t;
    rewrites : attempt_t;

    -- store engine
    fifo     : array[fifo_t] of command_t;
    fill     : fill_t;
    exec     : exec_t;
    aw       : aw_t;
    trk      : array[id_t] of tracker_t;
    wt       : array[entry_t] of writes_t;
    b_q      : b_stage_t;
    event_q  : event_t;
    result_q : result_t;
    busy_q   : array[entry_t] of boolean;
    quiet_q  : array[entry_t] of boolean;

    -- integrity unit
    event_in : event_t;
  end;

var
  st : state_t;

-- -----------------------------------------------------------------------------
-- Job configuration
-- -----------------------------------------------------------------------------

-- The last job is wait-flagged and rewrites the first job's window.
function window(r : ring_t) : window_t;
begin
  if r = RING - 1 then
    return 0;
  else
    return r;
  end;
end;

function wait_flag(r : ring_t) : boolean;
begin
  return r = RING - 1;
end;

function epoch(r : ring_t; a : attempt_t) : epoch_t;
begin
  return r * (RETRY_LIMIT + 1) + a;
end;

-- -----------------------------------------------------------------------------
-- Current-state helpers
-- -----------------------------------------------------------------------------

function running(e : entry_t) : boolean;
begin
  return st.tab[e].used & st.jobs[st.tab[e].ring].state = JOB_RUNNING;
end;

function steps_done(e : entry_t) : boolean;
begin
  return st.tab[e].produced = LIMBS & st.tab[e].stored = LIMBS;
end;

function free_id() : id_sel_t;
begin
  for i : id_t do
    if !st.trk[i].valid then
      return i;
    end;
  end;
  return PORT_IDS;
end;

-- A new attempt's AW waits for the older writes of its entry, and any AW
-- waits for the writes of another entry to the same window (quarantine).
function held(e : entry_t; a : attempt_t) : boolean;
begin
  return (st.wt[e].count != 0 & st.wt[e].attempt != a) |
         exists f : entry_t do
           f != e & st.wt[f].count != 0 & window(st.tab[f].ring) = window(st.tab[e].ring)
         end;
end;

function cp_quiet(e : entry_t) : boolean;
begin
  return !st.tab[e].pending & !(st.dispatch.valid & st.dispatch.entry = e);
end;

function retry_due(e : entry_t) : boolean;
begin
  return running(e) & st.tab[e].abort & !st.tab[e].close &
         cp_quiet(e) & st.quiet_q[e];
end;

-- Writes of an aborted or older attempt are still outstanding.
function old_writes(e : entry_t) : boolean;
begin
  return st.wt[e].count != 0 &
         (st.wt[e].attempt < st.tab[e].attempt |
          (st.wt[e].attempt = st.tab[e].attempt & st.tab[e].abort));
end;

function side_enabled(s : side_t) : boolean;
var e : entry_t;
begin
  if s = SIDE_NONE then
    return true;
  elsif s < SIDE_RESIDUE then
    e := s - SIDE_LIMB;
    return running(e) & !st.tab[e].abort & st.tab[e].produced < LIMBS;
  elsif s < SIDE_TIMEOUT then
    e := s - SIDE_RESIDUE;
    return running(e) & !st.tab[e].abort & st.tab[e].produced < LIMBS;
  elsif s < SIDE_WATCHDOG then
    e := s - SIDE_TIMEOUT;
    return running(e) & !st.tab[e].fatal & !retry_due(e) & old_writes(e);
  elsif s < SIDE_HOST then
    e := s - SIDE_WATCHDOG;
    return running(e) & !st.tab[e].abort & steps_done(e) & st.busy_q[e];
  else
    return st.failed;
  end;
end;

function b_enabled(b : id_sel_t; okay : boolean) : boolean;
begin
  if b = PORT_IDS then
    return okay;
  else
    return st.trk[b].valid & st.trk[b].accepted & !st.trk[b].responded;
  end;
end;

function quiet() : boolean;
begin
  return (st.stopped |
          forall r : ring_t do st.jobs[r].state = JOB_RETIRED end) &
         (forall r : ring_t do st.jobs[r].state != JOB_RUNNING end) &
         (forall e : entry_t do !st.tab[e].used | st.stopped end) &
         (forall i : id_t do !st.trk[i].valid end) &
         !st.dispatch.valid & st.fill = 0 & !st.exec.valid & !st.aw.valid &
         !st.b_q.valid & !st.event_q.valid & !st.result_q.valid &
         !st.event_in.valid;
end;

-- -----------------------------------------------------------------------------
-- Next-state helpers
-- -----------------------------------------------------------------------------

procedure set_outcome(var nx : state_t; r : ring_t; s : status_t);
begin
  assert nx.jobs[r].status = STATUS_NONE "job given a second outcome";
  nx.jobs[r].status := s;
  nx.jobs[r].state  := JOB_DONE;
end;

procedure start_attempt(var nx : state_t; e : entry_t; a : attempt_t);
begin
  nx.tab[e].attempt    := a;
  nx.tab[e].abort      := false;
  nx.tab[e].fatal      := false;
  nx.tab[e].produced   := 0;
  nx.tab[e].stored     := 0;
  nx.tab[e].pending    := true;
  nx.tab[e].close      := false;
  nx.tab[e].error_seen := false;
end;

procedure stop_attempt(var nx : state_t; e : entry_t);
begin
  undefine nx.tab[e].abort;
  undefine nx.tab[e].fatal;
  undefine nx.tab[e].produced;
  undefine nx.tab[e].stored;
  undefine nx.tab[e].pending;
  undefine nx.tab[e].close;
  undefine nx.tab[e].error_seen;
end;

-- Integrity unit: an uncorrected error of the running attempt aborts it.
procedure error_event(var nx : state_t; e : entry_t; a : attempt_t);
begin
  if running(e) & st.tab[e].attempt = a then
    nx.tab[e].abort := true;
  elsif st.tab[e].used then
    assert !(st.jobs[st.tab[e].ring].status = STATUS_OK & st.tab[e].attempt = a)
      "error event for an attempt that already closed OK";
  end;
end;

procedure canonical(var nx : state_t);
begin
  for i : id_t do
    if !nx.trk[i].valid then
      undefine nx.trk[i];
      nx.trk[i].valid := false;
    elsif nx.trk[i].kind = WRITE_RECORD then
      undefine nx.trk[i].entry;
      undefine nx.trk[i].attempt;
    end;
  end;
  for e : entry_t do
    if nx.wt[e].count = 0 then
      undefine nx.wt[e].attempt;
    end;
    if !nx.wt[e].reported then
      undefine nx.wt[e].rep_attempt;
    end;
  end;
  for k : fifo_t do
    if k >= nx.fill then
      undefine nx.fifo[k];
    end;
  end;
  if !nx.exec.valid then
    undefine nx.exec;
    nx.exec.valid := false;
  end;
  if !nx.aw.valid then
    undefine nx.aw;
    nx.aw.valid := false;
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
  if !nx.result_q.valid then
    undefine nx.result_q;
    nx.result_q.valid := false;
  end;
  if !nx.dispatch.valid then
    undefine nx.dispatch;
    nx.dispatch.valid := false;
  end;
  if nx.records = RECORD_IDLE then
    undefine nx.rewrites;
  end;
end;

procedure reset_all();
begin
  undefine st;
  for r : ring_t do
    st.jobs[r].state  := JOB_POSTED;
    st.jobs[r].status := STATUS_NONE;
  end;
  for e : entry_t do
    st.tab[e].used := false;
    st.wt[e].count := 0;
    st.wt[e].reported := false;
    st.busy_q[e]  := false;
    st.quiet_q[e] := true;
  end;
  for i : id_t do
    st.trk[i].valid := false;
  end;
  st.dispatch.valid := false;
  st.fetch    := 0;
  st.tail     := 0;
  st.failed   := false;
  st.stopped  := false;
  st.records  := RECORD_IDLE;
  st.fill     := 0;
  st.exec.valid     := false;
  st.aw.valid       := false;
  st.b_q.valid      := false;
  st.event_q.valid  := false;
  st.result_q.valid := false;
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

ruleset side : side_t; b_id : id_sel_t; b_okay : boolean; awready : boolean do
  rule "clock"
    side_enabled(side) & b_enabled(b_id, b_okay) & (st.aw.valid | !awready)
  ==>
  var nx       : state_t;
      e        : entry_t;
      a        : attempt_t;
      r        : ring_t;
      i        : id_sel_t;
      n        : fill_t;
      set_fail : boolean;
      started  : boolean;
  begin
    nx := st;
    set_fail := false;

    -- compute unit and integrity side inputs
    if side >= SIDE_LIMB & side < SIDE_RESIDUE then
      e := side - SIDE_LIMB;
      nx.tab[e].produced := st.tab[e].produced + 1;
    elsif side >= SIDE_RESIDUE & side < SIDE_TIMEOUT then
      e := side - SIDE_RESIDUE;
      nx.tab[e].error_seen := true;
      nx.tab[e].abort := true;
    elsif side >= SIDE_TIMEOUT & side < SIDE_WATCHDOG then
      e := side - SIDE_TIMEOUT;
      nx.tab[e].fatal := true;
      nx.tab[e].abort := true;
    elsif side >= SIDE_WATCHDOG & side < SIDE_HOST then
      e := side - SIDE_WATCHDOG;
      nx.tab[e].error_seen := true;
      nx.tab[e].abort := true;
    end;

    -- integrity: events from the store engine
    if st.event_in.valid then
      error_event(nx, st.event_in.entry, st.event_in.attempt);
    end;
    nx.event_in := st.event_q;

    -- integrity: close_req seen this cycle, answered with close_rsp; an
    -- error recorded in this same cycle already counts
    for f : entry_t do
      if running(f) then
        if st.tab[f].close then
          nx.tab[f].close := false;
          if !nx.tab[f].abort then
            assert !st.tab[f].error_seen "attempt closed OK after an uncorrected error";
            set_outcome(nx, st.tab[f].ring, STATUS_OK);
            stop_attempt(nx, f);
          end;
        end;
      end;
    end;

    -- integrity: retry sequencer
    for f : entry_t do
      if retry_due(f) then
        if st.tab[f].attempt < RETRY_LIMIT & !st.tab[f].fatal then
          start_attempt(nx, f, st.tab[f].attempt + 1);
        else
          set_outcome(nx, st.tab[f].ring, STATUS_FAULT);
          stop_attempt(nx, f);
        end;
      end;
    end;

    -- command processor: close_req
    for f : entry_t do
      if running(f) then
        if !st.tab[f].abort & !st.tab[f].close & steps_done(f) & !st.busy_q[f] then
          nx.tab[f].close := true;
        end;
      end;
    end;

    -- command processor: completion record result
    if st.result_q.valid then
      if st.result_q.okay then
        r := st.tail;
        nx.jobs[r].state := JOB_RETIRED;
        nx.tail := st.tail + 1;
        if st.jobs[r].status != STATUS_OK then
          nx.failed := true;
          set_fail := true;
        end;
        nx.records := RECORD_IDLE;
      elsif st.rewrites < RETRY_LIMIT then
        nx.rewrites := st.rewrites + 1;
        nx.records := RECORD_WANTED;
      else
        nx.stopped := true;
        nx.records := RECORD_IDLE;
      end;
    end;

    -- command processor: next record in ring order
    if !st.stopped & st.records = RECORD_IDLE & st.tail < RING & !st.result_q.valid then
      if st.jobs[st.tail].state = JOB_DONE then
        nx.records  := RECORD_WANTED;
        nx.rewrites := 0;
      end;
    end;

    -- host clears failed; a set in the same cycle wins
    if side = SIDE_HOST & !set_fail then
      nx.failed := false;
    end;

    -- command processor: entry release
    for f : entry_t do
      if st.tab[f].used then
        if st.jobs[st.tab[f].ring].state = JOB_RETIRED & !st.busy_q[f] then
          undefine nx.jobs[st.tab[f].ring].entry;
          undefine nx.tab[f];
          nx.tab[f].used := false;
          nx.wt[f].reported := false;
        end;
      end;
    end;

    -- command processor: wait-flagged admission
    for q : ring_t do
      if st.jobs[q].state = JOB_WAITING & st.tail = q then
        if st.failed then
          set_outcome(nx, q, STATUS_DEPENDENCY);
        else
          nx.jobs[q].state := JOB_RUNNING;
          start_attempt(nx, st.jobs[q].entry, 0);
        end;
      end;
    end;

    -- command processor: descriptor fetch takes a free entry
    if !st.stopped & st.fetch < RING then
      started := false;
      for f : entry_t do
        if !started & !st.tab[f].used then
          started := true;
          assert st.wt[f].count = 0 & !st.busy_q[f] &
                 !(exists k : id_t do st.trk[k].valid & st.trk[k].kind = WRITE_DATA &
                                      st.trk[k].entry = f end)
            "entry reused with a write of its previous owner outstanding";
          assert !(st.event_q.valid & st.event_q.entry = f) &
                 !(st.event_in.valid & st.event_in.entry = f)
            "entry reused with an error event of its previous owner in flight";
          r := st.fetch;
          nx.fetch := st.fetch + 1;
          nx.tab[f].used := true;
          nx.tab[f].ring := r;
          nx.jobs[r].entry := f;
          if wait_flag(r) then
            nx.jobs[r].state := JOB_WAITING;
            nx.tab[f].attempt := 0;
          else
            nx.jobs[r].state := JOB_RUNNING;
            start_attempt(nx, f, 0);
          end;
        end;
      end;
    end;

    -- command processor: dispatch, dropped for an aborted entry
    undefine nx.dispatch;
    nx.dispatch.valid := false;
    started := false;
    for f : entry_t do
      if running(f) & st.tab[f].pending then
        if st.tab[f].abort then
          nx.tab[f].pending := false;
        elsif !started then
          started := true;
          nx.tab[f].pending := false;
          nx.dispatch.valid := true;
          nx.dispatch.entry := f;
          nx.dispatch.attempt := st.tab[f].attempt;
        end;
      end;
    end;

    -- store engine: command FIFO, aborted commands dropped
    n := 0;
    for k : fifo_t do
      if k < st.fill then
        if !st.tab[st.fifo[k].entry].abort &
           !(!st.exec.valid & k = 0) then
          nx.fifo[n] := st.fifo[k];
          n := n + 1;
        end;
      end;
    end;
    if !st.exec.valid & st.fill > 0 then
      if !st.tab[st.fifo[0].entry].abort then
        e := st.fifo[0].entry;
        assert running(e) & st.tab[e].attempt = st.fifo[0].attempt
          "store step of an attempt that is not running";
        nx.exec.valid   := true;
        nx.exec.entry   := e;
        nx.exec.attempt := st.fifo[0].attempt;
        nx.exec.limb    := 0;
      end;
    end;
    if st.dispatch.valid then
      assert n < FIFO_DEPTH "store command FIFO overflow";
      assert running(st.dispatch.entry) &
             st.tab[st.dispatch.entry].attempt = st.dispatch.attempt
        "step command arrives for an attempt that is not running";
      nx.fifo[n] := st.dispatch;
      n := n + 1;
    end;
    nx.fill := n;

    -- store engine: AW handshake
    if st.aw.valid & awready then
      nx.trk[st.aw.id].accepted := true;
      nx.aw.valid := false;
    end;

    -- store engine: AW issue, completion records first
    i := free_id();
    if !st.aw.valid & i != PORT_IDS & st.records = RECORD_WANTED & !st.result_q.valid then
      nx.aw.valid := true;
      nx.aw.id    := i;
      nx.trk[i].valid     := true;
      nx.trk[i].accepted  := false;
      nx.trk[i].responded := false;
      nx.trk[i].kind      := WRITE_RECORD;
      nx.trk[i].ring      := st.tail;
      nx.records := RECORD_OUT;
    elsif st.exec.valid then
      e := st.exec.entry;
      a := st.exec.attempt;
      if st.tab[e].abort then
        nx.exec.valid := false;
      elsif !st.aw.valid & i != PORT_IDS & st.tab[e].produced > st.exec.limb &
            !held(e, a) then
        assert st.tab[e].attempt = a "store progress for a stale attempt";
        nx.aw.valid := true;
        nx.aw.id    := i;
        nx.trk[i].valid     := true;
        nx.trk[i].accepted  := false;
        nx.trk[i].responded := false;
        nx.trk[i].kind      := WRITE_DATA;
        nx.trk[i].entry     := e;
        nx.trk[i].attempt   := a;
        nx.trk[i].ring      := st.tab[e].ring;
        nx.wt[e].count   := nx.wt[e].count + 1;
        nx.wt[e].attempt := a;
        nx.tab[e].stored := st.tab[e].stored + 1;
        if st.exec.limb = LIMBS - 1 then
          nx.exec.valid := false;
        else
          nx.exec.limb := st.exec.limb + 1;
        end;
      end;
    end;

    -- store engine: B handshake
    undefine nx.b_q;
    nx.b_q.valid := false;
    if b_id != PORT_IDS then
      if st.trk[b_id].kind = WRITE_DATA then
        for k : id_t do
          if k != b_id & st.trk[k].valid & !st.trk[k].responded &
             st.trk[k].kind = WRITE_DATA then
            assert !(window(st.trk[k].ring) = window(st.trk[b_id].ring) &
                     epoch(st.trk[k].ring, st.trk[k].attempt) <
                     epoch(st.trk[b_id].ring, st.trk[b_id].attempt))
              "write of an earlier attempt still outstanding when a later one is acknowledged";
          end;
        end;
      end;
      nx.trk[b_id].responded := true;
      nx.b_q.valid := true;
      nx.b_q.id    := b_id;
      nx.b_q.okay  := b_okay;
    end;

    -- store engine: B lookup and table update
    undefine nx.event_q;
    nx.event_q.valid := false;
    undefine nx.result_q;
    nx.result_q.valid := false;
    if st.b_q.valid then
      if st.trk[st.b_q.id].kind = WRITE_DATA then
        e := st.trk[st.b_q.id].entry;
        a := st.trk[st.b_q.id].attempt;
        nx.wt[e].count := nx.wt[e].count - 1;
        if !st.b_q.okay then
          assert !(st.tab[e].used & nx.jobs[st.tab[e].ring].status = STATUS_OK &
                   st.tab[e].attempt = a)
            "write error of an attempt that already closed OK";
          if nx.jobs[st.tab[e].ring].state = JOB_RUNNING & nx.tab[e].attempt = a then
            nx.tab[e].error_seen := true;
          end;
          if !(st.wt[e].reported & st.wt[e].rep_attempt = a) then
            nx.wt[e].reported    := true;
            nx.wt[e].rep_attempt := a;
            nx.event_q.valid   := true;
            nx.event_q.entry   := e;
            nx.event_q.attempt := a;
          end;
        end;
      else
        nx.result_q.valid := true;
        nx.result_q.okay  := st.b_q.okay;
      end;
      nx.trk[st.b_q.id].valid := false;
    end;

    -- store engine: registered levels
    for f : entry_t do
      nx.busy_q[f] := nx.wt[f].count != 0 | (nx.event_q.valid & nx.event_q.entry = f);
      nx.quiet_q[f] := !(nx.exec.valid & nx.exec.entry = f) &
                       !(exists k : fifo_t do k < nx.fill & nx.fifo[k].entry = f end);
    end;

    canonical(nx);
    st := nx;
  end;
end;

-- -----------------------------------------------------------------------------
-- Invariants
-- -----------------------------------------------------------------------------

invariant "writes belong to the current owner of their entry"
  forall i : id_t do
    !st.trk[i].valid | st.trk[i].kind != WRITE_DATA |
    (st.tab[st.trk[i].entry].used & st.tab[st.trk[i].entry].ring = st.trk[i].ring)
  end;

invariant "outstanding writes of an entry belong to one attempt"
  forall i : id_t do forall k : id_t do
    !(st.trk[i].valid & st.trk[k].valid &
      st.trk[i].kind = WRITE_DATA & st.trk[k].kind = WRITE_DATA &
      st.trk[i].entry = st.trk[k].entry) |
    st.trk[i].attempt = st.trk[k].attempt
  end end;

invariant "write counts match the trackers"
  forall e : entry_t do
    st.wt[e].count =
      (st.trk[0].valid & st.trk[0].kind = WRITE_DATA & st.trk[0].entry = e ? 1 : 0) +
      (st.trk[1].valid & st.trk[1].kind = WRITE_DATA & st.trk[1].entry = e ? 1 : 0)
  end;

invariant "records retire in ring order"
  st.records != RECORD_OUT |
  exists i : id_t do
    st.trk[i].valid & st.trk[i].kind = WRITE_RECORD & st.trk[i].ring = st.tail
  end |
  st.result_q.valid;

invariant "finished jobs have exactly one outcome"
  forall r : ring_t do
    (st.jobs[r].state != JOB_DONE & st.jobs[r].state != JOB_RETIRED) |
    st.jobs[r].status != STATUS_NONE
  end;

liveness "every job reaches its end state"
  quiet();
