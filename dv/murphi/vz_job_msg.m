-- =============================================================================
-- vz_job_msg.m
-- Job lifecycle protocol, message-level model
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------

const
  QUEUES      : 1;
  RING        : 3;
  ENTRIES     : 2;
  LIMBS       : 2;
  RETRY_LIMIT : 1;
  PORT_IDS    : 2;
  CU_DEPTH    : 2;
  SE_DEPTH    : 2;
  WINDOWS     : QUEUES * (RING - 1);

  -- Software gives the window of a quarantined job to a later job only once
  -- QUARANTINED reads zero. False shows the overtaking that the rule avoids.
  SOFTWARE_WAITS : true;

type
  queue_t    : 0..QUEUES-1;
  ring_t     : 0..RING-1;
  pointer_t  : 0..RING;
  entry_t    : scalarset(ENTRIES);
  attempt_t  : 0..RETRY_LIMIT;
  limb_t     : 0..LIMBS-1;
  progress_t : 0..LIMBS;
  id_t       : scalarset(PORT_IDS);
  window_t   : 0..WINDOWS-1;
  epoch_t    : 0..RING*(RETRY_LIMIT+1)-1;

  unit_t         : enum { UNIT_CU, UNIT_SE };
  job_state_t    : enum { JOB_POSTED, JOB_FETCHED, JOB_WAITING, JOB_RUNNING, JOB_DONE, JOB_RETIRED };
  status_t       : enum { STATUS_NONE, STATUS_OK, STATUS_INVALID, STATUS_FAULT, STATUS_DEPENDENCY };
  write_kind_t   : enum { WRITE_NONE, WRITE_DATA, WRITE_RECORD };

  job_t : record
    state  : job_state_t;
    entry  : entry_t;
    status : status_t;
  end;

  -- job table entry as the command processor and integrity unit hold it
  table_t : record
    used        : boolean;
    queue       : queue_t;
    ring        : ring_t;
    attempt     : attempt_t;
    abort       : boolean;
    fatal       : boolean;
    cu_issued   : boolean;
    se_issued   : boolean;
    cu_started  : boolean;
    se_started  : boolean;
    cu_done     : progress_t;
    se_done     : progress_t;
    error_seen  : boolean;
  end;

  filter_t : record
    reported : boolean;
    attempt  : attempt_t;
  end;

  command_t : record
    entry   : entry_t;
    attempt : attempt_t;
  end;

  dispatch_t : record
    valid   : boolean;
    unit    : unit_t;
    entry   : entry_t;
    attempt : attempt_t;
  end;

  exec_t : record
    valid   : boolean;
    entry   : entry_t;
    attempt : attempt_t;
    limb    : limb_t;
  end;

  write_t : record
    kind    : write_kind_t;
    entry   : entry_t;
    attempt : attempt_t;
    queue   : queue_t;
    ring    : ring_t;
    tries   : attempt_t;
  end;

  queue_state_t : record
    fetch      : pointer_t;
    retire     : pointer_t;
    tail       : pointer_t;
    failed     : boolean;
    stopped    : boolean;
  end;

var
  jobs      : array[queue_t] of array[ring_t] of job_t;
  queues    : array[queue_t] of queue_state_t;
  tab       : array[entry_t] of table_t;
  dispatch  : dispatch_t;
  cu_fifo   : array[0..CU_DEPTH-1] of command_t;
  cu_count  : 0..CU_DEPTH;
  cu_exec   : exec_t;
  cu_filter : array[entry_t] of filter_t;
  se_fifo   : array[0..SE_DEPTH-1] of command_t;
  se_count  : 0..SE_DEPTH;
  se_exec   : exec_t;
  se_filter : array[entry_t] of filter_t;
  port      : array[id_t] of write_t;

-- -----------------------------------------------------------------------------
-- Job configuration
-- -----------------------------------------------------------------------------

-- The last job of a queue is wait-flagged and rewrites the window of the
-- queue's first job, the way a host resubmits after a fault.
function window(q : queue_t; r : ring_t) : window_t;
begin
  if r = RING - 1 then
    return q * (RING - 1);
  else
    return q * (RING - 1) + r;
  end;
end;

function wait_flag(q : queue_t; r : ring_t) : boolean;
begin
  return r = RING - 1;
end;

function epoch(r : ring_t; a : attempt_t) : epoch_t;
begin
  return r * (RETRY_LIMIT + 1) + a;
