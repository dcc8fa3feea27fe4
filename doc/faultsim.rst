..
   =============================================================================
   faultsim.rst : stuck-at fault coverage of the multiplier residue check
   =============================================================================

######################################
Residue Check Fault Simulation
######################################

.. sectnum::

Result
======

Every modular multiplier checks ``a*b = t*q + r`` with residues modulo 127
and raises ``err_o`` when the identity or the range ``r < q`` fails. The
check is measured by stuck-at fault simulation of one synthesized lane
(``vz_modmul``, ``Stages`` = 7) with kyupy. The target is that at least 99%
of the faults that change a result are flagged by ``err_o``.

The figures below were measured by ``make faultsim`` on the netlist written
by ``make synth-lane``.

.. list-table:: Fault simulation of one lane (``make faultsim``)
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Value
   * - Cells in the netlist
     - 25,608
   * - Random valid operand sets
     - 4,096
   * - Fault-free results that differ from Python
     - 0
   * - Stuck-at faults on cell pins
     - 173,358
   * - Faults that change ``r_o`` or ``r_res_o``
     - 123,539
   * - Of those, faults that raise ``err_o`` with a changed result
     - 122,865
   * - Coverage (target 99%)
     - 99.45%
   * - Run time on four worker processes
     - 35 minutes on a shared machine

Of the faults, 132,169 distinct ones were simulated (the rest share a line
with another pin or cannot reach a result), and 34,090 of them ran on all
4,096 sets. The target is met with 674 output-changing faults unflagged.
The run closes with ``faultsim: 2 passed, 0 failed``, one check being that
the fault-free netlist matches Python and the other that the coverage
reaches 99%.

Unflagged Faults
================

The script sorts every fault that changes a result without raising
``err_o`` by the registers that the fault disturbs within its own clock
cycle (for a flip-flop pin, the flip-flop itself). The groups are listed
below, as measured by ``make faultsim``.

.. list-table:: Unflagged output-changing faults (``make faultsim``)
   :header-rows: 1
   :widths: 60 40

   * - Registers disturbed
     - Faults
   * - Only the output registers of ``r_o`` and ``r_res_o``
     - 579
   * - The valid chain or the enable of a stage register
     - 72
   * - Other pipeline registers
     - 23

The output registers are loaded in the last stage from the values that the
check has just compared, so a fault in them or in the cells that load them
is outside the checked region by construction. A fault that disturbs only
one of the two leaves ``r_o`` and ``r_res_o`` inconsistent, which the next
check that takes the carried residue as an input flags. A fault in the
valid chain or in a stage enable makes a whole stage keep or skip a word,
and the check then compares values that are consistent among themselves.
When ``valid_q`` itself is stuck, ``out_valid_o`` and ``err_o`` are both
suppressed, so the result never reaches a consumer and the job watchdog is
what reports it.

Method
======

Netlist and cell library
------------------------

The netlist is the Yosys output of the lane flow (ASAP7 RVT cells). kyupy
has no ASAP7 library, so ``syn/faultsim.py`` builds one from the slow-corner
Liberty files. A cell of up to four inputs whose function equals one kyupy
primitive under some pin order is mapped to that primitive, and any other
cell is decomposed into AND, OR, XOR and inverter primitives. The
flip-flops and tie cells are written out by hand, with the asynchronous
set and reset of ``DFFASRHQNx1`` modelled as synchronous, which gives the
same values at every clock edge because the stimulus changes ``rst_ni``
only between edges.

Faults
------

The fault list holds both stuck-at values on every connected pin of every
cell: inputs, outputs, flip-flop ``D`` and ``Q``, the reset and set pins and
the tie outputs. A stuck clock pin freezes its flip-flop at its power-up
value. A net with one reader is a single line in kyupy, so its driver and
reader pin faults are simulated once and counted twice. A fault from which
no path reaches ``r_o`` or ``r_res_o`` through any number of cycles cannot
change a result, so it is counted without simulation.

Operands
--------

Each operand set has a random bit length ``k`` from 17 to 32 and an odd
modulus ``q`` of exactly that length, so ``2^16 < q < 2^32``. Operands
``a`` and ``b`` are uniform below ``q``, and every 64th set uses
``a = b = q - 1``. Even sets are Barrett with ``mu = floor(2^(2k) / q)``
and odd sets Shoup with ``b_pre = floor(b * 2^32 / q)``, and each set
carries the correct residues ``a mod 127`` and ``b mod 127``. The expected
``r = a*b mod q`` and ``r mod 127`` come from Python integers, and the
fault-free netlist must reproduce them for every set.

Sequential simulation
---------------------

kyupy's ``LogicSim`` treats each flip-flop as a pseudo-input and a
pseudo-output of the combinational core (the full-scan view), and the
script clocks that core cycle by cycle for nine cycles in two-valued logic,
with the fault present from reset on. Cycle 0 holds ``rst_ni`` low, cycle 1
issues one operation in each of the 4,096 bit-parallel slots, cycles 2 to 7
are idle with random data on the data inputs, and the results are sampled
in cycle 8. Flip-flops without reset start from random values, the same in
the fault-free and the faulty run. The fault-free run is kept for every
cycle, and a faulty run evaluates in each cycle only the operations in the
fanout cones of the fault site and of the flip-flops whose faulty state
differs from the fault-free one, injecting the fault with kyupy's own
stuck-at injection in its compiled propagation kernel. Every other line
keeps its fault-free value, which is exact because it cannot differ.
During development this cone evaluation gave the same verdict as
evaluating the whole core every cycle on a sample of faults. Each fault
first runs on the first 256 operand sets, and a fault that is not yet both
output-changing and flagged runs again on all 4,096. A fault counts as
output-changing when ``r_o`` or ``r_res_o`` differs from the expected value
for at least one set, and as flagged when ``err_o`` is high for at least
one set whose result changed.

Not Run
=======

The following were not run and no figure above covers them.

* Back-to-back operations. Each slot carries one operation between idle
  cycles, so a fault whose effect needs a neighbouring operation in the
  pipeline is seen only against the random power-up state.
* The routed netlist. Buffers and resized cells added by placement and
  routing are not in the simulated netlist.
* Transition, bridging and multiple faults, and faults on the clock tree.
* The other arithmetic checks (NTT sum check, automorphism sum check).
