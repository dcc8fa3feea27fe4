..
   =============================================================================
   coverage.rst : Vierzon-FHE code and cover-point coverage
   =============================================================================

###########################
Vierzon-FHE Coverage Report
###########################

.. sectnum::

Measurement
===========

Coverage is measured by ``make coverage`` with Verilator 5.052. The target
builds every unit testbench and the top-level testbench with line and user
coverage on, runs the unit suites and the top-level cases of
``dv/tests/cases/top.list`` and ``top_long.list``, merges the data of the
passing runs with ``verilator_coverage`` and reports the result with
``dv/cov/cov_report.py``. The coverage builds run the same stimulus with the
same assertions as ``make test-top`` and the unit targets.

The unit targets (``test-common``, ``test-modmul``, ``test-spad``,
``test-ntt``, ``test-cmd``, ``test-load``, ``test-store``,
``test-integrity``, ``test-vmu``, ``test-aut`` and ``test-bcu``) and the
top-level build ``tb-build`` are called with ``VL_SIM`` extended by
``--coverage-line``, ``--coverage-user`` and the cover-point file
``dv/cov/cov_points.sv``. The top-level cases run through the case runner of
``test-top``, ``TB_PAR`` at a time, each with its fixed seed and its own
data file. Everything is written below ``build/cov/``.

Only runs that pass are merged. The data of a failing run is moved to
``build/cov/data/failed/`` and is used only to show where a missed cover
point was reached. A top-level case listed in
``dv/tests/cases/known_failures.txt`` may fail without failing the run
check, as in ``make test-top``. Points are counted over ``rtl/`` by source
position, so a point is hit when any instance of its module hit it in any
passing run. The two figures are defined as follows:

* a line is a source line spanned by a Verilator line or branch point, and it
  is hit when any point spanning it ran (the DA records of
  ``verilator_coverage --write-info``);
* a branch is one arm of an ``if``, ``else if`` or ``else``, one case item,
  or one arm of a conditional operator.

``make cov-report`` merges and reports the data files that are in
``build/cov/data/`` as they are, so a unit or a case run again with coverage
replaces its own data file and is reported with the rest. The merged data,
an lcov file and annotated sources are left in ``build/cov/``
(``merged.dat``, ``coverage.info``, ``annotate/``), and every missed line
and branch is listed in ``build/cov/uncovered.txt``.

Pass criteria
=============

``make coverage`` runs outside CI, because its two coverage builds of the
top-level testbench take longer than CI allows on two cores. The report
makes one check of each item below and closes with the line
``coverage: N passed, N failed``.

.. list-table:: Checks of make coverage
   :header-rows: 1
   :widths: 24 76

   * - Check
     - Passes when
   * - runs
     - every unit run and every top-level case passed and left its data,
       known failures of ``test-top`` set apart
   * - test-top cases
     - the case report on the coverage runs reads ``0 failed``
   * - lines
     - at least 90% of the lines of ``rtl/`` were hit
   * - branches
     - at least 90% of the branches of ``rtl/`` were hit
   * - exclusions
     - every exclusion has a reason and still matches a point
   * - known miss list
     - every entry of ``dv/cov/known_misses.txt`` is a listed cover point
   * - one check per cover point
     - the test named for the point in ``dv/cov/coverpoints.txt`` hit it,
       or the point is listed as a known miss
   * - cover point list
     - every cover property of ``cov_points.sv`` is listed in
       ``coverpoints.txt``

A figure that cannot be computed (no data, a data file that does not parse,
a crash of the report) fails its check.

Complete run
============

The complete run was made on the tree at commit dfe9a86 with
``make coverage JOBS=3 COV_PAR=2 TB_PAR=3`` on six cores shared with
syntheses and other test builds. It took 6,350 s of wall time. All 329 runs
passed: the 11 unit suites and the 318 top-level cases of the two lists at
that commit, with no known failure among them. The RTL and the tests that
changed after that commit (section `Changes after the complete run`_) have
not been measured. The results of the run are summarized below.

.. list-table:: Results of the complete make coverage at dfe9a86
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Result
   * - Runs
     - 329 of 329 passed
   * - Lines of ``rtl/``
     - 6,644 of 6,645 (100.0%)
   * - Branches of ``rtl/``
     - 2,010 of 2,014 (99.8%)
   * - Cover points
     - 114 of 115 hit, 1 known miss
   * - Closing line
     - ``coverage: 122 passed, 0 failed``

