..
   =============================================================================
   coverage.rst : Vierzon-FHE code and cover-point coverage
   =============================================================================

###########################
Vierzon-FHE Coverage Report
###########################

.. sectnum::

Coverage is measured by ``make coverage`` with Verilator 5.052. The target
rebuilds every unit testbench and the top-level testbench with line and user
coverage on, runs them, merges the data of the passing runs with
``verilator_coverage`` and checks that every run passed (known failures of
``test-top`` set apart), that at least 90% of the lines and 90% of the
branches of ``rtl/`` were hit, that every exclusion has a reason, and that
every cover point of the test plan was hit. It ends with one line
``coverage: N passed, N failed``. Two runs are reported below: the last
complete run, and a run on the present tree whose unit testbenches had all
finished, and whose top-level cases had not, when this report was written.

Method
======

The existing targets (``test-common``, ``test-modmul``, ``test-spad``,
``test-ntt``, ``test-cmd``, ``test-load``, ``test-store``,
``test-integrity``, ``test-vmu``, ``test-aut``, ``test-bcu`` and the
top-level build ``tb-build``) are called with ``VL_SIM`` extended by
``VL_COV``, which adds ``--coverage-line``, ``--coverage-user`` and the
cover-point file ``dv/cov/cov_points.sv``. The top-level cases of
``dv/tests/cases/top.list`` run through the same case runner as
``test-top``, ``TB_PAR`` at a time, each with its fixed seed and its own
data file, and their results go through the same report as in ``test-top``
with ``dv/tests/cases/known_failures.txt``. Everything is written below
``build/cov/``.

Only runs that pass are merged. The data of a failing run is kept in
``build/cov/data/failed/`` and used only to say where a missed cover point
was reached. A top-level case listed as a known failure may fail without
failing the run check, exactly as in ``test-top``, and any other failing
run fails it. Points are counted over ``rtl/`` by source position, so a
point is hit when any instance of its module hit it in any passing run. The
two figures are defined as follows:

* a line is a source line spanned by a Verilator line or branch point, and it
  is hit when any point spanning it ran (the DA records of
  ``verilator_coverage --write-info``);
* a branch is one arm of an ``if``, ``else if`` or ``else``, one case item,
  or one arm of a conditional operator.

The merged data, an lcov file and annotated sources are left in
``build/cov/`` (``merged.dat``, ``coverage.info``, ``annotate/``), and every
missed line and branch is listed in ``build/cov/uncovered.txt``.

Running
=======

``make coverage`` runs outside CI, because its builds with coverage take
longer than CI allows on a two-core machine. The coverage build of every
testbench runs the same stimulus with the same assertions as ``make
test-top`` and the unit targets, and the target fails on any of the
following:

* a unit run that fails, as its ``test-<unit>`` target would;
* a failed case in the case report of ``test-top`` on the coverage runs,
  known failures set apart as in ``make test-top``;
* lines or branches below 90%, or a figure that cannot be computed (no data,
  a data file that does not parse, a crash of the report);
* an exclusion without a reason or one that no longer matches code;
* a cover point of the test plan that the test named for it does not hit,
  except the points listed with a reason in ``dv/cov/known_misses.txt``,
  which are reported as known misses.

The closing line is ``coverage: N passed, N failed``.

Line and branch coverage
========================

The run on the present tree was started on commit 4380aeb with ``JOBS=2``,
``COV_PAR=2`` and ``TB_PAR=2``. Its eleven unit testbenches all passed, and
their data alone gives the figures below, computed by
``dv/cov/cov_report.py`` over the unit data files of that run. Every unit
passes 90% of lines and of branches on its unit testbench alone. The
``top`` row is missing because only the top-level testbench contains
``vz_top``.

.. list-table:: Line and branch coverage of rtl/ from the unit testbenches of the present run
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - aut
     - 394 / 399, 98.7%
     - 162 / 164, 98.8%
   * - bcu
     - 599 / 600, 99.8%
     - 207 / 212, 97.6%
   * - cmd
     - 1051 / 1058, 99.3%
     - 313 / 322, 97.2%
   * - common
     - 266 / 267, 99.6%
     - 100 / 100, 100.0%
   * - integrity
     - 271 / 271, 100.0%
     - 71 / 74, 95.9%
   * - load
     - 1282 / 1285, 99.8%
     - 342 / 344, 99.4%
   * - ntt
     - 669 / 672, 99.6%
     - 226 / 230, 98.3%
   * - spad
     - 261 / 263, 99.2%
     - 53 / 54, 98.1%
   * - store
     - 965 / 967, 99.8%
     - 288 / 290, 99.3%
   * - vmu
     - 593 / 602, 98.5%
     - 170 / 174, 97.7%
   * - Total
     - 6351 / 6384, 99.5%
     - 1932 / 1964, 98.4%