end;

-- -----------------------------------------------------------------------------
-- Levels
-- -----------------------------------------------------------------------------

function busy(e : entry_t) : boolean;
begin
  return exists i : id_t do port[i].kind = WRITE_DATA & port[i].entry = e end;
end;

-- A new attempt's AW waits for the older writes of its entry. Writes of
-- another entry to the same window are not held (software rule below).
function held(e : entry_t; a : attempt_t) : boolean;
begin
  return exists i : id_t do
    port[i].kind = WRITE_DATA & port[i].entry = e & port[i].attempt != a
  end;
end;

-- An entry whose job has faulted and whose writes are still outstanding
-- counts in QUARANTINED.
function quarantined() : boolean;
begin
  return exists e : entry_t do
    tab[e].used & busy(e) &
    (jobs[tab[e].queue][tab[e].ring].state = JOB_DONE |
     jobs[tab[e].queue][tab[e].ring].state = JOB_RETIRED) &
    jobs[tab[e].queue][tab[e].ring].status = STATUS_FAULT
  end;
end;

-- The dispatcher counts as a unit, or a command already on its way would
-- reach the unit after the retry and run as part of the new attempt.
function cp_quiesced(e : entry_t) : boolean;
begin
  return !(dispatch.valid & dispatch.entry = e);
end;

function cu_quiesced(e : entry_t) : boolean;
begin
  return !(cu_exec.valid & cu_exec.entry = e) &
         !(exists k : 0..CU_DEPTH-1 do k < cu_count & cu_fifo[k].entry = e end);
end;

function se_quiesced(e : entry_t) : boolean;
begin
  return !(se_exec.valid & se_exec.entry = e) &
         !(exists k : 0..SE_DEPTH-1 do k < se_count & se_fifo[k].entry = e end);
end;

function free_entries() : 0..ENTRIES;
var n : 0..ENTRIES;
begin
  n := 0;
  for e : entry_t do
    if !tab[e].used then
      n := n + 1;
    end;
  end;
  return n;
end;

function holds_entry(q : queue_t) : boolean;
begin
  return exists e : entry_t do tab[e].used & tab[e].queue = q end;
end;

-- A queue that holds an entry takes another only while more entries stay
-- free than there are queues holding none.
function may_take(q : queue_t) : boolean;
var empty : 0..QUEUES;
begin
  empty := 0;
  for p : queue_t do
    if p != q & !holds_entry(p) then
      empty := empty + 1;
    end;
  end;
  return free_entries() > 0 & (!holds_entry(q) | free_entries() > empty);
end;

function steps_done(e : entry_t) : boolean;
begin
  return tab[e].cu_done = LIMBS & tab[e].se_done = LIMBS;
end;

function job_of(e : entry_t) : job_state_t;
begin
  return jobs[tab[e].queue][tab[e].ring].state;
end;

function quiet() : boolean;
begin
  return (forall i : id_t do port[i].kind = WRITE_NONE end) &
         !dispatch.valid & cu_count = 0 & !cu_exec.valid &
         se_count = 0 & !se_exec.valid &
         (forall q : queue_t do
            queues[q].stopped |
            (forall r : ring_t do jobs[q][r].state = JOB_RETIRED end)
          end) &
         (forall q : queue_t do forall r : ring_t do
            jobs[q][r].state != JOB_RUNNING & jobs[q][r].state != JOB_FETCHED
          end end) &
         (forall e : entry_t do !tab[e].used | queues[tab[e].queue].stopped end);
end;

-- -----------------------------------------------------------------------------
-- State changes
-- -----------------------------------------------------------------------------

procedure clear_steps(e : entry_t);
begin
  tab[e].abort      := false;
  tab[e].fatal      := false;
  tab[e].cu_issued  := false;
  tab[e].se_issued  := false;
  tab[e].cu_started := false;
  tab[e].se_started := false;
  tab[e].cu_done    := 0;
  tab[e].se_done    := 0;
  tab[e].error_seen := false;
end;

procedure drop_steps(e : entry_t);
begin
  undefine tab[e].abort;
  undefine tab[e].fatal;
  undefine tab[e].cu_issued;
  undefine tab[e].se_issued;
  undefine tab[e].cu_started;
  undefine tab[e].se_started;
  undefine tab[e].cu_done;
  undefine tab[e].se_done;
  undefine tab[e].error_seen;
