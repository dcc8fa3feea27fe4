..
   =============================================================================
   lifecycle.rst : job lifecycle protocol as model-checked
   =============================================================================

######################
Job Lifecycle Protocol
######################

.. sectnum::

A job holds one job-table entry from its descriptor fetch until it has retired
and the last AXI transaction issued for it has completed. Its attempts are
numbered from zero, and every command, event, tracker and counter that refers
to the job carries the pair (entry, attempt). The integrity unit owns the
outcome of each attempt, the command processor owns admission, dispatch and
retirement, and the store engine owns the write tracking that tells both of
them when the job's writes are done.

The rules below are the ones checked by the two Murphi models in
``dv/murphi``, including the changes that the models showed to be needed.
They refine the Vierzon-FHE Architecture, sections 3, 4 and 7.

Rules
=====

Normal operation
----------------

1. An entry is taken when the descriptor fetch is issued. A queue that holds
   an entry takes another only while more entries stay free than there are
   queues holding none.
2. A job flagged wait-for-previous is admitted only when every earlier job of
   its queue has retired. If any earlier job of the queue retired with a
   status other than OK since the host last cleared the queue's failed bit,
   it retires DEPENDENCY without running. The failed bit and the completion
   tail pointer are updated in the same cycle, and a hardware set of the
   failed bit wins over a host clear in the same cycle.
3. Steps are dispatched in program order into the units' command FIFOs. A
   unit reports step start and each limb finished, a limb only after every
   check covering it has passed. A STORE limb counts as finished no earlier
   than the presentation of its AW.
4. The store engine allocates the tracker and counts the write against the
   entry in the cycle it presents the AW, not at the handshake. Its busy bit
   for the entry is high while any write of the entry, of any attempt, is
   counted, and stays high until the integrity unit has taken any B-error
   event of the entry.
5. When all steps of the attempt are done and the store engine's busy bit is
   low, the command processor sends close_req. The integrity unit answers
   close_rsp in the next cycle, with ok only if no uncorrected error of the
   attempt was recorded before or in the cycle in which it sees the request.
   After ok the job is complete and its region is freed.
6. Jobs retire in ring order per queue. Each queue has at most one
   completion record outstanding, and the tail pointer advances on its OKAY
   response. A job has retired when its record is acknowledged OKAY. On an
   error response the record is rewritten up to the retry limit, after which
   the queue stops with a fault record and the other queues go on.
7. An entry is released when it has retired and the busy bits of the load and
   store engines are both low. On release the units clear their state for
   the entry, including their first-error filters.

Abort and retry
---------------

8. Each unit reports only the first error of each attempt. Its first-error
   filter holds the attempt number it reported, so an error of an older
   attempt neither passes as nor blocks the first error of the current one.
9. The first uncorrected error of the running attempt raises abort_mask for
   the entry. Events of any other attempt, or for an entry with no running
   attempt, are dropped.
10. The units stop starting work for a masked entry, drop all its queued
    commands at once, leave the running step at a limb boundary and raise
    quiesced when they hold no work for it. The dispatcher is one of these
    units. It stops dispatching for the entry and is quiesced only when no
    command of the entry is on its way to a unit FIFO.
11. The store engine presents no new AW for a masked entry. An AW already
    presented completes, and the rest of its burst carries WSTRB zero.
12. When every unit is quiesced, the integrity unit restarts the job from
    step 0 with the next attempt number if the attempts are below the retry
    limit and no second timeout has expired, and otherwise decides its fault.
    The fault record is pushed and the region freed when the fault is
    decided, and the job then retires FAULT in ring order by rule 6. In the
    models a FAULT job may retire before its writes complete, and its entry
    stays held by rule 7. The RTL lets it do so only after the second
    timeout (section `Implementation choices`_).
13. The store engine holds an AW while a write of an older attempt of the
    same entry is outstanding. Writes of another entry to the same window
    are not held. Software must not give the window of a job whose entry is
    quarantined to another job until the entry leaves quarantine.
14. If writes of an aborted attempt are still outstanding when the second
    timeout expires, the running attempt is aborted, the fault is decided
    without retry, the job retires FAULT by rules 6 and 12, and the entry
    stays quarantined until the writes complete or the block is reset.

B-error timing
--------------

The cycle-level model fixes the latency of the B-error path. The timing of
an error response on the last write of a job is listed below, from the B
handshake in cycle t.