The store engine has grown from 866 to 967 lines with its step records.
The figures of the last complete run, unit and top-level data merged, are
listed below. The last two columns give the lines and branches that the
unit testbenches alone and the top-level cases alone would reach, against
the same totals.

.. list-table:: Line and branch coverage of rtl/ in the last complete make coverage
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Unit tests alone, lines / branches
     - Top level alone, lines / branches
   * - aut
     - 397 / 397, 100.0%
     - 166 / 166, 100.0%
     - 98.7% / 98.8%
     - 100.0% / 100.0%
   * - bcu
     - 600 / 600, 100.0%
     - 212 / 212, 100.0%
     - 99.8% / 97.6%
     - 100.0% / 99.5%
   * - cmd
     - 1058 / 1058, 100.0%
     - 322 / 322, 100.0%
     - 99.3% / 97.2%
     - 99.9% / 100.0%
   * - common
     - 272 / 272, 100.0%
     - 102 / 102, 100.0%
     - 98.2% / 98.0%
     - 96.0% / 92.2%
   * - integrity
     - 271 / 271, 100.0%
     - 72 / 74, 97.3%
     - 100.0% / 95.9%
     - 98.2% / 94.6%
   * - load
     - 1282 / 1282, 100.0%
     - 344 / 344, 100.0%
     - 99.8% / 99.4%
     - 100.0% / 100.0%
   * - ntt
     - 672 / 672, 100.0%
     - 230 / 230, 100.0%
     - 99.6% / 98.3%
     - 99.7% / 99.6%
   * - spad
     - 266 / 266, 100.0%
     - 53 / 54, 98.1%
     - 100.0% / 98.1%
     - 100.0% / 98.1%
   * - store
     - 866 / 866, 100.0%
     - 258 / 258, 100.0%
     - 100.0% / 100.0%
     - 100.0% / 100.0%
   * - top
     - 11 / 11, 100.0%
     - none
     - 0.0% / none
     - 100.0% / none
   * - vmu
     - 664 / 664, 100.0%
     - 196 / 196, 100.0%
     - 98.6% / 98.0%
     - 100.0% / 100.0%
   * - Total
     - 6359 / 6359, 100.0%
     - 1955 / 1958, 99.8%
     -
     -
Both figures pass the 90% target. The three branches never taken are the
saturating holds of long counters, which need 2^24 or more cycles without a
reset or clear:

* ``rtl/integrity/vz_integrity.sv``, the watchdog and drain timer held at its
  32-bit maximum;
* ``rtl/integrity/vz_integrity_ctr.sv``, a status counter held at 2^32-1;
* ``rtl/spad/vz_spad_scrub.sv``, the 24-bit count of cycles since the last
  scrub read held at its maximum.

They are left in the figures rather than excluded, because they can be
reached.

Cover points
============

The cover points of the test plan are the cover properties of
``dv/cov/cov_points.sv``, bound into the design and the top-level testbench
and listed with their conditions and tests in ``dv/cov/coverpoints.txt``. A
point passes only when the test named for it hits it. The plan holds 111
points in the groups below. The hit counts are those of the last complete
run of ``make coverage``, which had 99 points. The twelve points added since
then have not yet been measured by a complete run.