Every check passed: the seven run, figure and list checks, the 114 points
that were hit and the known miss c_store_fence_held.

Line and branch coverage
========================

The figures of each unit in the complete run, unit and top-level data
merged, are listed below.

.. list-table:: Line and branch coverage of rtl/ in the complete run at dfe9a86
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Lines
     - Branches
   * - aut
     - 384 / 384, 100.0%
     - 158 / 158, 100.0%
   * - bcu
     - 573 / 573, 100.0%
     - 198 / 198, 100.0%
   * - cmd
     - 1,058 / 1,058, 100.0%
     - 322 / 322, 100.0%
   * - common
     - 302 / 302, 100.0%
     - 116 / 116, 100.0%
   * - integrity
     - 278 / 278, 100.0%
     - 72 / 74, 97.3%
   * - load
     - 1,475 / 1,475, 100.0%
     - 388 / 388, 100.0%
   * - ntt
     - 644 / 644, 100.0%
     - 218 / 218, 100.0%
   * - spad
     - 285 / 285, 100.0%
     - 59 / 60, 98.3%
   * - store
     - 1,060 / 1,061, 99.9%
     - 319 / 320, 99.7%
   * - top
     - 11 / 11, 100.0%
     - none
   * - vmu
     - 574 / 574, 100.0%
     - 160 / 160, 100.0%
   * - Total
     - 6,644 / 6,645, 100.0%
     - 2,010 / 2,014, 99.8%

Both totals pass the 90% target, and every unit reaches 97.3% of its
branches or more. The five points that were missed are listed below with
the source they stand for.

.. list-table:: Lines and branches missed in the complete run
   :header-rows: 1
   :widths: 26 8 8 22 36

   * - File
     - Line
     - Missed
     - Code
     - Reason
   * - ``rtl/integrity/vz_integrity.sv``
     - 407
     - branch
     - watchdog and drain timer held at its 32-bit maximum
     - Needs 2^32 counted cycles of one job without progress or a restart.
   * - ``rtl/integrity/vz_integrity_ctr.sv``
     - 33
     - branch
     - status counter held at 2^32-1
     - Needs 2^32 counted events without a clear.
   * - ``rtl/spad/vz_spad_scrub.sv``
     - 69
     - branch
     - cycles since the last scrub read held at 2^24-1
     - Needs 2^24 cycles without a scrub read, which only a scrubber
       disabled for that long gives.
   * - ``rtl/store/vz_store_agen.sv``
     - 376, 377
     - line, branch
     - candidate taken with stage 2 empty and no limb end
     - Address generation fires every cycle once a limb has settled, so a
       data burst is taken only with the next burst of its limb (at least
       the trailer) already in stage 2, and the take of the trailer ends
       the limb, which has priority. The arm is a guard that the present
       pipeline does not use. This is read from the design, not proved.

The three saturating holds are left in the figures instead of being
excluded, because they can be reached.

Cover points
============

The cover points of the test plan are the cover properties of
``dv/cov/cov_points.sv``, bound into the design and the top-level testbench
and listed with their conditions and tests in ``dv/cov/coverpoints.txt``. A
point passes only when the test named for it hits it. The plan holds 115
points, and their hits in the complete run are listed below by group.

.. list-table:: Cover points in the complete run at dfe9a86
   :header-rows: 1
   :widths: 52 10 10 28

   * - Group
     - Points
     - Hit
     - Missed
   * - Error causes in a completion or fault record
     - 23
     - 23
     -
   * - Completion status codes
     - 4
     - 4
     -
   * - Validation rules 1 to 14
     - 14
     - 14
     -
   * - LOAD and STORE quad modes and granules
     - 16
     - 16
     -
   * - NTT steps at log N 12 to 16
     - 5
     - 5
     -
   * - Vector, automorphism and conversion steps in their unit tests
     - 10
     - 10
     -
   * - Key ring and constant blocks
     - 4
     - 4
     -
   * - LOAD contexts and the constant context's two consumers
     - 4
     - 4
     -
   * - First burst of a limb held by the store fence or by full limb
       entries
     - 2
     - 1
     - c_store_fence_held (known miss)
   * - STORE step records
     - 4
     - 4
     -
   * - Automorphism and conversion unit error events
     - 7
     - 7
     -
   * - Scratchpad yields and longest transfer waits
     - 8
     - 8
     -
   * - Full rings, job table, fault-record queue and step queues
     - 10
     - 10
     -
   * - Abort with AR or AW held
     - 2
     - 2
     -
   * - Reset in mid-traffic, APB access in the first cycle after reset
     - 2
     - 2
     -
   * - Total
     - 115
     - 114
     - 1

