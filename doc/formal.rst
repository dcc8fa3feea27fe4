..
   =============================================================================
   formal.rst : formal proofs of selected units and their results
   =============================================================================

######################
Formal Verification
######################

.. sectnum::

Method
======

Each proof wraps one finished unit in a small harness in ``dv/formal/<name>``
and runs it with SymbiYosys. Yosys reads the design with ``read_slang`` and
the define ``FORMAL``, which turns the harness's stimulus into free inputs.
Every trace starts in reset, and the reset may be asserted again at any
later cycle. Environment rules are assumptions taken from the interface
specification, and where the property concerns one job or one entry, that
entry is a free input held constant through the trace.

Yosys takes immediate assertions or a clocked ``assert property`` of one
expression, so every proved property is written that way under ``FORMAL``.
The same harness built without ``FORMAL`` drives the unit from a random
stimulus that obeys the same assumptions, and carries each property again as
a concurrent SVA assertion (implication, ``disable iff``, sequences), which
runs in Verilator with assertions on. A simulation fails if an assertion
fires or if its harness never reached the case it tracks.

Three engines are used. ``abc pdr`` and ``smtbmc`` k-induction give
unbounded proofs. ``abc bmc3`` gives a bounded proof, and its depth is the
number of cycles from reset that it covers. A bounded or undecided result is
never counted as a pass of an unbounded property. Each proof also has a cover
task that must reach the cases the harness is written for, which shows that
the assumptions do not make the properties vacuous.