end;

procedure clear_filter(var f : filter_t);
begin
  f.reported := false;
  undefine f.attempt;
end;

procedure set_outcome(q : queue_t; r : ring_t; s : status_t);
begin
  assert jobs[q][r].status = STATUS_NONE "job given a second outcome";
  jobs[q][r].status := s;
  jobs[q][r].state  := JOB_DONE;
end;

procedure start_job(q : queue_t; r : ring_t);
begin
  jobs[q][r].state := JOB_RUNNING;
  clear_steps(jobs[q][r].entry);
end;

-- Integrity unit: the first uncorrected error of the running attempt aborts
-- it, anything else is stale and dropped.
procedure error_event(e : entry_t; a : attempt_t);
begin
  if tab[e].used then
    if job_of(e) = JOB_RUNNING & tab[e].attempt = a then
      tab[e].abort := true;
    else
      assert !(jobs[tab[e].queue][tab[e].ring].status = STATUS_OK &
               tab[e].attempt = a)
        "error event for an attempt that already closed OK";
    end;
  end;
end;

-- First-error filter of one unit
function filter_passes(f : filter_t; a : attempt_t) : boolean;
begin
  return !(f.reported & f.attempt = a);
end;

procedure filter_set(var f : filter_t; a : attempt_t);
begin
  f.reported := true;
  f.attempt  := a;
end;

procedure cu_pop();
begin
  for k : 0..CU_DEPTH-2 do
    cu_fifo[k] := cu_fifo[k + 1];
  end;
  undefine cu_fifo[CU_DEPTH - 1];
  cu_count := cu_count - 1;
end;

procedure se_pop();
begin
  for k : 0..SE_DEPTH-2 do
    se_fifo[k] := se_fifo[k + 1];
  end;
  undefine se_fifo[SE_DEPTH - 1];
  se_count := se_count - 1;
end;

procedure reset_all();
begin
  for q : queue_t do
    for r : ring_t do
      jobs[q][r].state  := JOB_POSTED;
      undefine jobs[q][r].entry;
      jobs[q][r].status := STATUS_NONE;
    end;
    queues[q].fetch   := 0;
    queues[q].retire  := 0;
    queues[q].tail    := 0;
    queues[q].failed  := false;
    queues[q].stopped := false;
  end;
  for e : entry_t do
    undefine tab[e];
    tab[e].used := false;
    clear_filter(cu_filter[e]);
    clear_filter(se_filter[e]);
  end;
  undefine dispatch;
  dispatch.valid := false;
  undefine cu_fifo;
  cu_count := 0;
  undefine cu_exec;
  cu_exec.valid := false;
  undefine se_fifo;
  se_count := 0;
  undefine se_exec;
  se_exec.valid := false;
  for i : id_t do
    undefine port[i];
    port[i].kind := WRITE_NONE;
  end;
end;

startstate "reset"
begin
  reset_all();
end;

-- -----------------------------------------------------------------------------
-- Host
-- -----------------------------------------------------------------------------

-- Clearing the failed bit lets the wait-flagged job, which rewrites the
-- window of the queue's first job, run after a fault.
ruleset q : queue_t do
  rule "host clears failed bit"
    queues[q].failed & (!SOFTWARE_WAITS | !quarantined())
  ==>
  begin
    queues[q].failed := false;
  end;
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
-- Command processor: fetch, validation, admission
-- -----------------------------------------------------------------------------

ruleset q : queue_t; e : entry_t do
  rule "fetch descriptor"
    !queues[q].stopped & queues[q].fetch < RING & !tab[e].used & may_take(q)
  ==>
  var r : ring_t;
  begin
    assert !busy(e) "entry reused with a write of its previous owner outstanding";
    assert cu_quiesced(e) & se_quiesced(e) & !(dispatch.valid & dispatch.entry = e)
      "entry reused with a command of its previous owner queued";
    r := queues[q].fetch;
    jobs[q][r].state := JOB_FETCHED;
    jobs[q][r].entry := e;
    tab[e].used    := true;
    tab[e].queue   := q;
    tab[e].ring    := r;
    tab[e].attempt := 0;
    queues[q].fetch := queues[q].fetch + 1;
  end;
end;