.. list-table:: Cover points of the test plan and the last complete make coverage
   :header-rows: 1

   * - Group
     - Points
     - Hit
     - Missed or not measured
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
   * - NTT unit test at log N 12 to 16
     - 5
     - 5
     -
   * - Vector, automorphism and conversion steps in their unit tests
     - 10
     - 9
     - c_aut_step_taken (not measured)
   * - Key-ring reads held for an unlanded burst, key-ring slots refilled,
       key stream held at its window, conversion constant block landed
     - 4
     - 3
     - c_load_key_window_held (not measured)
   * - All four LOAD contexts running, constant blocks taken for the vector
       and for the conversion unit, both units requesting at once
     - 4
     - 0
     - c_load_ctx_all_busy, c_load_const_vmu, c_load_const_bcu,
       c_load_const_both (not measured)
   * - First burst of a limb held by the store fence or by a full table of
       limb entries
     - 2
     - 0
     - c_store_fence_held, c_store_entries_full (not measured)
   * - STORE step records: two steps of one job, all sixteen records in
       use, a step waiting for its producer while another is served, a
       retried job's ready step held by the fence
     - 4
     - 0
     - c_store_steps_two_of_job, c_store_steps_all_used,
       c_store_steps_wait_served, c_store_steps_fenced (not measured)
   * - Automorphism and conversion unit error events
     - 7
     - 7
     -
   * - Full-side yields and longest transfer waits on both scratchpad sides
     - 4
     - 4
     -
   * - Full rings, job table, fault-record queue and step queues
     - 10
     - 9
     - c_job_table_full
   * - Abort with AR or AW held
     - 2
     - 2
     -
   * - Reset in mid-traffic, APB access in the first cycle after reset
     - 2
     - 2
     -
   * - Total
     - 111
     - 98
     - 13

The four causes that no top-level case reported in the first complete run
(NTT_SUM, AUT_SUM, SCRUB_DED and MOD_DED) each have a case that makes the
error happen: errors:ntt_sum holds a partial sum of the result-row sum tree
at zero, errors:aut_sum drops one automorphism result row, ecc:scrub_double
places a double error where only the scrubber reads it, and ecc:mod_double
flips two bits of a modulus-table entry. The load engine's step queue is
seen full by the test-load case that sends seven steps back to back, which
fails unless a step was held. Each of these hit its point in the last
complete run of ``make coverage`` (inside ``.ci/run``), whose one miss was
c_job_table_full in lifecycle:lc7_entry_reuse. That case failed there on a
load write-client change that was then taken out of the design, and it
passes in ``make test-top`` on the present design.

The points added since that run cover the automorphism unit's accepted
steps, the LOAD contexts, the key stream held at released plus ring size,
the constant context serving each of its two consumers and both at once,
and the store's limb entries (a new attempt's first burst held by the fence
while the old attempt has writes outstanding, and a first burst held with
every limb entry in use). They name ``test-top`` where no single case is
written for them, so any top-level case may hit them.
The four STORE record points sit in the step records of the store engine
and name ``test-store`` and one top-level case each. The store unit
testbench fills all sixteen records with two producer-bound steps of each of
eight jobs and checks that a step of a ninth job is held until a record
frees. The limb-entry point names transfers:entries_full, a STORE of 36
limbs whose first write response is held for 12,000 cycles, so that limbs
behind it keep their entries until all 32 are in use.

In the unit testbenches of the present run, every one of the 51 points that
names a unit target was hit by it, among them the four STORE record points,
the store and load step queues seen full, and the key stream held at its
window. ``test-load`` also hits the four LOAD context and constant points,
and ``test-spad`` the four yield and longest-wait points, but those name
top-level cases and wait for them.

``dv/cov/known_misses.txt`` lists one point. c_store_fence_held is at the
issue stage, after the step records, and the records already hold every
ready step of a job whose older attempt still has limb entries. The issue
stage's check is therefore a second guard that no case reaches, and the
fence itself is covered by c_store_steps_fenced. This is read from the
design and not proved.

Forced faults
=============

A case that forces a datapath signal or injects a memory-side fault counts
the events that actually reached the design, and it fails when the count is
zero, so a force that misses its target cannot pass as a detected fault.
Forces hold one bit high and the next bit low. Where the forced word
carries a residue beside it, an event is a cycle in which the word is taken
with a value that no longer matches that residue. A change by a power of
two is never a multiple of 127, so this is exactly a cycle in which the
force changed the word. Registers without a residue are followed beside the
force from the values they load. The cycle of the release is not counted,
because the release comes before the edge that would take the word. The
count is printed beside the force in the simulation log.

The forced sites and what each counts are listed below.

.. list-table:: Forced-fault sites and the events they count
   :header-rows: 1

   * - Site
     - Cases
     - Counted event
   * - NTT second column, butterfly 5, forward sum bits 3 and 4
     - lifecycle:lc1_dispatch_abort, lifecycle:lc3_late_slverr,
       abort:decerr_flood, test-ntt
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
     - test-aut, test-bcu, test-ntt, test-vmu
     - poisoned read taken, lookup answered with the double error
   * - Memory-side flips, read and write errors, held B, AW and ARREADY
     - 62 top-level cases
     - every injection fired at least once by the end of the case