.. list-table:: B error on the last write of a job
   :header-rows: 1
   :widths: 8 36 28 28

   * - Cycle
     - Store engine
     - Integrity unit
     - Command processor
   * - t
     - B handshake, registered
     -
     -
   * - t+1
     - tracker read and freed, count to zero, event registered, busy kept
       high
     -
     -
   * - t+2
     - event taken by the integrity input register, busy falls
     -
     -
   * - t+3
     -
     - error recorded, abort_mask set
     - sees busy low, registers close_req
   * - t+4
     -
     - sees close_req, answers not ok
     -

Rule 4 alone gives one cycle of margin, and rule 5 alone closes the race as
well. Both are kept.

Decisions
=========

The architecture left the following points open. The models were checked
with the choice shown, and a choice that a counterexample forced names it
(section `Counterexamples and tests`_).

.. list-table:: Decisions taken while modelling
   :header-rows: 1
   :widths: 34 66

   * - Point
     - Choice
   * - When a job has retired
     - When its completion record is acknowledged OKAY (rule 6).
   * - Completion records in flight
     - One per queue (rule 6, LC-4).
   * - Dispatcher and quiescence
     - The dispatcher counts as a unit (rule 10, LC-1).
   * - First-error filter
     - Tagged with the attempt and cleared at release (rules 7 and 8,
       LC-2, LC-3).
   * - AW hold
     - Same entry only. A window shared with a quarantined entry is left to
       the software rule (rule 13, LC-5).
   * - Store busy bit
     - Counted from AW presentation and held until the error event is taken
       (rule 4, LC-6, LC-7, LC-8).
   * - FAULT before drain
     - The job retires at once and the entry is held, rather than the
       completion record waiting behind a hung interconnect (rule 12). The
       RTL keeps this for the second timeout only.
   * - Dropping queued commands
     - All at once, so an abort never waits behind another entry's stalled
       STORE (rule 10).
   * - Failed bit, set and clear in one cycle
     - The set wins (rule 2).
   * - Stopped queue
     - Its jobs run to an outcome and keep their entries. Other queues go on.

Models
======

Both models are written in Murphi and checked with rumur. ``make model``
(or ``make -f dv/murphi/model.mk model``) generates each verifier, compiles
it with ``-O2 -mcx16`` into ``build/model`` and runs it, and fails if rumur
or the compiler fails, if the verifier reports any error, or if a run takes
longer than five minutes. It is not part of CI.

Properties
----------

The message model checks the following properties. The properties of the
store pipeline model are listed in its own section.

.. list-table:: Properties of the message model
   :header-rows: 1
   :widths: 40 60

   * - Property
     - Check
   * - One outcome per job
     - Assertion when an outcome is set, and no OK outcome after an
       uncorrected error of that attempt
   * - Write order per window
     - No write of an earlier attempt, or of an earlier job with the same
       window, is outstanding when a later write to the window is
       acknowledged
   * - Ring order
     - Completion records are acknowledged in ring order per queue
   * - Entry reuse
     - At allocation, no write, command or error event of the previous owner
       is outstanding, and every outstanding write belongs to the current
       owner of its entry
   * - Unexpected messages
     - A command, step start, limb report or event for an attempt that is not
       running, and an error after OK, is an assertion failure
   * - No deadlock
     - Deadlock detection, and a liveness property that the end state (every
       job retired, or its queue stopped) is reachable from every state

Liveness assumes that every withheld B response is returned at some point,
however late. Both models undefine every field that is not in use (idle
registers, free table rows, the fields of a finished job), so that states
differing only there are counted once.

Message model
-------------

``vz_job_msg.m`` holds the command processor (fetch, validation, admission,
dispatch through a one-command register, retirement), one compute unit, the
store engine with one AXI port and two outstanding writes, and the integrity
unit. One queue carries three jobs in two entries. Jobs 0 and 1 run side by
side, and job 2 is wait-flagged and rewrites job 0's window, as a host does
when it resubmits after a fault. Each job is a compute step of two limbs and
a STORE chained on it limb by limb, and the retry limit is one. Descriptors
may fail validation, residue errors may hit any compute limb, SLVERR may
answer any B (completion records included), B responses may be withheld
past the second timeout, and the watchdog may expire while a STORE runs or
while the job waits for its writes, so errors arrive during aborts and
retries too. Entries and write IDs are scalarsets, so rumur's symmetry
reduction applies.

The store engine holds an AW only behind older writes of its own entry, as
the RTL does. The writes of a job that retired FAULT with DRAIN_TIMEOUT
are not held, and the model instead follows the software rule of the
Interface Datasheet, section Abort, fence and retry. An entry counts as
quarantined while its job has a FAULT outcome and a write of the entry is
outstanding, and the host clears the queue's failed bit, which is what lets
job 2 run in job 0's window after a fault, only while no entry is
quarantined. With this rule the write-order property holds.

