..
   =============================================================================
   physical.rst : synthesis, layout and timing of the multiplier lane
   =============================================================================

############################
Physical Design Datasheet
############################

.. sectnum::

Flow
====

One checked modular multiplier lane (``vz_modmul`` with ``Stages`` = 7 and
the default one-bit tag) is taken through the stock OpenROAD flow on ASAP7
from one configuration, ``syn/lane/config.mk``, and one constraint file,
``syn/constraint.sdc``. Every build goes to ``build/syn/``. The lane is the
block that the NTT butterflies and the vector lanes instantiate, so its
timing sets the clock of the whole datapath.

The flow settings are listed below.

.. list-table:: Lane flow settings
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Value
   * - Platform
     - ASAP7, RVT cells, NLDM libraries
   * - Front end
     - slang (``SYNTH_HDL_FRONTEND``), ``SYNTH_ARGS = -noabc``, no adder map
   * - Corners
     - ``CORNER = WC`` for synthesis, ``CORNERS = WC BC`` for timing
   * - Floorplan
     - core utilization 50%, aspect ratio 1, placement density 0.60
   * - Threads
     - ``NUM_CORES = 4``

The make targets are listed below.

.. list-table:: Make targets
   :header-rows: 1
   :widths: 20 80

   * - Target
     - What it runs
   * - ``make synth-lane``
     - Yosys synthesis and floorplan, then setup and hold slack per corner
       with ideal clocks and no wire load
   * - ``make pnr-lane``
     - placement, clock tree, global and detailed routing, then RCX
       extraction and slack per corner with propagated clocks, routed nets
       and router violations
   * - ``make faultsim``
     - stuck-at fault simulation of the synthesized lane (see the Residue
       Check Fault Simulation datasheet)
   * - ``make synth``
     - synthesis and pre-placement timing of every repeated block and unit
       (section `Whole Design`_)

Constraints
===========

The clock ``clk_i`` has a period of 2778 ps (360 MHz) with 50 ps setup and
20 ps hold uncertainty. Every other input carries an input delay and every
output an output delay, each given separately as a maximum and a minimum.
The port delays are listed below.

.. list-table:: Port delays
   :header-rows: 1
   :widths: 30 20 20 30

   * - Ports
     - Maximum
     - Minimum
     - Environment
   * - All inputs except ``clk_i``
     - 556 ps
     - 0 ps
     - driven by ``BUFx2_ASAP7_75t_R``
   * - All outputs
     - 556 ps
     - 0 ps
     - 4 fF load

The maximum leaves a fifth of the period for wiring on either side, since
every lane port is registered in the instantiating unit. The minimum of zero
is the hardest hold case. There is no false path, multicycle path or other
timing exception. The reset ``rst_ni`` is timed like the data inputs, so its
recovery and removal checks are reported with the rest.

Synthesis and Floorplan
=======================

The figures below were measured by ``make synth-lane``. Floorplan timing
uses ideal clocks and no wire load, so its hold figures are not a sign-off
value (hold is repaired at clock tree synthesis).

.. list-table:: Lane after synthesis and floorplan (``make synth-lane``)
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - WC
     - BC
   * - Worst setup slack
     - +517 ps
     - +1378 ps
   * - Worst hold slack (ideal clock)
     - -38 ps
     - -28 ps
   * - Standard cells after synthesis
     - 25,608
     -
   * - Standard cells after floorplan
     - 25,615
     -
   * - Flip-flops
     - 1,080
     -
   * - Cell area
     - 3,143 um²
     -

The worst setup path at the slow corner runs from ``k_i`` through the
normalizing shift and the first 16x16 partial product into ``s1_ab_pp``, so
it includes the 556 ps input delay. The floorplan adds seven cells because
it gives each of the eight tied-off set pins its own tie cell. Synthesis
and floorplan took 3.5 minutes on a shared machine.

Placement and Routing
=====================

The figures below were measured by ``make pnr-lane``, after detailed
routing, with parasitics extracted by OpenRCX and read back as SPEF for both
corners and with propagated clocks.

.. list-table:: Lane after routing (``make pnr-lane``)
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - WC
     - BC
   * - Worst setup slack
     - +58 ps
     - +1230 ps
   * - Worst hold slack
     - +53 ps
     - +16 ps
   * - Logic cells (without tap, filler and decap cells)
     - 26,260
     -
   * - Nets routed
     - 26,382 of 26,382
     -
   * - Detailed router violations
     - 0
     -
   * - Die area
     - 6,936 um²
     -
   * - Routed wire length
     - 83,360 um
     -

Setup and hold are met at both corners at 360 MHz. The worst setup path is
still the first stage, from ``shoup_i`` into ``s1_ab_pp``. Its margin
shrinks from 517 ps at floorplan to 58 ps after routing, so a change that
lengthens the first stage or the input delay has little room. Detailed
routing started from 4,269 violations and reached zero in its third
optimization pass. The run from
placement to the end of routing took 71 minutes on four threads on a
shared machine, 52 of them in detailed routing.

Whole Design
============

``make synth`` synthesizes the design unit by unit, in the order of
``syn/units.tsv``, from one configuration (``syn/unit/config.mk``) and the
constraint file above. Repeated blocks (the multiplier lane and the NTT
butterfly) are synthesized once on their own. Each unit is then synthesized
inside ``vz_top`` with every other instance and every repeated block as a
black box whose timing model comes from the block's own run, and each unit
is timed with OpenSTA at the WC and BC corners before placement, on data
pins only. ``syn/summary.py`` collects instances, cells, flip-flops, macro
bits, area, worst setup slack and the worst path of every unit.

Arrays over 4,096 bits are built by the RAM wrappers from the platform's
fake RAM macros (``vz_ram_1r1w_tiles`` and ``vz_ram_sp_tiles``), whose
simulation models are in ``dv/macros``. The scratchpad banks stay black
boxes at full depth, because ASAP7 has no 1R1W macro of that size. The load
engine's tracker fields and burst addresses were moved into one
macro-sized table behind the RAM wrapper.

The vector, automorphism and basis conversion units are not yet listed in
``syn/units.tsv``, and no complete ``make synth`` run of the present design
is recorded here, so this datasheet gives no per-unit figures.

Not Run
=======

The following were not run, and no figure above depends on them.

* Layout of any block other than the lane (``make pnr`` over every unit).
* Gate-level simulation of the routed lane netlist and equivalence checking
  of it against the RTL.
* Fill, GDS merge and KLayout DRC (``make finish``). The router's own DRC
  count is the only layout check.
* ``make synth`` over every unit of the present design, and the timing of
  the vector, automorphism and basis conversion units.
