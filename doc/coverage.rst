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
``verilator_coverage`` and checks three things: at least 90% of the lines and
90% of the branches of ``rtl/``, every exclusion with a reason, and every
cover point of the test plan hit. It ends with one line
``coverage: N passed, N failed``. The figures below are from one run of the
whole flow on the tree as it stood when this report was written.

Method
======

The existing targets (``test-common``, ``test-modmul``, ``test-spad``,
``test-ntt``, ``test-cmd``, ``test-load``, ``test-store``,
``test-integrity`` and the top-level build ``tb-build``) are called with
``VL_SIM`` extended by ``VL_COV``, which adds ``--coverage-line``,
``--coverage-user`` and the cover-point file ``dv/cov/cov_points.sv``. The
top-level cases of ``dv/tests/cases/top.list`` run through the same case
runner as ``test-top``, ``TB_PAR`` at a time, each with its fixed seed and its
own data file. Everything is written below ``build/cov/``.

Only runs that pass are merged. The data of a failing run is kept in
``build/cov/data/failed/`` and used only to say where a missed cover point
was reached. Points are counted over ``rtl/`` by source position, so a point
is hit when any instance of its module hit it in any passing run. The two
figures are defined as follows:

* a line is a source line spanned by a Verilator line or branch point, and it
  is hit when any point spanning it ran (the DA records of
  ``verilator_coverage --write-info``);
* a branch is one arm of an ``if``, ``else if`` or ``else``, one case item,
  or one arm of a conditional operator.

The merged data, an lcov file and annotated sources are left in
``build/cov/`` (``merged.dat``, ``coverage.info``, ``annotate/``), and every
missed line and branch is listed in ``build/cov/uncovered.txt``.

Line and branch coverage
========================

The measured figures per unit are listed below. The last two columns give
the lines and branches that the unit testbenches alone and the top-level
cases alone would reach, against the same totals.

.. list-table:: Line and branch coverage of rtl/, measured with make coverage
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Unit tests alone, lines / branches
     - Top level alone, lines / branches
   * - cmd
     - 1002 / 1002, 100.0%
     - 302 / 302, 100.0%
     - 99.3% / 97.0%
     - 99.9% / 100.0%
   * - common
     - 138 / 138, 100.0%
     - 60 / 60, 100.0%
     - 96.4% / 96.7%
     - 100.0% / 96.7%
   * - integrity
     - 271 / 271, 100.0%
     - 72 / 74, 97.3%
     - 100.0% / 95.9%
     - 97.0% / 94.6%
   * - load
     - 820 / 820, 100.0%
     - 220 / 220, 100.0%
     - 99.9% / 99.5%
     - 100.0% / 100.0%
   * - ntt
     - 709 / 709, 100.0%
     - 240 / 240, 100.0%
     - 99.6% / 98.3%
     - 100.0% / 100.0%
   * - spad
     - 218 / 218, 100.0%
     - 47 / 48, 97.9%
     - 100.0% / 97.9%
     - 100.0% / 97.9%
   * - store
     - 877 / 877, 100.0%
     - 266 / 266, 100.0%
     - 99.5% / 100.0%
     - 100.0% / 100.0%
   * - top
     - 11 / 11, 100.0%
     - none
     - none
     - 100.0% / none
   * - Total
     - 4046 / 4046, 100.0%
     - 1207 / 1210, 99.8%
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
point passes only when the test named for it hits it. AUT_SUM has no point,
because no unit of this build raises it. The result per group is listed
below.

.. list-table:: Cover points hit by make coverage
   :header-rows: 1

   * - Group
     - Points
     - Hit
     - Missed
   * - Error causes in a completion or fault record
     - 21
     - 18
     - NTT_SUM, SCRUB_DED, MOD_DED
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
   * - Full rings, job table, fault-record queue and step queues
     - 7
     - 6
     - load engine step queue full
   * - Abort with AR or AW held
     - 2
     - 2
     -
   * - Reset in mid-traffic, APB access in the first cycle after reset
     - 2
     - 2
     -
   * - Total
     - 71
     - 67
     - 4

No top-level case injects an NTT sum error, a scrub double error or a
modulus-table double error, and no test fills the load engine's step queue,
so these four points fail the check until such tests exist.

Exclusions
==========

Four entries exclude 72 lines and 18 branches. One entry removes the
assertion-only code in the ``ifndef SYNTHESIS`` blocks of every RTL file,
and three remove case defaults that no input can reach. Each entry and its
reason is in ``dv/cov/exclusions.txt``. An entry that no longer matches any
point fails the check, and the report prints the source text of each
excluded line so that a shifted line number shows.

What was run and what was not
=============================

The run took 862 s of wall time on eight cores from an empty build folder,
and 138 s when repeated with the compiled objects in place. It covered eight
unit testbenches and 88 top-level cases. Of these, 93 runs passed and three
top-level cases failed (``queues:wdog_queued``, ``perf:ntt_load_store``,
``perf:ntt_store``), so their data is not in the figures and the closing
line counts a failed run check. The closing line of that run was
``coverage: 71 passed, 5 failed``.

The following was not measured:

* toggle and expression coverage, which Verilator can collect but which the
  requirement does not ask for;
* continuous assignments without a conditional operator, which carry no
  Verilator line point;
* functions in the packages (``vz_pkg`` and the unit packages), which carry
  no points, so they are reached only through their callers' figures;
* the vector, automorphism and basis conversion units, which this build
  does not contain;
* the formal proofs, the mutant runs and gate-level simulation, which are
  separate targets.