The constant ``SOFTWARE_WAITS`` selects the rule. Set to false, the host
may clear the failed bit at any time, and the verifier stops after 189,540
states with a 51-step trace of LC-5. Job 0 presents an AW, its watchdog
expires while the B is withheld, and the second timeout retires it FAULT
with the entry quarantined. Job 1 faults after two residue errors. The host
clears the failed bit, job 2 takes job 1's released entry, and the B of its
first write is returned while job 0's write is still outstanding, which
fails the write-order assertion. The top-level test of LC-5 follows the
software rule.

It leaves out the load engine (its busy bit is taken as low), the W channel
(AW and its beats are one action), descriptor reads and refetches, region
allocation (every job fits), full completion rings, reset, the fault-record
queue and the abort bound. Events reach the integrity unit in the step that
raises them, and close_req with its close_rsp is one step. The second queue
is left out because the entry rule of rule 1 needs three entries and four
jobs before a queue has two jobs in flight and an entry is reused, and that
model had passed 97 million states after ten minutes without finishing.

Store pipeline model
--------------------

``vz_store_pipe.m`` advances the store engine one clock per rule, as the
Interface Datasheet describes it in sections Store steps, Abort, fence and
retry, and Ordering. Its state is listed below.

.. list-table:: State of the store pipeline model
   :header-rows: 1
   :widths: 30 70

   * - Part
     - Fields
   * - Step records
     - job, attempt, step, next limb, ready, in service, and the rotation
       pointer
   * - Job levels
     - attempt of the latest accepted STORE, registered fence mask,
       registered stale level (a limb entry of another attempt is
       outstanding), registered busy level
   * - Limb in service
     - record, job, attempt, step, limb, burst kind, limb entry
   * - Limb entries
     - job, attempt, step, limb, write count, closed, error, and the job's
       error flag
   * - Port
     - AW register, write trackers, burst queue between AW and the last W
       beat, beat counter, W register with WSTRB and WLAST, B register with
       the tracker read out
   * - Errors
     - first-error filter per job, event register, integrity input register
   * - Command processor and integrity unit
     - phase, attempt, abort mask, STOREs dispatched, limbs finished per
       step, close_req, and two check flags (an uncorrected error or a
       beat without strobes in the attempt)

Two jobs share two step records, one port with two write trackers and two
queue places, and two limb entries. A limb is one data burst of two beats
and a single-beat trailer. Job 0 has a STORE of one limb chained on a
producer and is retried once. Job 1 has a STORE of two limbs with no
producer, so its next limb is ready at once, and an abort faults it. Each
cycle takes AWREADY, WREADY, any B whose burst has been sent, with either
response, and one side input: a producer limb of job 0 finished, an error
of job 0 from another unit, or the restart or fault of an aborted job.

A STORE is accepted into a free record while its job holds fewer than two.
When the pipeline is free, the next record in rotation that is ready, not
in service, not fenced by the abort mask and not stale takes it for one
limb. The limb's data burst needs the AW register, a tracker, a queue place
and a limb entry, and both bursts wait while a limb entry of the job holds
another attempt. After its trailer the record waits for its producer or
its next turn. W beats leave in queue order, and a beat loaded into the W
register after the registered mask has risen carries WSTRB zero. The
B-error path keeps the timing of section `B-error timing`_. These are the
only stalls, and the only bypass is the close check, in which an error
taken in the cycle of close_req already counts.

The writer had to decide the following points, which the datasheet leaves
open.

* The integrity unit restarts an aborted job as soon as the store engine
  holds no record of it and no limb of it is in service, even while its
  writes are outstanding. The RTL restarts only when the busy bit is low,
  which is one of the behaviours of the model, and the early restart is
  what exercises the retry fence.
* The trailer is issued right after the limb's data burst. The trailer's
  parking slot and the checksum accumulators, the address generation
  latency and the one-record-per-cycle producer polling are stalls that
  the datasheet does not state, so they are left out. A producer limb
  becomes ready through a side input in any cycle.
* A limb entry of an attempt that is no longer running retires without a
  limb report, and only the running attempt's reports count.

The properties checked are listed below.

.. list-table:: Properties of the store pipeline model
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Check
   * - Retry fence
     - At every AW, no write of an earlier attempt of the job is
       outstanding, and a record of a fenced job never enters the burst
       pipeline, so it delays no other job
   * - Resources
     - At most two records per job, only the limb in service holds an open
       limb entry, and every live tracker is counted in its job's limb entry
   * - Data
     - A job closes OK only with no uncorrected error and every beat of the
       attempt sent with strobes, every B is counted against the limb that
       issued the burst, and no write error arrives for an attempt that
       closed OK
   * - Order
     - W beats of a burst in order with WLAST on the last one, and the limbs
       of a step finished in limb order
   * - No deadlock
     - The end state (both jobs OK or FAULT, every table empty) is
       reachable from every state