c_load_const_both samples both constant requests, of the vector unit and of
the conversion unit, valid in one cycle. The load engine's constant context
takes a request only while it is idle, and a unit presents its next request
only after the step that used the last block has been set up, so the two
requests can meet only while the context is busy with a block whose consumer
has already moved on. The case bcu:const_both makes that happen. Queue 0
runs a VMU_MULC job whose constant data burst is held for 8,000 cycles
after its AR, and a read error on the job's LOAD, itself held for 600
cycles, aborts the job while the context still waits for that burst. Queue
1 (BCU_RESCALE) and queue 2 (VMU_MULC) are rung once the error is in, and
both units then present their requests while the context drains. The
testbench also counts the cycles in which both requests are valid and fails
the case when the count is zero.

``dv/cov/known_misses.txt`` lists c_store_fence_held. That point is at the
store engine's issue stage, after the step records, and the records already
hold every ready step of a job whose older attempt still has limb entries.
The check of the issue stage is therefore a second guard that no case
reaches, and the fence itself is covered by c_store_steps_fenced. This is
read from the design and not proved.

Forced faults
=============

A case that forces a datapath signal or injects a memory-side fault counts
the events that actually reached the design, and it fails when the count is
zero, so a force that misses its target cannot pass as a detected fault.
Forces hold one bit high and the next bit low. Where the forced word
carries a residue beside it, an event is a cycle in which the word is taken
with a value that no longer matches that residue. A change by a power of
two is never a multiple of 127, so such a cycle is exactly one in which the
force changed the word. Registers without a residue are followed beside the
force from the values they load. The cycle of the release is not counted,
because the release comes before the edge that would take the word. The
count is printed beside the force in the simulation log.

The forced sites and the events each counts are listed below.

.. list-table:: Forced-fault sites and the events they count
   :header-rows: 1
   :widths: 34 30 36

   * - Site
     - Cases
     - Counted event
   * - NTT second column, butterfly 5, forward sum bits 3 and 4
     - lifecycle:lc1_dispatch_abort, lifecycle:lc3_late_slverr,
       abort:decerr_flood, storeq:abort_many, test-ntt
     - forward result taken with its residue broken
   * - Vector lane 37, operand register after the residue prediction
     - vmu:residue_lane, test-vmu
     - operand taken by the lane multiplier with its residue broken
   * - Vector lane 90, accumulator sum
     - test-vmu
     - sum taken into the accumulator with its residue broken
   * - Automorphism word network, level 6 register, lane 37 bit 9
     - aut:fault_retry, bcu:abort_both_aut, test-aut
     - valid row whose bit was low
   * - Automorphism word and residue network select registers
     - test-aut
     - valid row whose select bits differ from the forced ones
   * - Automorphism output buffer head popped as dead
     - errors:aut_sum, test-aut
     - head row valid when the pop is forced
   * - Conversion lane 5, accumulator low word
     - bcu:lane_residue, test-bcu
     - accumulator taken by the next accumulation or the reduction with its
       residue broken
   * - Conversion lane 5, operand register
     - bcu:abort_both_bcu
     - operand taken by the scaling multiplier or the product register with
       its residue broken
   * - Conversion lane 37 reduction quotient, lane 60 scaling remainder
     - test-bcu
     - register taken with its forced bits changed
   * - NTT result-row sum tree, partial sum held at zero
     - errors:ntt_sum
     - non-zero partial sum passed on
   * - Multiplier internal signals, one bit flipped
     - test-modmul
     - every one of the 14 sites changed a result at least once
   * - Poisoned scratchpad read, modulus double error
     - test-ntt, test-vmu, test-bcu and test-store (both), test-aut
       (poisoned read), test-load (modulus double error)
     - poisoned read taken, lookup answered with the double error
   * - Read and write error responses, descriptor and completion-write
       errors
     - test-load, test-store, test-cmd
     - error beat or response taken by the engine, injected error consumed
   * - Memory-side flips, read and write errors, held R, B, AW and ARREADY
     - every top-level case that injects one
     - every injection fired at least once by the end of the case