The conversion-unit case bcu:abort_both_bcu forces the operand register of
lane 5, which both passes of a BCU_EXT step load for every product, from
the first conversion read after both units are busy. The abort bound is
measured from the first error event of either unit, with both units busy
at the event, no scratchpad read of either unit past 64 cycles, both units
released from the job, and no new AR or AW of the job past the bound.
Scratchpad, seed-table, constant-table and modulus-table flips write the
RAM model directly and cannot miss.

Exclusions
==========

Six entries exclude 145 lines and 44 branches. One entry removes the
assertion-only code in the ``ifndef SYNTHESIS`` blocks of every
RTL file, three remove case defaults that no input can reach, and two remove
the elaboration-time functions of the RAM tile wrappers, which only compute
localparams and never run in simulation. Each entry and its reason is in
``dv/cov/exclusions.txt``. An entry that no longer matches any point fails
the check, and the report prints the source text of each excluded line so
that a shifted line number shows.

What was run and what was not
=============================

The run took 5,969 s of wall time from an empty build folder with
``JOBS=2``, ``COV_PAR=2`` and ``TB_PAR=2``, on a shared machine with a load
average of about 17 on eight cores. The two top-level builds took 55
minutes of it, because the jobserver of ``cov-runs`` held each of them to
one compiler process (the build now leaves that jobserver and compiles with
``JOBS`` processes, as ``test-top`` does). The 176 cases then took 40
minutes. Their simulations took 4,008 s together, 1.5 to 2 times the same
cases without coverage on the same machine, and the unit testbenches ran
beside them. All eleven unit runs passed, and 174 top-level cases passed
with 2 known failures (``aut:store_beside``, ``bcu:abort_both_bcu``), whose
data is not in the figures. The conversion unit test was run once more
after its full-queue case was added, and its data replaced that of the
first run before the merge and the report were repeated. The closing line
was ``coverage: 101 passed, 4 failed``, the four failures being the cover
points above. The same data reported again after the known-miss list was
added closes with ``coverage: 106 passed, 0 failed``.

A run of ``make coverage`` on the present tree, with the forced-fault
counts and the eight new cover points, was started with ``JOBS=3`` and
``TB_PAR=3`` on a machine shared with other builds at a load average near
30. Its ``test-common`` and ``test-modmul`` runs passed, the latter with
the new check that every one of its 14 fault sites changed a result. The
top-level build was still compiling after an hour when the run was stopped,
with no top-level case run and no report. The line
and branch figures and the cover-point counts above are therefore those of
the earlier runs, and the new cover points and the top-level forced-fault
counts have not been measured by a complete run. Without coverage,
``make test-ntt``, ``test-vmu``, ``test-aut`` and ``test-bcu`` passed with
the forced-fault counts, each force injecting between 3 and 17 faults that
the unit took. The top-level testbench with the counts passed Verilator's
lint with the cover points bound, but it was not built or run.

The run on the present tree (commit 4380aeb, with the case
transfers:entries_full and the known-miss entry added to the tree while the
top-level build was still compiling) started at 19:05 UTC on a machine
shared with seven other builds at a load average of 20 to 30. All eleven
unit runs passed, ``test-store`` with 44,769 checks and no failure. The two
top-level coverage builds took 57 and 47 minutes, and the top-level cases
started at 20:49. When this report was written 202 of the 214 cases had
run, all of them passing, and the merge, the cover-point check and the
closing line had not been produced. The same report script, run by hand
over the eleven unit data files and those 202 cases, gives 6,399 of 6,400
lines (100.0%) and 1,962 of 1,966 branches (99.8%), with every unit at
97.3% of branches or more. These are interim figures, not those of a
finished ``make coverage``. The data files of the cases
that had run show that errors:ntt_sum, ecc:scrub_double and ecc:mod_double
each report their cause at the top level, transfers:entries_full passed and
held a first burst with all 32 limb entries in use, and every top-level
point was hit by its named case except c_load_const_both (both consumers
requesting a constant block in one cycle), which no case had hit and which
only ``test-load`` reaches so far. The twelve stress cases still to run
could change that.

The following was not measured:

* toggle and expression coverage, which Verilator can collect but which the
  requirement does not ask for;
* continuous assignments without a conditional operator, which carry no
  Verilator line point;
* functions in the packages (``vz_pkg`` and the unit packages), which carry
  no points, so they are reached only through their callers' figures;
* the formal proofs, the mutant runs and gate-level simulation, which are
  separate targets.