Two changed copies of the model were run to show that the fence checks
can fail. With the stale level and the issue fence removed, the pipeline
invariant fails, and with that invariant removed as well, the AW assertion
fails on a retried attempt's first burst.

It leaves out the load engine, more than one port, the scratchpad read side
(every beat is ready when W takes it), the output pipeline beyond the W
register, window and extent checks, poisoned beats, completion records and
ring retirement, a third STORE of one job, entry reuse and quarantine, the
watchdog and the drain timer, and more than one side input per cycle. With
a retry of job 1 and errors of job 1 from other units, the run had passed
1.2 million states after five minutes without finishing, and with a second
STORE step of job 1 as well it had passed 2 million. The first version of this
model, which ran one STORE step at a time with completion records and entry
reuse, found LC-6 to LC-8. The present one keeps the B-error path and the
close check of LC-6 and LC-8, and entry reuse (LC-7) is covered by its
top-level test only.

Results
-------

The results of ``make model`` are listed below. It ran with
``taskset -c 2-7`` on a machine shared with other jobs (load average about
20), so the times are upper bounds. The liveness pass is single-threaded
and takes half or more of each run.

.. list-table:: Model runs
   :header-rows: 1
   :widths: 30 20 20 15 15

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - ``vz_job_msg``
     - 1,209,075
     - 5,516,586
     - 69 s
     - no error
   * - ``vz_store_pipe``
     - 365,411
     - 2,733,375
     - 144 s
     - no error

Counterexamples and tests
=========================

Each counterexample below was found by a model with the rule in question
taken as first stated, and each fix is in the rules above. The tests are for
the top-level testbench.

.. list-table:: Counterexamples
   :header-rows: 1
   :widths: 6 30 32 32

   * - ID
     - Failing case
     - Stimulus
     - Expected outcome
   * - LC-1
     - A residue error aborts a job while its STORE command sits in the
       dispatch register. Compute and store are quiesced, the job restarts,
       and the attempt-0 STORE then reaches the store FIFO as part of
       attempt 1 (message model).
     - Residue error forced on the first compute limb in the cycle the
       dispatcher issues the job's chained STORE.
     - No AW tagged attempt 0. The job completes OK with two attempts, its
       data written once.
   * - LC-2
     - With an untagged filter cleared at restart, the late SLVERR of the
       aborted attempt's second write sets the filter, so both write errors
       of attempt 1 are suppressed and the job retires OK (message model).
     - Two-limb STORE. SLVERR on the first B, the second B held until the
       retry has started and then SLVERR, then SLVERR on a B of attempt 1.
     - Status FAULT with two attempts and cause SLVERR.
   * - LC-3
     - A job faults after the second timeout. Its withheld B returns SLVERR
       and sets the store filter for attempt 0. The next owner of the entry
       then has its own first write error suppressed and retires OK
       (message model).
     - Residue error on a job's second compute limb while the B of its first
       write is withheld. The second timeout expires, then that B returns
       SLVERR. The next job to take the entry gets SLVERR on its first
       write.
     - First job FAULT, entry released after the B. Second job retried (two
       attempts), never OK with a failed write.
   * - LC-4
     - Two completion records of one queue are in flight and the second is
       acknowledged first, so the tail passes a record that is not yet
       written and may later fail (message model).
     - Two jobs of one queue finish together. The B of the first record is
       held, then SLVERR twice.
     - The second record is not presented before the first is acknowledged.
       The queue stops with a fault record and its tail before the first job.
   * - LC-5
     - A faulted job's write, withheld past the second timeout, is still
       outstanding when the host resubmits into the same window. The new
       job's write is acknowledged first, and the old write may land on top
       of it (message model).
     - Abort a job with its AW presented and its B withheld past the second
       timeout. Clear the failed bit and resubmit the job wait-flagged with
       the same window, then return the old B.
     - The new job's first AW waits for the old B. The new job completes OK
       and memory holds its data.
   * - LC-6
     - DR-6 at cycle level. Busy falls when the count reaches zero and the
       close check ignores an error taken in the close cycle. SLVERR on the
       last B leaves the event in the integrity input register while
       close_rsp says ok (pipeline model).
     - SLVERR on the last B of the last limb of a job that has no other
       error.
     - Exactly one completion record, with two attempts and OK, or FAULT if
       the retry also fails.
   * - LC-7
     - Busy falls while the B-error event is still on its way. A FAULT
       job's entry is released and taken by the next job with the event of
       the previous owner in flight, where an equal attempt number would
       abort the new owner (pipeline model).
     - B of an aborted job withheld past the second timeout, then SLVERR
       just after its completion record is acknowledged, with a fetched job
       waiting for a free entry.
     - The next job completes OK with one attempt, and only one fault record
       exists.
   * - LC-8
     - The write is counted at the AW handshake. With AWREADY low on the
       last AW, busy is low, the job closes OK, and the write then fails
       (pipeline model).
     - AWREADY held low for 100 cycles on the last AW of a job, then SLVERR
       on its B.
     - The job does not close before the B. It is retried and completes OK
       with two attempts.