Some harnesses read registers inside the unit. Those assertions state
invariants that help induction (the entry's own write count, the address
quad's loaded configuration). The property itself is always checked against
state the harness keeps from the unit's ports.

Units and sizes
===============

The units proved and the sizes used are listed below.

.. list-table:: Proof sizes
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Size
   * - ``vz_fifo``
     - Depth 1, 2 and 3, 4-bit data.
   * - ``vz_spad_side`` (with ``vz_spad_arb``)
     - 2, 3 and 4 compute clients with the full 128-bank enable masks and a
       transfer client with its eight 16-bank groups, every mask free.
   * - ``vz_agu``
     - IndexW 8 (BaseW 16, Shift 4) and IndexW 32 (BaseW 48, Shift 10),
       every RC_BITS value up to IndexW.
   * - ``vz_store_limbs``
     - Full size (32 limb entries, 4 ports), one tracked limb entry.
   * - ``vz_store_port``
     - Full size (64 trackers, 16-beat bursts), one tracked job.
   * - ``vz_store_steps``, ``vz_store_issue`` and ``vz_store_limbs``
     - Full size (16 step records, 32 limb entries, 4 ports, 2 checksum
       accumulators), one tracked limb entry, one tracked step record and
       one tracked job.
   * - ``vz_store_steps``, ``vz_store_issue``, ``vz_store_limbs``
     - Address generation holds a limb from the record hand-over to the end
       of the limb and writes the record back in the next cycle. Its
       candidates come only while a limb is in service, a first data burst
       exactly when no limb is open and a trailer only after the limb's
       data. The step's job and attempt are held while its limb is open.
       Completion records are taken once, after their push. Responses of
       the tracked entry follow its bursts, at most 300 outstanding. Every
       other input is free, including aborts, write responses of other
       entries and poisoned beats. The fence task leaves the step records
       out, so records are handed over at any time and the attempt of every
       job is free. The step task leaves issue and limb tracking out, so a
       limb may end in any cycle and any job may be fenced. Both are
       supersets of the engine's behaviour. The record RAM returns free
       words, because only the free step fields read them.
   * - ``vz_integrity``
     - Full size (32 entries, 8 error sources), one tracked entry.
   * - ``vz_load_key`` and ``vz_load_key_win``
     - Full size (4 ports, window of 24 bursts per port, 256 landing slots),
       the ring and the releases free.

Properties and results
======================

The table below lists every property with its engine, its depth, its result
in the last run of ``make formal`` and the task that checks it. Section
`Runs`_ gives the time of every task.

.. list-table:: Proved properties
   :header-rows: 1
   :widths: 8 44 14 10 8 16

   * - ID
     - Property
     - Engine
     - Depth
     - Result
     - Task
   * - F1
     - FIFO: two tracked elements each leave with their own data in their
       own slot, so nothing is lost, duplicated or corrupted.
     - abc pdr
     - unbounded
     - pass
     - fifo:depth1 to depth3
   * - F2
     - FIFO: the later tracked element never leaves before the earlier
       one.
     - abc pdr
     - unbounded
     - pass
     - (F1)
   * - F3
     - FIFO: COUNT equals pushes minus pops since reset or flush, and the
       output is valid exactly when the count is not zero.
     - abc pdr
     - unbounded
     - pass
     - (F1)
   * - F4
     - FIFO: ready is low when full and high otherwise, from the second
       cycle after reset. The output is held while valid and not taken.
     - abc pdr
     - unbounded
     - pass
     - (F1)
   * - A1
     - Arbiter: no two granted compute clients share a bank, and no
       granted transfer group holds a bank of a granted compute request.
     - abc pdr
     - unbounded
     - pass
     - spad_arb:clients2 to clients4, tight3
   * - A2
     - Arbiter: a grant goes only to a valid request or a presented
       group, and none while blocked.
     - abc pdr
     - unbounded
     - pass
     - (A1)
   * - A3
     - Arbiter: a compute request held valid is granted within NumClients +
       2 unblocked cycles, not counting the yielded cycles in which it fills
       its side or uses an aged group. With 3 clients it is granted within 3.
     - abc pdr
     - unbounded
     - pass
     - (A1)
   * - A4
     - Arbiter: a request is refused only while blocked or for another
       compute grant on one of its banks, unless a transfer beat is
       presented and the request fills its side or uses a group whose beat
       has lost seven unblocked cycles.
     - abc pdr
     - unbounded
     - pass
     - (A1)
   * - A5
     - Arbiter: a presented transfer beat is granted within eight unblocked
       cycles, whatever the compute requests, with no restart of the count
       before its grant.
     - abc pdr
     - unbounded
     - pass
     - (A1)
   * - A6
     - Arbiter: the side is yielded for at most four unblocked cycles in a
       row, so a request that fills it keeps at least one unblocked cycle in
       five whatever the transfer client presents.
     - abc pdr
     - unbounded
     - pass
     - (A1)
   * - A7
     - Arbiter: a yield shorter than four unblocked cycles ends only after
       the transfer client took eight beats in it or when no beat is
       presented.
     - abc pdr
     - unbounded
     - pass
     - (A1)
   * - G1
     - Address quad: in modulo mode the index stays below the modulo
       length after any number of steps from a legal load.
     - smtbmc bitwuzla, k-induction
     - unbounded
     - pass
     - agu:index8, agu:index32
   * - G2
     - Address quad: the index equals a reference model in every mode,
       with reverse carry computed by a ripple from bit RC_BITS-1 down to
       bit 0 and modulo by a remainder.
     - smtbmc bitwuzla, k-induction
     - unbounded
     - pass
     - (G1)
   * - G3
     - Address quad: the address is the base plus the index shifted by
       Shift.
     - smtbmc bitwuzla, k-induction
     - unbounded
     - pass
     - (G1)
   * - S1
     - Store limb tracker: the busy bit of a job stays high while any
       write of a limb of that job is outstanding, from its burst issue
       to its response.
     - smtbmc yices, k-induction
     - unbounded
     - pass
     - store_limbs:busy
   * - P1
     - Store port: after the abort mask of a job rises, at most one new
       AW of the job is presented, and none from the third cycle of the
       mask.
     - abc pdr
     - unbounded
     - pass
     - store_port:fence
   * - P2
     - Store port: from the cycle after the mask rises, at most one W
       beat labelled with the job is newly presented with strobes, and
       every one newly presented from the third cycle of the mask has
       WSTRB zero.
     - abc pdr
     - unbounded
     - pass
     - (P1)
   * - P3
     - Store port: the job label of every W beat is the job of the burst
       it belongs to, as the harness records the bursts in push order,
       WLAST closes each burst on its 16th or only beat, and a waiting
       beat is stable.
     - abc bmc3
     - 20 cycles
     - pass
     - store_port:track
   * - E1
     - Store retry fence: no data burst or trailer of a job is pushed to
       a port with another attempt than that of a limb entry of the job
       whose bursts are not all acknowledged, whichever STORE step the
       burst comes from. A port presents a burst's AW only after its
       push, and an acknowledgement follows its AW, so no AW of a retried
       attempt is presented while a write of the aborted attempt is
       unacknowledged.
     - smtbmc bitwuzla, k-induction
     - unbounded
     - pass
     - store_fence:fence
   * - T1
     - Store steps: at most two steps of a job are held, and room is
       offered to a job exactly when it holds fewer.
     - smtbmc bitwuzla, k-induction
     - unbounded
     - pass
     - store_fence:steps
   * - T2
     - Store steps: a record holds its step from acceptance until address
       generation writes it back done, or until its job is aborted while
       the record is not in service, and no step is accepted into a held
       record, so no step is lost.
     - smtbmc bitwuzla, k-induction
     - unbounded
     - pass
     - (T1)
   * - T3
     - Store steps: a record is handed to address generation only while
       it holds a step and is not in service, never while another limb is
       in service, and its in-service flag follows the hand-over and the
       write-back, so no step is served twice at once.
     - smtbmc bitwuzla, k-induction
     - unbounded
     - pass
     - (T1)
   * - K1
     - Key stream: no data burst is issued at or past the releases plus the
       ring.
     - smtbmc bitwuzla, k-induction
     - unbounded
     - pass
     - key_window:prove
   * - K2
     - Key stream: every read port holds at most 24 key bursts from the
       choice of its port to its last beat.
     - smtbmc bitwuzla, k-induction
     - unbounded
     - pass
     - (K1)
   * - K3
     - Key stream: the landed count never passes the issued count, and the
       issued count never runs more than the landing slots past it.
     - smtbmc bitwuzla, k-induction
     - unbounded
     - pass
     - (K1)
   * - K4
     - Key stream: no landing slot counts more than the 16 beats of its
       burst, and a slot with no burst in flight counts none.
     - smtbmc bitwuzla, k-induction
     - unbounded
     - pass
     - (K1)
   * - I1
     - Integrity: an attempt gets at most one outcome (close OK, retry or
       FAULT).
     - abc bmc3
     - 12 cycles
     - pass
     - integrity:strict
   * - I2
     - Integrity: close OK only if no event of the attempt was taken up
       to and including the request cycle and the mask is low.
     - abc bmc3
     - 12 cycles
     - pass
     - (I1)
   * - I3
     - Integrity: retry and FAULT only for an aborted attempt. CLOSE_RSP
       follows every close request in the next cycle with its entry. At
       most one retry or FAULT pulse per cycle.
     - abc bmc3
     - 12 cycles
     - pass
     - (I1)
   * - I4
     - Integrity: the abort mask is high only for an entry in use.
     - abc bmc3
     - 12 cycles
     - pass
     - (I1)
   * - I5
     - Integrity: no retry, and no FAULT without quarantine, while a unit
       is busy with the entry.
     - abc bmc3
     - 12 cycles
     - pass
     - integrity:outcome, integrity:strict

Rows I1 to I4 are proved by the task with strict units (section
`Environment`_), and I5 by both tasks. The task with the units as specified
checks I1 to I5 with the same depth. Every cover task reached all its cover
statements.

The store fence harness has no simulation run, and the simulation runs of
the other harnesses are listed below, each 20,000 or 40,000 cycles long.

.. list-table:: SVA simulation runs
   :header-rows: 1
   :widths: 30 50 20

   * - Run
     - Harness parameters
     - Result
   * - ``fifo_d1``, ``fifo_d3``
     - Depth 1 and 3
     - pass
   * - ``spad_arb_n3``
     - 3 compute clients, full sides one request in six, else 3 banks in two
       groups; transfer beats in random groups
     - pass
   * - ``agu_i8``, ``agu_i32``
     - IndexW 8 and 32
     - pass
   * - ``store_limbs``, ``store_port``
     - full size
     - pass
   * - ``integrity``
     - specified units
     - pass
   * - ``integrity_strict``
     - strict units
     - pass

Environment
===========

The assumptions of each harness are listed below. All of them are rules of
the interface specification or of the unit's port contract.

.. list-table:: Assumptions
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Assumptions
   * - ``vz_fifo``
     - None.
   * - ``vz_spad_side``
     - An ungranted compute request stays valid. Its banks may change. A
       transfer beat covers whole groups and stays presented until granted.
       The block input is free, and blocked cycles are not counted by A3
       and A5. Every compute request is free, including how long one that
       does not fill the side keeps using a group.
   * - ``vz_agu``
     - No load and advance in one cycle, a legal mode, modulo operands below
       the modulo length, RC_BITS at most IndexW.
   * - ``vz_store_limbs``
     - Allocation only of the free entry offered, bursts only to an open
       limb, one close per limb, responses only for issued bursts, at most
       300 writes outstanding per limb (a limb has at most 257 bursts).
   * - ``vz_store_port``
     - Pushes only into a ready port with a legal kind, and none for a job
       whose registered mask is high, as the issue stage does. Beats are
       taken only when offered and return only when asked, in any order and
       delay. Write responses are free, with any ID, which covers every
       order. The mask reaches the port through the store engine's register.
   * - ``vz_store_steps``, ``vz_store_issue``, ``vz_store_limbs``
     - Address generation holds a limb from the record hand-over to the end
       of the limb and writes the record back in the next cycle. Its
       candidates come only while a limb is in service, a first data burst
       exactly when no limb is open and a trailer only after the limb's
       data. The step's job and attempt are held while its limb is open.
       Completion records are taken once, after their push. Responses of
       the tracked entry follow its bursts, at most 300 outstanding. Every
       other input is free, including aborts, write responses of other
       entries and poisoned beats. The fence task leaves the step records
       out, so records are handed over at any time and the attempt of every
       job is free. The step task leaves issue and limb tracking out, so a
       limb may end in any cycle and any job may be fenced. Both are
       supersets of the engine's behaviour. The record RAM returns free
       words, because only the free step fields read them.
   * - ``vz_integrity``
     - An attempt starts on a free entry or after its retry, with the next
       attempt number, and is closed at most once while live, with its own
       attempt number. Registers are static. A quarantined entry is released
       one cycle after the cycle in which no unit is busy with it. Units may
       raise busy in the cycle the mask rises, for work accepted before, and
       never later while it is high. The strict task forbids the rise in that
       first cycle too.

Findings
========

One reading of the fence needs a precise statement. It is listed below as
stimulus, expected and seen behaviour.

.. list-table:: Counterexamples
   :header-rows: 1
   :widths: 8 32 30 30

   * - Property
     - Stimulus
     - Expected
     - Seen
   * - P2
     - The mask of job J rises in cycle m while the port loads a beat of J
       into its W register.
     - Every W beat of J presented after the mask rises has WSTRB zero.
     - The beat loaded in cycle m carries full strobes and is presented in
       cycle m+1, because the mask reaches the port through the store
       engine's register. From cycle m+2 on every new beat of J has WSTRB
       zero, well inside the 64-cycle abort bound, so P2 is proved in that
       form (cover ``c_late_beat`` reaches the case).

The integrity unit as specified now passes I5 to 12 cycles, and its SVA run
passes. The case that failed before (a unit raising busy in the first cycle
of the mask for a command accepted one cycle earlier, with RETRY_LIMIT 0) is
inside that depth.

The store fence, step, key stream and arbiter proofs were each run once
against a copy of the design with a real change, to show that they can fail.
The store runs are bounded (``smtbmc bitwuzla``, 16 cycles), the arbiter runs
are the clients2 task, and none is part of ``make formal``.

.. list-table:: Negative checks
   :header-rows: 1
   :widths: 30 40 30

   * - Proof
     - Change in the copy
     - Result
   * - E1
     - ``vz_store_issue`` issues a data burst without waiting for
       ``older_i``
     - E1 fails at step 5
   * - T1 to T3
     - ``vz_store_steps`` drops a record of an aborted job while it is in
       service
     - T2 fails at step 6
   * - K1 to K4
     - ``vz_load_key`` compares a port's window count with 25 instead of 24
     - the base case passes to its depth of 3 cycles, too short to issue 25
       bursts to one port, and the induction step fails on K2, so the task
       ends UNKNOWN, which ``make formal`` counts as a failure
   * - A5
     - ``vz_spad_side`` holds back only the requests that fill the side
     - A5 fails at step 11
   * - A7
     - ``vz_spad_side`` counts the yield's turns down instead of up, so
       every yield closes after one cycle
     - A7 fails at step 10

Limits
======

The following is not proved. P3 is bounded at 20 cycles, which covers a
burst's first beats with trailer and completion bursts around it but not a
full 16-beat burst followed by another. The SVA run checks the same
properties over 40,000 cycles. The integrity properties are bounded at 12
cycles, which reaches a retry followed by a second attempt that closes OK
and the release of a quarantined entry. That every aborted attempt reaches
an outcome, the fault-record queue, the counters and the watchdog budget are
not proved. FIFO depths above 3 and arbiters with more than 4 clients are
not run. The store fence harness checks the issue stage and limb tracking
with address generation, the ports, the checksum accumulators and the
record RAM left free, and has no SVA simulation run. That a port presents
an AW only after its push, which E1 relies on, is read from the port's
design and is not a separate proof.

Running
=======

``make formal`` runs outside CI. It runs every proof task and then every
simulation, prints one line per check and closes with ``formal: N passed, N
failed``. It exits non-zero if any task fails, is undecided, errors or runs
past ``FORMAL_LIMIT``, or if any simulation fails. The limit is 1,800 s per
proof task. SymbiYosys work folders are ``build/formal/<name>_<task>``, logs
are in ``build/formal/logs`` and simulation builds in ``build/formal/sim``.
Section `Runs`_ gives the times of the last runs.

Runs
====

The last full run of ``make formal`` was made on commit 9966ab2 (section
`Run on commit 9966ab2`_). Of the RTL that the proofs read, only the
integrity unit (``vz_integrity`` and its fault-record queue
``vz_integrity_log``) has changed since, and the package has gained an
error source and the function ``vz_err_unit``, which only the integrity
harness uses. The integrity tasks and their two simulations were run again
at commit 7ab2472, whose RTL is that of the present tree, with
``FORMAL_PROOFS`` and ``FORMAL_SIMS`` set to them alone, beside other
builds.

.. list-table:: Integrity tasks at commit 7ab2472
   :header-rows: 1

   * - Task
     - Result
     - Time
   * - integrity:outcome
     - PASS
     - 106 s
   * - integrity:strict
     - PASS
     - 85 s
   * - integrity:cover
     - PASS
     - 44 s
   * - sva:integrity
     - passed, 40,000 cycles
     - 17 s
   * - sva:integrity_strict
     - passed, 40,000 cycles
     - 16 s

The run ended with ``formal: 5 passed, 0 failed``.

``make formal`` was run in full twice before, the second time on commit
c174d20, once with ``taskset -c 2-7`` and once with ``taskset -c 2,3`` (two
cores), both on the shared development machine while other jobs were
running. The first run did not yet hold the store fence proofs. The table
below gives each check with its result and time in seconds.

.. list-table:: Times of make formal
   :header-rows: 1
   :widths: 34 22 22 22

   * - Check
     - Result
     - Time, 6 cores
     - Time, 2 cores
   * - ``fifo:depth1``
     - pass
     - 1
     - 2
   * - ``fifo:depth2``
     - pass
     - 1
     - 3
   * - ``fifo:depth3``
     - pass
     - 1
     - 5
   * - ``fifo:cover``
     - pass
     - 1
     - 2
   * - ``spad_arb:clients2``
     - pass
     - 1
     - 6
   * - ``spad_arb:clients3``
     - pass
     - 3
     - 9
   * - ``spad_arb:clients4``
     - pass
     - 3
     - 16
   * - ``spad_arb:tight3``
     - pass
     - 2
     - 7
   * - ``spad_arb:cover``
     - pass
     - 2
     - 3
   * - ``agu:index8``
     - pass
     - 1
     - 3
   * - ``agu:index32``
     - pass
     - 4
     - 14
   * - ``agu:cover``
     - pass
     - 0
     - 2
   * - ``store_limbs:busy``
     - pass
     - 6
     - 22
   * - ``store_limbs:cover``
     - pass
     - 3
     - 7
   * - ``store_port:fence``
     - pass
     - 349
     - 556
   * - ``store_port:track``
     - pass
     - 237
     - 230
   * - ``store_port:cover``
     - pass
     - 107
     - 118
   * - ``store_fence:fence``
     - pass
     - not run
     - 29
   * - ``store_fence:steps``
     - pass
     - not run
     - 22
   * - ``store_fence:cover``
     - pass
     - not run
     - 44
   * - ``integrity:outcome``
     - pass
     - 279
     - 251
   * - ``integrity:strict``
     - pass
     - 310
     - 107
   * - ``integrity:cover``
     - pass
     - 161
     - 71
   * - ``sva:fifo_d1``
     - pass
     - 29
     - 1
   * - ``sva:fifo_d3``
     - pass
     - 7
     - 1
   * - ``sva:spad_arb_n3``
     - pass
     - 8
     - 1
   * - ``sva:agu_i8``
     - pass
     - 7
     - 1
   * - ``sva:agu_i32``
     - pass
     - 9
     - 2
   * - ``sva:store_limbs``
     - pass
     - 11
     - 1
   * - ``sva:store_port``
     - pass
     - 29
     - 4
   * - ``sva:integrity``
     - pass
     - 48
     - 6
   * - ``sva:integrity_strict``
     - pass
     - 51
     - 6

The first run closed with ``formal: 29 passed, 0 failed`` after 28 minutes,
and the two-core run with ``formal: 32 passed, 0 failed`` after 26 minutes.
The longest task, the store port's fence proof, took 556 s on two cores,
below the limit of 1,800 s. The simulation times of the two-core run are
short because its builds were kept from the first run. After the tracked
entry logic of the store limb and store fence harnesses was moved into one
module (``fv_store_entry``), their tasks and the ``store_limbs`` simulation
were run again on two cores and passed (store_fence:fence 11 s, steps 7 s,
cover 18 s).

After requests on an aged group were held back and A5 lost its restart, the
arbiter tasks and ``sva:spad_arb_n3`` were run again with the task lists of
``make formal`` cut to them, on the shared machine: ``formal: 6 passed, 0
failed``, with clients2 20 s, clients3 28 s, clients4 59 s, tight3 31 s,
cover 20 s and the simulation 59 s.

Run on commit 9966ab2
---------------------

The whole of ``make formal`` was run again on commit 9966ab2, with
``taskset -c 6,7`` on a machine shared with a layout and test builds. It
closed with ``formal: 34 passed, 0 failed`` (25 proof tasks and 9
simulations) after 36 minutes. The longest tasks were key_window:cover
(670 s), key_window:prove (461 s) and store_port:fence (245 s), all below the
limit of 1,800 s.