ruleset q : queue_t; r : ring_t do
  rule "descriptor valid"
    jobs[q][r].state = JOB_FETCHED
  ==>
  begin
    if wait_flag(q, r) then
      jobs[q][r].state := JOB_WAITING;
    else
      start_job(q, r);
    end;
  end;

  rule "descriptor invalid"
    jobs[q][r].state = JOB_FETCHED
  ==>
  begin
    set_outcome(q, r, STATUS_INVALID);
  end;

  rule "wait-flagged job admitted"
    jobs[q][r].state = JOB_WAITING & queues[q].tail = r
  ==>
  begin
    if queues[q].failed then
      set_outcome(q, r, STATUS_DEPENDENCY);
    else
      start_job(q, r);
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Command processor: dispatch
-- -----------------------------------------------------------------------------

ruleset e : entry_t do
  rule "dispatch compute step"
    tab[e].used & job_of(e) = JOB_RUNNING & !tab[e].abort &
    !dispatch.valid & !tab[e].cu_issued
  ==>
  begin
    dispatch.valid   := true;
    dispatch.unit    := UNIT_CU;
    dispatch.entry   := e;
    dispatch.attempt := tab[e].attempt;
    tab[e].cu_issued := true;
  end;

  rule "dispatch store step"
    tab[e].used & job_of(e) = JOB_RUNNING & !tab[e].abort &
    !dispatch.valid & tab[e].cu_started & !tab[e].se_issued
  ==>
  begin
    dispatch.valid   := true;
    dispatch.unit    := UNIT_SE;
    dispatch.entry   := e;
    dispatch.attempt := tab[e].attempt;
    tab[e].se_issued := true;
  end;
end;

rule "command reaches unit FIFO"
  dispatch.valid &
  ((dispatch.unit = UNIT_CU & cu_count < CU_DEPTH) |
   (dispatch.unit = UNIT_SE & se_count < SE_DEPTH))
==>
begin
  assert tab[dispatch.entry].used & job_of(dispatch.entry) = JOB_RUNNING &
         tab[dispatch.entry].attempt = dispatch.attempt
    "step command arrives for an attempt that is not running";
  if dispatch.unit = UNIT_CU then
    cu_fifo[cu_count].entry   := dispatch.entry;
    cu_fifo[cu_count].attempt := dispatch.attempt;
    cu_count := cu_count + 1;
  else
    se_fifo[se_count].entry   := dispatch.entry;
    se_fifo[se_count].attempt := dispatch.attempt;
    se_count := se_count + 1;
  end;
  undefine dispatch;
  dispatch.valid := false;
end;

-- -----------------------------------------------------------------------------
-- Compute unit
-- -----------------------------------------------------------------------------

rule "compute step starts"
  !cu_exec.valid & cu_count > 0 & !tab[cu_fifo[0].entry].abort
==>
var e : entry_t;
begin
  e := cu_fifo[0].entry;
  assert tab[e].used & job_of(e) = JOB_RUNNING & tab[e].attempt = cu_fifo[0].attempt
    "compute unit starts a step of an attempt that is not running";
  cu_exec.valid   := true;
  cu_exec.entry   := e;
  cu_exec.attempt := cu_fifo[0].attempt;
  cu_exec.limb    := 0;
  tab[e].cu_started := true;
  cu_pop();
end;

rule "compute unit drops aborted commands"
  exists k : 0..CU_DEPTH-1 do k < cu_count & tab[cu_fifo[k].entry].abort end
==>
var n : 0..CU_DEPTH;
begin
  n := 0;
  for k : 0..CU_DEPTH-1 do
    if k < cu_count then
      if !tab[cu_fifo[k].entry].abort then
        cu_fifo[n] := cu_fifo[k];
        n := n + 1;
      end;
    end;
  end;
  for k : 0..CU_DEPTH-1 do
    if k >= n then
      undefine cu_fifo[k];
    end;
  end;
  cu_count := n;
end;

rule "compute limb finished"
  cu_exec.valid & !tab[cu_exec.entry].abort
==>
var e : entry_t;
begin
  e := cu_exec.entry;
  assert tab[e].attempt = cu_exec.attempt "compute progress for a stale attempt";
  tab[e].cu_done := tab[e].cu_done + 1;
  if cu_exec.limb = LIMBS - 1 then
    undefine cu_exec;
    cu_exec.valid := false;
  else
    cu_exec.limb := cu_exec.limb + 1;
  end;