Open points
===========

Two further findings are not violations of the properties above, and the
models keep the rules as stated.

The store engine's AW hold (rule 13) stops its command FIFO. While the
retry of one entry waits for an older write, the STOREs of every other
entry wait behind it until that write is acknowledged or the second timeout
expires, which contradicts the Vierzon-FHE Architecture, section 7 ("other
jobs and queues are not stalled"). The message model reaches this state.
Moving the hold into the dispatcher, which would not issue such a STORE step
until the older writes of its entry are acknowledged, removes the stall. A run of the message model with that
change also passed every check. The test holds the B of one job's aborted
write, runs a STORE of another queue, and expects that STORE to complete
before the B is returned.

The watchdog counts only while a step runs. A B response withheld from a job
that has not been aborted therefore hangs the job and, through ring order,
its queue, with no fault and no timeout. The models include the proposed
fix, a watchdog that also counts while a job waits for its writes with all
steps done, and show that the abort, retry and second timeout then end
such a job as FAULT with its entry quarantined. The liveness check cannot
show the hang itself, because it assumes that every B returns. The test
withholds the last B of a job indefinitely and expects FAULT within the
watchdog budget plus the second timeout, with the other queues still
completing.

Implementation choices
======================

The RTL takes the rules above with the refinements listed below. Each one
narrows the behaviour that the models allow, except where it says
otherwise.

.. list-table:: Refinements in the RTL
   :header-rows: 1
   :widths: 30 70

   * - Rule
     - Refinement
   * - 12, 13 (same entry)
     - The integrity unit restarts an aborted job, or decides its fault, only
       when no unit is busy with its entry, and the load and store engines
       stay busy while any AXI transaction of the entry is outstanding. A
       retry therefore never starts with a write of an older attempt
       outstanding, the AW hold of rule 13 never stalls the store engine for
       the same entry, and the stall named in the first open point cannot
       arise.
   * - 12, 14 (FAULT)
     - A job whose fault is decided by rule 12 has no read or write of its
       aborted attempt outstanding, so it retires FAULT after they have all
       completed and its completion record follows its writes. Only the
       second timeout of rule 14 decides a fault with transactions
       outstanding (cause DRAIN_TIMEOUT). That job retires FAULT without
       waiting for them, its entry is quarantined (STATUS.QUARANTINED) until
       they complete or the block is reset, and software must not give its
       window to another job before QUARANTINED reads zero.
   * - 5, 12 (region)
     - The region of a FAULT job is freed when its fault is decided, together
       with the push of its fault record, and before its completion record
       is written. A job that needs that space can be admitted from then on,
       also while the entry of a DRAIN_TIMEOUT job is quarantined, because
       late read data of an aborted attempt is discarded and no unit writes
       the region for it. The models leave region allocation out.
   * - 13 (other entries)
     - As in the models, no AW hold across entries. The window of a job
       that retired FAULT with cause DRAIN_TIMEOUT may still receive its old
       writes until its entry leaves quarantine, also after a later job has
       read or written it, and software must not resubmit into that window
       before then. The message model checks write order under that rule
       and shows the overtaking without it (LC-5).
   * - 7, 8
     - The attempt number carried by commands and events is a per-entry
       counter that advances at every attempt start, including the first
       attempt of a new owner, so a filter or event of the previous owner
       never matches the current attempt. No unit needs to see the release.
   * - 3, 4
     - A STORE limb is reported finished only when every burst of the limb
       has been acknowledged OKAY, and a STORE step is running until then.
   * - second open point
     - Because a STORE step runs until its last B, the watchdog counts while
       a job waits for a withheld B, so such a job ends as FAULT through the
       watchdog, the abort and the drain timeout, as the models' proposed
       fix does. A job whose steps are all done also stays active for the
       watchdog while the store engine still holds it.