The conversion-unit case bcu:abort_both_bcu forces the operand register of
lane 5 for 40 cycles, from a conversion read after both units are busy. The
lane takes a word of every 64-word read, in the scaling pass of BCU_EXT as
in its accumulation pass, so every product of the step passes the register
while its enable is set. The abort bound is measured from the first error
event of either probed unit once the force is placed. The case checks that
this event came from the conversion unit alone, that both units were busy
at the event, that neither unit read the scratchpad more than 64 cycles
after it, that both units were released from the job, and that no new AR
or AW of the job was presented past the bound. The model expects the
completion and fault records with UNIT 8 (BCU) and cause RESIDUE.
bcu:abort_both_aut makes the same checks with the automorphism unit forced.
Scratchpad, seed-table, constant-table and modulus-table flips write the
RAM model directly and cannot miss, and the outcome the model expects shows
that the word was read.

Exclusions
==========

Six entries of ``dv/cov/exclusions.txt`` leave code out of the figures,
each with its reason. One entry removes the assertion-only code in the
``ifndef SYNTHESIS`` blocks of every RTL file. Three remove case defaults
that no input can reach, in the command processor's queue registers and in
the source-to-unit functions of the integrity unit and its fault log. Two
remove the elaboration-time functions of the RAM tile wrappers, which only
compute localparams and never run in simulation. An entry that no longer
matches any point fails the check, and the report prints the source text of
each excluded line so that a shifted line number shows.

Changes after the complete run
==============================

The RTL changed after commit dfe9a86 in the parts listed below, none of
which has been measured by ``make coverage``.

* The write request valid of the NTT, vector, automorphism and conversion
  units, taken from registers.
* The result buffers of the NTT, vector and conversion units, which decide
  their RAM read a cycle ahead on one shared queue (``vz_obuf_queue``).
* The step and context tracking of the compute-unit controls, in the common
  modules ``vz_step_track`` and ``vz_ctx_track``.
* The load engine's limb write count, taken one cycle after the grant.
* The integrity unit's fault-record queue, whose head, count and dropped
  count show each push, pop and drop in the next cycle, and which now takes
  every record of a cycle into four FIFOs written in turn.
* The command processor's descriptor and completion write errors, which
  leave on two ports instead of one port with a one-event hold.

The tests added after that commit were run without coverage and are listed
below.

* Top-level cases regs:seed_addr_wrap, regs:wdog_default_expire,
  regs:wdog_default_ok, regs:fault_overflow_pop, regs:meet_irq_clear,
  regs:meet_cr_head, regs:meet_tail_edge and regs:meet_seed_valid, with the
  host model's accesses timed on a held completion B and on ``seed_ded_t``.
* Top-level cases of the fault-record queue regs:fault_count_push,
  regs:fault_count_push_gap, regs:fault_pop_next, regs:fault_push_pop,
  regs:fault_pop_empty, regs:fault_full_drop, regs:fault_full_pop and
  regs:fault_two_queues, with the host model's accesses timed on the push
  of a fault record.
* Top-level case regs:fault_no_job_collide, with read data and write
  responses held at gates until the host model places them.
* The scratchpad testbench's clear_first test and the integrity
  testbench's queue_edge and record_burst tests, and the cover point
  c_fault_queue_burst.
* Five cases moved from ``top.list`` to ``top_long.list``, which changes
  neither list's union.

What was not measured
=====================

The following was not measured by ``make coverage``:

* toggle and expression coverage, which Verilator can collect but the
  requirements do not ask for;
* continuous assignments without a conditional operator, which carry no
  Verilator line point;
* functions in the packages (``vz_pkg`` and the unit packages), which carry
  no points, so they are reached only through their callers' figures;
* ``test-top-full``, ``perf-ntt24``, ``perf-keyswitch`` and
  ``test-keyswitch``, whose cases are not in the two lists;
* the formal proofs, the mutant runs and gate-level simulation, which are
  separate targets.