end;

-- The limb stays unfinished, so the step waits for the abort.
rule "compute residue error"
  cu_exec.valid & filter_passes(cu_filter[cu_exec.entry], cu_exec.attempt)
==>
var e : entry_t;
begin
  e := cu_exec.entry;
  if tab[e].attempt = cu_exec.attempt then
    tab[e].error_seen := true;
  end;
  filter_set(cu_filter[e], cu_exec.attempt);
  error_event(e, cu_exec.attempt);
end;

rule "compute unit leaves aborted step"
  cu_exec.valid & tab[cu_exec.entry].abort
==>
begin
  undefine cu_exec;
  cu_exec.valid := false;
end;

-- -----------------------------------------------------------------------------
-- Store engine: commands and AW
-- -----------------------------------------------------------------------------

rule "store step starts"
  !se_exec.valid & se_count > 0 & !tab[se_fifo[0].entry].abort
==>
var e : entry_t;
begin
  e := se_fifo[0].entry;
  assert tab[e].used & job_of(e) = JOB_RUNNING & tab[e].attempt = se_fifo[0].attempt
    "store engine starts a step of an attempt that is not running";
  se_exec.valid   := true;
  se_exec.entry   := e;
  se_exec.attempt := se_fifo[0].attempt;
  se_exec.limb    := 0;
  tab[e].se_started := true;
  se_pop();
end;

rule "store engine drops aborted commands"
  exists k : 0..SE_DEPTH-1 do k < se_count & tab[se_fifo[k].entry].abort end
==>
var n : 0..SE_DEPTH;
begin
  n := 0;
  for k : 0..SE_DEPTH-1 do
    if k < se_count then
      if !tab[se_fifo[k].entry].abort then
        se_fifo[n] := se_fifo[k];
        n := n + 1;
      end;
    end;
  end;
  for k : 0..SE_DEPTH-1 do
    if k >= n then
      undefine se_fifo[k];
    end;
  end;
  se_count := n;
end;

rule "store engine leaves aborted step"
  se_exec.valid & tab[se_exec.entry].abort
==>
begin
  undefine se_exec;
  se_exec.valid := false;
end;

ruleset i : id_t do
  rule "store presents AW"
    se_exec.valid & !tab[se_exec.entry].abort & port[i].kind = WRITE_NONE &
    tab[se_exec.entry].cu_done > se_exec.limb &
    !held(se_exec.entry, se_exec.attempt)
  ==>
  var e : entry_t;
  begin
    e := se_exec.entry;
    assert tab[e].attempt = se_exec.attempt "store progress for a stale attempt";
    port[i].kind    := WRITE_DATA;
    port[i].entry   := e;
    port[i].attempt := se_exec.attempt;
    port[i].queue   := tab[e].queue;
    port[i].ring    := tab[e].ring;
    tab[e].se_done  := tab[e].se_done + 1;
    if se_exec.limb = LIMBS - 1 then
      undefine se_exec;
      se_exec.valid := false;
    else
      se_exec.limb := se_exec.limb + 1;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Store engine: B responses
-- -----------------------------------------------------------------------------

ruleset i : id_t; okay : boolean do
  rule "B response"
    port[i].kind != WRITE_NONE
  ==>
  var e : entry_t;
      a : attempt_t;
      q : queue_t;
      r : ring_t;
  begin
    q := port[i].queue;
    r := port[i].ring;
    if port[i].kind = WRITE_DATA then
      e := port[i].entry;
      a := port[i].attempt;
      for j : id_t do
        if j != i & port[j].kind = WRITE_DATA then
          assert !(window(port[j].queue, port[j].ring) = window(q, r) &
                   epoch(port[j].ring, port[j].attempt) < epoch(r, a))
            "write of an earlier attempt still outstanding when a later one is acknowledged";
        end;
      end;
      if !okay then
        if tab[e].used & job_of(e) = JOB_RUNNING & tab[e].attempt = a then
          tab[e].error_seen := true;
        end;
        if filter_passes(se_filter[e], a) then
          filter_set(se_filter[e], a);
          error_event(e, a);
        end;
      end;
      undefine port[i];
      port[i].kind := WRITE_NONE;
    else
      if okay then
        assert r = queues[q].tail "completion records acknowledged out of ring order";
        queues[q].tail := queues[q].tail + 1;
        jobs[q][r].state := JOB_RETIRED;
        if jobs[q][r].status != STATUS_OK then
          queues[q].failed := true;
        end;
        undefine port[i];
        port[i].kind := WRITE_NONE;
      elsif port[i].tries < RETRY_LIMIT then
        port[i].tries := port[i].tries + 1;
      else
        queues[q].stopped := true;
        undefine port[i];
        port[i].kind := WRITE_NONE;
      end;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Integrity unit
