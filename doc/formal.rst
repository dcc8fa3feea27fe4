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
   * - ``vz_integrity``
     - Full size (32 entries, 8 error sources), one tracked entry.
   * - ``vz_load_key``
     - Full size (4 ports, window of 24 bursts per port, 256 landing slots),
       the ring and the releases free.

Properties and results
======================

The table below lists every property with its engine, its depth and the
result and time measured with ``make formal`` on the development machine. The
time is that of the proof task, which checks all properties of its row group
together.

.. list-table:: Proved properties
   :header-rows: 1
   :widths: 8 44 14 14 10 10

   * - ID
     - Property
     - Engine
     - Depth
     - Result
     - Time
   * - F1
     - FIFO: two tracked elements each leave with their own data in their own
       slot, so nothing is lost, duplicated or corrupted.
     - abc pdr
     - unbounded
     - pass
     - 1 to 2 s per depth
   * - F2
     - FIFO: the later tracked element never leaves before the earlier one.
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
     - FIFO: ready is low when full and high otherwise, from the second cycle
       after reset. The output is held while valid and not taken.
     - abc pdr
     - unbounded
     - pass
     - (F1)
   * - A1
     - Arbiter: no two granted compute clients share a bank, and no granted
       transfer group holds a bank of a granted compute request.
     - abc pdr
     - unbounded
     - pass
     - 3 to 10 s per size
   * - A2
     - Arbiter: a grant goes only to a valid request or a presented group,
       and none while blocked.
     - abc pdr
     - unbounded
     - pass
     - (A1)
   * - A3
     - Arbiter: a compute request held valid is granted within NumClients +
       2 cycles that are neither blocked nor yielded to a transfer beat. With
       3 clients it is granted within 3.
     - abc pdr
     - unbounded
     - pass
     - (A1)
   * - A4
     - Arbiter: a compute request is refused only while blocked, for another
       compute grant on one of its banks, or while it yields to a transfer
       beat of one of its groups that has lost seven cycles.
     - abc pdr
     - unbounded
     - pass
     - (A1)
   * - A5
     - Arbiter: a transfer beat loses at most seven unblocked cycles in a
       row, whichever compute requests are presented.
     - abc pdr
     - unbounded
     - pass
     - (A1)
   * - G1
     - Address quad: in modulo mode the index stays below the modulo length
       after any number of steps from a legal load.
     - smtbmc bitwuzla, k-induction
     - unbounded
     - pass
     - 2 s (8 bit), 4 s (32 bit)
   * - G2
     - Address quad: the index equals a reference model in every mode, with
       reverse carry computed by a ripple from bit RC_BITS-1 down to bit 0
       and modulo by a remainder.
     - smtbmc bitwuzla, k-induction
     - unbounded
     - pass
     - (G1)
   * - G3
     - Address quad: the address is the base plus the index shifted by Shift.
     - smtbmc bitwuzla, k-induction
     - unbounded
     - pass
     - (G1)
   * - S1
     - Store limb tracker: the busy bit of a job stays high while any write
       of a limb of that job is outstanding, from its burst issue to its
       response.
     - smtbmc yices, k-induction
     - unbounded
     - pass
     - 4 s
   * - P1
     - Store port: after the abort mask of a job rises, at most one new AW of
       the job is presented, and none from the third cycle of the mask.
     - abc pdr
     - unbounded
     - pass
     - 222 s
   * - P2
     - Store port: from the cycle after the mask rises, at most one W beat
       labelled with the job is newly presented with strobes, and every one
       newly presented from the third cycle of the mask has WSTRB zero.
     - abc pdr
     - unbounded
     - pass
     - (P1)
   * - P3
     - Store port: the job label of every W beat is the job of the burst it
       belongs to, as the harness records the bursts in push order, WLAST
       closes each burst on its 16th or only beat, and a waiting beat is
       stable.
     - abc bmc3
     - 20 cycles
     - pass
     - 89 s
   * - K1
     - Key stream: no data burst is issued at or past the releases plus the
       ring.
     - smtbmc bitwuzla, k-induction
     - unbounded
     - pass
     - 212 s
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
     - 97 s
   * - I2
     - Integrity: close OK only if no event of the attempt was taken up to
       and including the request cycle and the mask is low.
     - abc bmc3
     - 12 cycles
     - pass
     - (I1)
   * - I3
     - Integrity: retry and FAULT only for an aborted attempt. CLOSE_RSP
       follows every close request in the next cycle with its entry. At most
       one retry or FAULT pulse per cycle.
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
     - Integrity: no retry, and no FAULT without quarantine, while a unit is
       busy with the entry.
     - abc bmc3
     - 12 cycles
     - fail
     - 60 s

Rows I1 to I4 are the result of the task with strict units (section
`Environment`_), in which I5 holds as well. The task with the units as
specified fails on I5 at step 6, as described in section `Findings`_, and
checks I1 to I4 only up to that step. Every cover task reached all its cover
statements.

The simulation runs of the concurrent SVA are listed below, each 20,000 or
40,000 cycles long.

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
     - fail (I5)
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
       The block input is free, and blocked cycles are not counted by A3.
       Cycles in which a request yields are not counted by A3.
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

One property fails, and one reading of the fence needs a precise statement.
Both are listed below as stimulus, expected and seen behaviour.

.. list-table:: Counterexamples
   :header-rows: 1
   :widths: 8 32 30 30

   * - Property
     - Stimulus
     - Expected
     - Seen
   * - I5
     - RETRY_LIMIT 0. Entry J starts in cycle 1. In cycle 2 an error event
       of the attempt arrives while no unit is busy with J. In cycle 3, the
       first cycle of the mask, a unit raises busy for J for a command it
       accepted in cycle 2, and holds it.
     - No FAULT while the unit is busy. The entry waits for the drain, or
       faults with quarantine after DRAIN_TIMEOUT.
     - JOB_FAULT in cycle 5 without quarantine while the unit is busy. The
       sequencer decides in cycle 3 on the registered busy of cycle 2. The
       retry decision uses the same registered busy, and the unit's own
       assertion ``a_fault_not_busy`` fires in the SVA run.
   * - P2
     - The mask of job J rises in cycle m while the port loads a beat of J
       into its W register.
     - Every W beat of J presented after the mask rises has WSTRB zero.
     - The beat loaded in cycle m carries full strobes and is presented in
       cycle m+1, because the mask reaches the port through the store
       engine's register. From cycle m+2 on every new beat of J has WSTRB
       zero, well inside the 64-cycle abort bound, so P2 is proved in that
       form (cover ``c_late_beat`` reaches the case).

Negative control
================

The key stream proof was run once against a copy of ``vz_load_key`` in which
the window check compares the port count with 25 instead of 24, a change of
one bit of the constant. The harness and all other sources were unchanged.
The base case passed to its depth of 3 cycles, which is too short to issue
25 bursts to one port, and the induction step failed on K2 at the window
assertion, so the task ended UNKNOWN. ``make formal`` counts that as a
failure, so the proof does not pass with the weakened check.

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
not run.

Running
=======

``make formal`` runs outside CI. It runs every proof task and then every
simulation, prints one line per check and closes with ``formal: N passed, N
failed``. It exits non-zero if any task fails, is undecided, errors or runs
past ``FORMAL_LIMIT``, or if any simulation fails. The limit is 1,800 s per
proof task. SymbiYosys work folders are ``build/formal/<name>_<task>``, logs
are in ``build/formal/logs`` and simulation builds in ``build/formal/sim``.
A full run took 11 minutes on a shared, loaded machine, most of it in the
store port's fence proof.