-- -----------------------------------------------------------------------------

ruleset e : entry_t do
  rule "retry or fault after quiescence"
    tab[e].used & job_of(e) = JOB_RUNNING & tab[e].abort &
    cp_quiesced(e) & cu_quiesced(e) & se_quiesced(e)
  ==>
  begin
    if tab[e].attempt < RETRY_LIMIT & !tab[e].fatal then
      tab[e].attempt := tab[e].attempt + 1;
      clear_steps(e);
    else
      set_outcome(tab[e].queue, tab[e].ring, STATUS_FAULT);
      drop_steps(e);
    end;
  end;

  -- Writes of an aborted or older attempt are still outstanding.
  rule "second timeout"
    tab[e].used & job_of(e) = JOB_RUNNING & !tab[e].fatal &
    exists i : id_t do
      port[i].kind = WRITE_DATA & port[i].entry = e &
      (port[i].attempt < tab[e].attempt |
       (port[i].attempt = tab[e].attempt & tab[e].abort))
    end
  ==>
  begin
    tab[e].fatal := true;
    tab[e].abort := true;
  end;

  -- The drain term is the proposed extension of the watchdog, without which
  -- a B withheld from a job that is not aborted hangs it with no fault.
  rule "watchdog expiry"
    tab[e].used & job_of(e) = JOB_RUNNING & !tab[e].abort &
    ((tab[e].se_started & tab[e].se_done < LIMBS) |
     (steps_done(e) & busy(e)))
  ==>
  begin
    tab[e].error_seen := true;
    error_event(e, tab[e].attempt);
  end;

  -- close_req and its close_rsp in the next cycle, taken as one step here
  rule "close attempt"
    tab[e].used & job_of(e) = JOB_RUNNING & !tab[e].abort &
    steps_done(e) & !busy(e)
  ==>
  begin
    assert !tab[e].error_seen "attempt closed OK after an uncorrected error";
    set_outcome(tab[e].queue, tab[e].ring, STATUS_OK);
    drop_steps(e);
  end;

  rule "entry released"
    tab[e].used & job_of(e) = JOB_RETIRED & !busy(e)
  ==>
  begin
    undefine jobs[tab[e].queue][tab[e].ring].entry;
    undefine tab[e];
    tab[e].used := false;
    clear_filter(cu_filter[e]);
    clear_filter(se_filter[e]);
  end;
end;

-- -----------------------------------------------------------------------------
-- Command processor: retirement
-- -----------------------------------------------------------------------------

ruleset q : queue_t; i : id_t do
  rule "completion record presented"
    !queues[q].stopped & queues[q].retire < RING &
    jobs[q][queues[q].retire].state = JOB_DONE & port[i].kind = WRITE_NONE &
    queues[q].tail = queues[q].retire
  ==>
  begin
    port[i].kind  := WRITE_RECORD;
    port[i].queue := q;
    port[i].ring  := queues[q].retire;
    port[i].tries := 0;
    queues[q].retire := queues[q].retire + 1;
  end;
end;

-- -----------------------------------------------------------------------------
-- Invariants
-- -----------------------------------------------------------------------------

invariant "writes belong to the current owner of their entry"
  forall i : id_t do
    port[i].kind != WRITE_DATA |
    (tab[port[i].entry].used &
     tab[port[i].entry].queue = port[i].queue &
     tab[port[i].entry].ring = port[i].ring)
  end;

invariant "retired jobs have exactly one outcome"
  forall q : queue_t do forall r : ring_t do
    (jobs[q][r].state != JOB_DONE & jobs[q][r].state != JOB_RETIRED) |
    jobs[q][r].status != STATUS_NONE
  end end;

invariant "running jobs have no outcome"
  forall q : queue_t do forall r : ring_t do
    jobs[q][r].state != JOB_RUNNING | jobs[q][r].status = STATUS_NONE
  end end;

liveness "every job reaches its end state"
  quiet();
