..
   =============================================================================
   physical.rst : synthesis, timing and layout of the units and the lane
   =============================================================================

############################
Physical Design Datasheet
############################

.. sectnum::

Flow
====

Every unit of ``vz_top`` is synthesized at full size (``VzDefaultCfg``) on
ASAP7 with the stock OpenROAD flow, each unit in a run of its own, and timed
with OpenSTA in OpenROAD at the slow and fast corners before placement. All
runs share one configuration, ``syn/unit/config.mk``, and one constraint
file, ``syn/constraint.sdc``. The table ``syn/units.tsv`` lists the runs,
one line each, and a new unit or block is added there.

Two kinds of run are made. A block is a datapath module repeated many
times, and it is synthesized once on its own: the multiplier lane
(``vz_modmul``), the NTT butterfly (``vz_ntt_bfly``), the vector lane
(``vz_vmu_lane``) and the conversion lane (``vz_bcu_mac``), each with its
own multiplier inside. A unit is synthesized inside ``vz_top`` with the
parameters ``vz_top`` gives it. The other instances of ``vz_top``, every
instance of a block and the scratchpad banks are black boxes in a unit run,
so each module is mapped once and a unit run takes at most 3.2 GiB.

A unit run keeps the unit as a module of its own under its RTL name, and the
unit rows of this datasheet come from such runs. The unit then keeps the
inputs that ``vz_top`` ties off, which a flat run would optimize away, so
its timing is slightly pessimistic. A block run is flat.

A black box is timed through an interface model that ``syn/bbox_lib.py``
writes for each unit run. Every input pin of the model has one setup time
and every output pin one clock-to-output delay, the worst of the pins of
its kind, as listed below. The pins of the scratchpad grant loop are the
exception and carry the budgets of section `Grant Loop`_.

.. list-table:: Interface models of black boxes
   :header-rows: 1
   :widths: 30 70

   * - Black box
     - Setup and clock-to-output delay
   * - Block
     - the internal part of the block's own worst input and output paths, at
       each corner, from the block's run
   * - Scratchpad bank
     - those of the ``fakeregfile_128x64`` macro (50 ps and 218 ps), without
       the row multiplexer of a tiled bank
   * - Another unit
     - the port delays of section `Constraints`_, which is what that unit's
       own run assumed
   * - Scratchpad, in the run of a client
     - the budgets of section `Grant Loop`_: the valid and enables of that
       client's requests are required by the request budget, and that
       client's grants leave at the grant budget; every other pin, the
       other clients' requests and grants included, as another unit
   * - Client, in the scratchpad's run
     - the consumer's budget as the setup time of its grant inputs; every
       other pin as another unit, so its requests leave at the port delay

The budgets of the scratchpad model cover only the elements of the client
under test, because another client's model gives its request at the
request budget itself, and a path between two models would have zero slack
by construction. The bit positions of the valid and enables are taken from the
request structs of ``vz_pkg`` and the connections of ``vz_top``, and a pin
of the loop that cannot be placed stops the run.

A block port is registered in the unit on one side and inside the block on
the other, apart from the logic that the block's own run times against its
input and output delays. A path into a block is therefore timed twice: in
the block's run from the input delay, and in the unit's run from the unit's
register through the model, which carries the block's own part of it.

The flow settings are listed below.

.. list-table:: Flow settings
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Value
   * - Platform
     - ASAP7, RVT cells, NLDM libraries
   * - Front end
     - slang (``SYNTH_HDL_FRONTEND``), ``SYNTH_ARGS = -noabc``, no adder map
   * - Hierarchy
     - flattened (``SYNTH_HIERARCHICAL = 0``) apart from the unit of a unit
       run (``VZ_KEEP_HIER = 1``, the default), black boxes set after
       elaboration by ``syn/blackbox.tcl`` (``SYNTH_CANONICALIZE_TCL``)
   * - Macros
     - fakeregfile and fakeram7 libraries and abstracts in
       ``ADDITIONAL_LIBS`` and ``ADDITIONAL_LEFS``
   * - Corners
     - ``CORNER = WC`` for synthesis, ``CORNERS = WC BC`` for timing
   * - Threads and limits
     - ``NUM_CORES = 2``, 14 GB of virtual memory and 120 minutes of wall
       time per run, ``SYN_JOBS`` runs side by side (three by default); a
       layout runs alone on three threads (four for the lane)
   * - Layout floorplan
     - per line of ``syn/pnr/blocks.tsv``: core utilization and placement
       density, aspect ratio 1, macro halo 2 um

The make targets are listed below. None of them is part of ``make ci``.

.. list-table:: Make targets
   :header-rows: 1
   :widths: 24 76

   * - Target
     - What it runs
   * - ``make synth``
     - every block and unit of ``syn/units.tsv``, ``SYN_JOBS`` at a time
       and the blocks first, then the per-unit table
       (``build/syn/summary.txt``)
   * - ``make synth-unit UNIT=u``
     - one line of ``syn/units.tsv``: Yosys synthesis, interface models,
       netlist repair and timing at both corners
   * - ``make sta-unit UNIT=u``
     - the interface models and timing of ``make synth-unit`` again, on its
       netlist, without Yosys
   * - ``make sta-top``
     - timing models and feed-through lists of the units from their unit
       netlists, then every path between units of ``vz_top`` at both
       corners (``build/syn/top/top.txt``)
   * - ``make synth-cells MODULE=m``
     - Yosys generic gate count of one module by submodule, for reading
   * - ``make synth-lane``
     - lane synthesis and floorplan, then setup and hold slack per corner
   * - ``make pnr BLOCK=b``
     - one line of ``syn/pnr/blocks.tsv``: synthesis, floorplan,
       placement, clock tree and routing, then RCX extraction, slack per
       corner with propagated clocks and one table row
       (``build/syn/pnr/b/row.txt``)
   * - ``make pnr-lane``
     - ``make pnr BLOCK=lane`` on four threads
   * - ``make gls BLOCK=b``
     - the unit testbench of one block (bfly or vlane) with every instance
       of the block replaced by the routed netlist of ``make pnr BLOCK=b``,
       or by the netlist named in ``GLS_NET``
   * - ``make gls-bfly``
     - ``make gls BLOCK=bfly``
   * - ``make gls-integrity``
     - a reset check from X in Icarus and one top-level case, each on the
       integrity unit netlist of the unit flow
   * - ``make faultsim``
     - stuck-at fault simulation of the synthesized lane (see the Residue
       Check Fault Simulation datasheet)

``make pnr BLOCK=b`` fails when the worst setup or hold slack at either
corner is negative, when the detailed router leaves any violation, when
fewer nets are routed than there are signal nets, or when any of these
figures is missing from the reports. A net counts as routed when it has any
wire, in ``syn/report.tcl`` as in the flow's own routed check
(``design_is_routed``), so an open inside a net is caught by neither. The
table row is written before the check, so a failing run keeps its figures.
``make synth-unit UNIT=u`` fails on negative setup slack at either corner or
on a missing slack, cell count or run time, and ``make synth`` prints its
table and then fails if any block or unit has failed. Hold slack before
placement is timed with an ideal clock and no clock tree, and hold is
repaired at clock tree synthesis, so unit synthesis reports it and does not
fail on it.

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

The maximum leaves a fifth of the period for wiring on either side of a
port whose far side is a register, and the minimum of zero is the hardest
hold case. Every block port and most unit ports have a register on the far
side. Two kinds of unit port meet the logic of another unit in the same
cycle instead, the requests and grants of the scratchpad, which carry the
budgets of section `Grant Loop`_, and the outputs of section
`Feed-Throughs`_, which follow an input of their own unit without a
register. A unit run times its own side of such a path against the port
delay and cannot see the whole path, so ``make sta-top`` times every path
between units whole on the unit netlists (section `Timing Between
Units`_). There is no false path, multicycle path or other timing
exception.

The unit timing in ``syn/sta.tcl`` reads the Yosys netlist into OpenROAD
with the interface models and abstracts of the black boxes. Yosys buffers
only the logic that it maps, so a net into the pins of many macros or black
boxes leaves synthesis with a small driver, and such drivers are first
resized against the library's slew and capacitance limits (``repair_design``).
No buffer can be inserted before placement, and nets have no wire load.
Resets are not yet buffered, so recovery and removal checks are off and
data pins only are timed.

Grant Loop
==========

The scratchpad grants a request in the cycle in which it is presented,
combinationally from the requests of all clients, and every client takes its
grant in the same cycle into its own registers. A path of the loop starts at
a client register, leaves the client as the valid or an enable of a request,
passes the scratchpad's arbitration and ends, as a grant, at a register of
the same or another client. The cycle of 2,728 ps (period less setup
uncertainty, slow corner) is divided as listed below.

.. list-table:: Grant loop budgets
   :header-rows: 1
   :widths: 22 48 30

   * - Part
     - Ports
     - Budget
   * - Client request
     - ``valid`` and ``en`` of ``spad_rd_req_o`` and ``spad_wr_req_o`` of the
       NTT, vector, automorphism and conversion units, ``spad_wr_req_o`` of
       the load engine and ``spad_rd_req_o`` of the store engine
     - out of the client by 556 ps (``req_max``)
   * - Arbitration
     - ``rd_req_i``, ``wr_req_i``, ``xfer_rd_req_i`` and ``xfer_wr_req_i`` of
       the scratchpad to ``rd_gnt_o``, ``wr_gnt_o``, ``xfer_rd_gnt_o``,
       ``xfer_wr_gnt_o`` and ``xfer_rd_block_o``
     - grants out by 1,800 ps (``gnt_max``), 1,244 ps after the request
   * - Consumer
     - ``spad_rd_gnt_i`` and ``spad_wr_gnt_i`` of every client and
       ``spad_rd_block_i`` of the store engine, to the client's registers
     - 928 ps, setup included

The row and data fields of a request go into the bank registers and keep the
port delays of section `Constraints`_. The read block of forced scrub slots
(``xfer_rd_block_o``) has the grant's budget, because it compares the scrub
interval registers in the same cycle and an APB write to them takes effect
at its edge. Each unit run checks its own part against the budgets through
the interface models, and ``make sta-top`` times the whole loop with the
logic of every client (section `Timing Between Units`_).

Feed-Throughs
=============

A feed-through is a unit output that follows one of the unit's inputs in
the same cycle, with no register between them, so a path through it starts
in one unit and ends in another with the feed-through's unit in between.
The feed-throughs of the units of ``vz_top`` are listed below, found on
the unit netlists by ``make sta-top`` (section `Timing Between Units`_).
The delay is the worst from the input to the output inside the unit over
the output's bits, at the slow corner before placement.

.. list-table:: Feed-throughs of the units
   :header-rows: 1
   :widths: 12 27 35 8 18

   * - Unit
     - Input, driven by
     - Output, taken by
     - Bits
     - Delay (WC)
   * - cmd
     - ``abort_mask_i``, integrity unit
     - ``step_valid_o``, the six units that execute steps
     - 6
     - 510 ps
   * - cmd
     - ``apb_req_i``, port of ``vz_top``
     - ``apb_rsp_o``, port of ``vz_top``
     - 1
     - 1,079 ps
   * - cmd
     - ``apb_req_i``, port of ``vz_top``
     - ``ctr_clear_o``, integrity unit
     - 4
     - 1,381 ps
   * - cmd
     - ``apb_req_i``, port of ``vz_top``
     - ``fault_pop_o``, integrity unit
     - 1
     - 1,407 ps
   * - cmd
     - ``prog_query_i``, the six units that execute steps
     - ``prog_count_o``, the same units
     - 42
     - 589 ps
   * - load
     - ``const_req_i``, vector and conversion units
     - ``const_req_ready_o``, the same units
     - 2
     - 217 ps
   * - store
     - ``step_cmd_i`` and ``step_valid_i``, command processor
     - ``step_ready_o``, command processor
     - 1
     - 451 ps
   * - spad
     - ``rd_req_i``, NTT, vector, automorphism and conversion units
     - ``rd_gnt_o``, the same units
     - 4
     - 887 ps
   * - spad
     - ``rd_req_i``, the same units
     - ``xfer_rd_gnt_o``, store engine
     - 8
     - 1,053 ps
   * - spad
     - ``wr_req_i``, NTT, vector, automorphism and conversion units
     - ``wr_gnt_o``, the same units
     - 4
     - 978 ps
   * - spad
     - ``wr_req_i``, the same units
     - ``xfer_wr_gnt_o``, load engine
     - 8
     - 1,154 ps
   * - spad
     - ``xfer_rd_req_i``, store engine
     - ``rd_gnt_o`` and ``xfer_rd_gnt_o``
     - 12
     - 1,003 ps
   * - spad
     - ``xfer_wr_req_i``, load engine
     - ``wr_gnt_o`` and ``xfer_wr_gnt_o``
     - 12
     - 996 ps
   * - spad
     - ``regs_i``, command processor
     - ``rd_gnt_o``, ``xfer_rd_gnt_o`` and ``xfer_rd_block_o``
     - 13
     - 969 ps

The scratchpad's rows are the grant loop of section `Grant Loop`_. Its
``regs_i`` reaches the read grants and the read block through the forced
scrub slots, which compare the scrub interval in the same cycle. A write
request never reaches a read grant, and a read request never a write grant.
The NTT, vector, automorphism, conversion and integrity units have no
feed-through. The command processor's ``apb_rsp_o`` runs between ports of
``vz_top`` and is timed against their port delays. Every other row joins
three units in one cycle. Two feed-throughs can also follow each other, so a
path from the integrity unit's abort mask can pass the command processor's
``step_valid_o`` and the store engine's ``step_ready_o`` and end in the
command processor.

Timing Between Units
====================

``make sta-top`` times ``vz_top`` on the netlists of ``make synth-unit``.
Every unit other than the scratchpad is linked from the netlist of its own
run with the models of its own black boxes and the constraint file, its
nets are repaired as in the unit timing, and OpenSTA writes its timing model
at both corners (``write_timing_model``) under the name of its black box in
the scratchpad's run. A timing model holds, by load, the unit's setup time
at every input, its clock-to-output delay at every output and its delay
through every feed-through. The scratchpad's netlist is then linked as
``vz_top`` with these eight models in place of the units' interface models,
and only the reset synchronizer and the scratchpad banks keep theirs. A
path that leaves one unit and enters another is therefore timed with the
logic of both, through the scratchpad's own netlist where it passes the
arbitration, and through a model's delay where it passes another unit's
feed-through. As in the unit timing, no buffer is inserted, so a net of
high fanout that placement would buffer counts with its whole load.

The feed-throughs are found at the slow corner. Before a unit's model is
written, the paths from each of its input buses to its outputs are taken
from its netlist. The scratchpad is not linked alone, because each of its
41,000 input ports starts a timing tag of its own, and the repair of its
nets did not finish in 35 minutes. Its feed-throughs are taken in the linked
``vz_top`` instead, as the paths from the model outputs that drive its cells
to the model inputs that its cells drive, and its delay is the arrival at
the model input less that at the model output. The list is written to
``build/syn/top/feed.txt``, one line per unit instance, input bus and output
bus, with the number of output bits reached and the worst delay in ps.

The run takes 50 to 59 minutes on two threads, most of it in writing the
eight models, and at most 4.2 GB, in the store engine's model step. Each
OpenROAD step is stopped at 6 GB of virtual memory or two hours of wall
time, which fails the target.

The figures are written to ``build/syn/top/top.txt``, one line per corner
and figure, with the fields listed below. The reports folder of
``build/syn/top/spad`` holds the worst path into each unit with its points
(``top_WC.rpt`` and ``top_BC.rpt``) and the ten worst paths through the
loop ports (``loop_WC.rpt`` and ``loop_BC.rpt``). The target fails on a
negative slack, on a missing, repeated or unexpected line, on a slack or
budget that is not a whole number of picoseconds, and on a missing or
unreadable feed-through list (``syn/top_check.py``).

.. list-table:: Figures of the top-level timing (``top.txt``)
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Content
   * - 1, 2
     - corner, and unit instance (``u_ntt``) or ``vz_top``
   * - 3
     - figure: ``in`` for the worst path through any input of the unit,
       ``worst`` for the worst path of the whole design, and for a
       scratchpad client ``rd_req`` or ``wr_req`` for the valid and enables
       of a request, ``rd_gnt`` or ``wr_gnt`` for a grant and ``rd_block``
       for the store engine's read block
   * - 4
     - slack in ps
   * - 5, 6
     - start and end point of the path
   * - 7
     - loop ports only: budget left in ps at the slow corner, for a request
       the request budget less the latest valid or enable out of the
       client, for a grant the time by which the client needs the grant
       less the grant budget; ``-`` at the fast corner, or for a grant path
       that does not end at the grant input

A request line's path ends at the grant input of some client. A grant
line's path starts at a client's request or at another input of the
arbitration, such as a register of the command processor. A path that
starts in a unit's model starts at the model's output pin, which stands
for the register behind it, and a path that ends in a model ends at the
input pin, whose setup time holds the unit's logic up to its register.
The slack is that of the whole path. The budget column shows which part of
the loop uses the time: a negative budget with a positive slack means that
the part takes time that another part leaves, which the loop allows but
the unit run of that part reports as negative slack.

The last run was made on the netlists of section `Unit Synthesis and
Timing`_ with the flow of commit 278ab16, and passed
(``sta-top: 62 figure lines, 64 feed-through lines, pass``) in 59 minutes
beside other runs. Its worst path into each unit is listed below. Over the
whole design the worst slack is +382 ps at the slow corner and +549 ps at
the fast one, the latter between the APB ports of ``vz_top``. Of the grant loop lines, the worst is +583 ps
at the slow corner (the conversion unit's write request to the load
engine's write grant) and +1,532 ps at the fast corner, and the least
budget left is 91 ps, for the vector unit's read grant.

.. list-table:: Worst path into each unit (``make sta-top``)
   :header-rows: 1
   :widths: 14 12 54 20

   * - Unit
     - WC (ps)
     - Worst path at the slow corner
     - BC (ps)
   * - ``u_cmd``
     - +382
     - ``u_cmd/step_cmd_o[628]`` to ``u_cmd/step_ready_i[1]``, through the store engine
     - +549
   * - ``u_load``
     - +583
     - ``u_bcu/spad_wr_req_o[6025]`` to ``u_load/spad_wr_gnt_i[0]``
     - +1,532
   * - ``u_store``
     - +382
     - as for ``u_cmd``
     - +1,182
   * - ``u_spad``
     - +583
     - as for ``u_load``
     - +1,327
   * - ``u_ntt``
     - +790
     - ``u_bcu/spad_wr_req_o[6025]`` to ``u_ntt/spad_wr_gnt_i``
     - +1,516
   * - ``u_vmu``
     - +659
     - ``u_bcu/spad_rd_req_o[1940]`` to ``u_vmu/spad_rd_gnt_i``
     - +1,482
   * - ``u_aut``
     - +764
     - a scratchpad bank's read data to ``u_aut/spad_rd_rsp_i[801]``
     - +1,554
   * - ``u_bcu``
     - +917
     - ``u_bcu/spad_wr_req_o[6025]`` to ``u_bcu/spad_wr_gnt_i``
     - +1,697
   * - ``u_integrity``
     - +388
     - ``apb_req_i[44]`` to ``u_integrity/fault_pop_i``
     - +601

Memories
========

All RAMs sit behind two wrappers, ``vz_ram_1r1w`` (one read and one write
port) and ``vz_ram_sp`` (one port). In simulation each wrapper is its own
behavioural model. In synthesis an array of at most 4,096 bits stays in
flip-flops, and a larger one is built from ASAP7 macros by
``vz_ram_1r1w_tiles`` or ``vz_ram_sp_tiles``: each picks the macro with the
least total area for the array, enables only the row of macros that an
address selects and multiplexes the read data by the registered row. The
1R1W wrapper uses the fakeregfile macros (1R1W, 32x46, 64x64 and 128x64,
write mask tied high) and the single-port wrapper the fakeram7 macros (no
write mask). Both assume that a macro holds its read data while it is not
read, as the behavioural models do. In a write cycle the single-port wrapper
returns the old word of the written address, whether it is built from
flip-flops or from macros. ``make test-common`` checks both tiled
wrappers against the behavioural ones, with the macro models of
``dv/macros/``.

The arrays of the design and their implementation are listed below.

.. list-table:: Arrays in synthesis
   :header-rows: 1
   :widths: 22 12 16 14 36

   * - Array
     - Unit
     - Words x bits
     - Bits
     - Implementation
   * - Step buffer
     - cmd
     - 512 x 512
     - 262,144
     - 32 x ``fakeregfile_128x64``
   * - Seed table
     - ntt
     - 15,360 x 39
     - 599,040
     - 120 x ``fakeregfile_128x64``
   * - Output buffer
     - ntt
     - 48 x 2,544
     - 122,112
     - 40 x ``fakeregfile_64x64``
   * - Read trackers, per port
     - load
     - 64 x 97
     - 6,208
     - 2 x ``fakeregfile_64x64``
   * - Constant beat buffer, per port
     - load
     - 16 x 521
     - 8,336
     - 12 x ``fakeregfile_32x46``
   * - Scratchpad bank, 128 of them
     - spad
     - 32,768 x 39
     - 1,277,952
     - black box
   * - Modulus table
     - cmd
     - 60 x 97
     - 5,820
     - flip-flops, see below
   * - Write trackers, per port
     - store
     - 64 x 49
     - 3,136
     - flip-flops
   * - Write lanes, 4 per port
     - store
     - 4 x 513
     - 2,052
     - flip-flops

The modulus table stays in flip-flops. It has a read port for each of the
six execution units and one for the register interface, each answers in
the next cycle, which the load and store engines rely on, and a register
write reads and rewrites its entry in the cycle of the access. A register
file serves one read per cycle and answers from its output, so a macro
build needs one copy per port (two 64x64 macros each) and moves the
SECDED decoders into the cycle of the consumer, which changes the lookup
timing of the load and store engines. The flop table costs 80,028 Yosys
generic gates with its multiplexers and decoders, a fifth of the command
processor (``make synth-cells MODULE=vz_cmd``), which is more area than
such a macro build, so it is listed as a known issue. The write lanes of
the store engine are four words deep, where a macro row would be mostly
unused, and the write trackers are under the size limit.

The NTT output buffer is built from 40 register-file macros, because its
2,544-bit entries would make it the largest flop array of the unit. The NTT,
vector and conversion units build their result buffers on one queue module
(``vz_obuf_queue``), which splits the RAM into eight groups of whole macros
and decides the read of every group a cycle ahead.

The seed table is 120 macros of 128 words, and every one of them takes the
same write data and read address. The write data are registered in
``vz_ntt_seed`` after the SECDED encoder, so that the net into the 120
macros starts at a flip-flop. A read in the cycle after a host write returns
the old word.

Scratchpad Bank
---------------

Each of the 128 scratchpad banks is a 1R1W array of 32,768 words of 39
bits, and ``make synth`` keeps it a black box. ASAP7 offers no 1R1W macro
of that depth. Two ways of building a bank from the platform's macros are
compared below.

.. list-table:: A 32,768 x 39 1R1W bank from ASAP7 macros
   :header-rows: 1
   :widths: 28 24 24 24

   * - Construction
     - Macros per bank
     - Area per bank
     - Area of 128 banks
   * - ``fakeregfile_128x64``, 256 rows of one macro, 25 bits unused
     - 256
     - 70,448 um²
     - 9.02 mm²
   * - ``fakeram7_2048x39``, 16 rows, each macro accessed twice per cycle
     - 16
     - 53,662 um²
     - 6.87 mm²

The register-file construction is a true 1R1W bank with the wrapper's
tiling, at the cost of a 256-to-1 read multiplexer of 39 bits per bank and
32,768 macros to place. The single-port construction needs a write and a
read in every 2.78 ns cycle, so each macro runs at 720 MHz from a doubled
clock. The fake macro's minimum period of 157 ps allows it, but a real
2,048-word SRAM at 720 MHz in 7 nm is not assured. The register-file
construction is the one the layout at reduced depth uses.

Load Engine Cells
=================

The load engine was the largest unit. Its cells before and after the
changes are listed below by module, as Yosys generic gates before mapping,
counted by ``make synth-cells MODULE=vz_load``. Each row sums every
instance of the module and leaves out its submodules.

.. list-table:: Load engine generic gates (``make synth-cells MODULE=vz_load``)
   :header-rows: 1
   :widths: 34 10 18 18 20

   * - Module
     - Instances
     - Gates before
     - Gates after
     - Flip-flops before
   * - ``vz_load_spadwr``, scratchpad write scheduler
     - 1
     - 73,539
     - 73,539
     - 4,778
   * - ``vz_load_sum``, range check and checksum terms
     - 4
     - 63,440
     - 63,440
     - 5,080
   * - ``vz_ram_1r1w``, read trackers
     - 8
     - 50,928
     - 8 and 8 macros
     - 25,220
   * - ``vz_load_limbs``, per-limb counts and checksums
     - 1
     - 50,408
     - 40,480
     - 5,901
   * - ``vz_fifo``, skid buffers and AR queues
     - 12
     - 31,936
     - 31,936
     - 18,036
   * - ``vz_load_port``, read managers
     - 4
     - 16,208
     - 16,208
     - 3,664
   * - ``vz_agu``, address quads
     - 8
     - 12,472
     - 12,472
     - 1,192
   * - Others (reduction, contexts, bursts, errors, step queue)
     - 9
     - 29,036
     - 29,036
     - 5,834
   * - Total
     -
     - 327,967
     - 267,119
     - 69,705

Most of the cells were flip-flops and multiplexers of four kinds of state:
the read trackers (two tables of 64 entries per port, 55 and 42 bits, each
under the size limit and so in flops), the skid buffers (two FIFOs of four
542-bit beats per port), the per-limb checksum state and the write
scheduler's choice of beats for the eight bank groups. ASAP7 has no
flip-flop with an enable, so each of these flops also costs a multiplexer
cell after mapping.

The two tracker tables of a port are now one table of 64 words of 97 bits,
which is over the size limit and is built from two register-file macros.
In the per-limb checksums, the two ports of a pair add their contributions
once when both belong to the same limb, and each of the 16 limb entries
selects its pair sums instead of adding four masked terms.

The skid buffers stay in flops, because the write scheduler chooses among
the buffered beats of every port in the same cycle. The checksum terms of
``vz_load_sum`` are the arithmetic of sixteen words per beat on four ports
at full rate. After mapping, the load engine is the unit listed in the
table of the next section.

Unit Synthesis and Timing
=========================

The figures below were measured by ``make synth`` units run two or three at
a time (``make synth-unit`` with the rows of ``syn/units.tsv``). A row gives
one block or unit with its instances in ``vz_top``, its standard cells,
flip-flops and macros, the bits those macros hold, the area of cells and
macros, and the worst setup slack at both corners with the worst path at
the slow corner. A unit's figures leave out its black boxes, whose own rows
are counted once per instance in the design totals. The scratchpad banks
are in no row.

Every row comes from the ninth run, on the RTL of commit 7ab2472, which is
that of the present tree, made with the grant loop budgets in the interface
models. The blocks and the command processor, load engine and store engine
were started at commit 2a4d015, whose RTL differs only inside the
integrity unit, a black box in those runs. The run took 104 minutes, two
units at a time.

.. list-table:: Per-unit synthesis and timing (``make synth``)
   :header-rows: 1

   * - Unit
     - Instances
     - Cells
     - Flip-flops
     - Macros
     - Macro bits
     - Area (um²)
     - WC setup (ps)
     - BC setup (ps)
     - Worst path (WC)
   * - vz_modmul
     - 71
     - 25,608
     - 1,080
     - 0
     - 0
     - 3,143
     - +517
     - +1,378
     - ``k_i[1]`` to ``s1_ab_pp[30]$_DFFE_PP_/D``
   * - vz_ntt_bfly
     - 64
     - 29,727
     - 1,519
     - 0
     - 0
     - 3,708
     - +460
     - +1,356
     - ``mod_mul_i[7]`` to ``u_mul.s1_ab_pp[30]$_DFFE_PP_/D``
   * - vz_vmu_lane
     - 128
     - 29,389
     - 1,344
     - 0
     - 0
     - 3,621
     - +438
     - +1,339
     - ``mod_mul_i[9]`` to ``u_mul.s1_ab_pp[62]$_DFFE_PP_/D``
   * - vz_bcu_mac
     - 64
     - 33,086
     - 1,378
     - 0
     - 0
     - 4,073
     - +428
     - +1,336
     - ``modulus_i[8]`` to ``u_modmul.s1_ab_pp[95]$_DFFE_PP_/D``
   * - vz_bcu_reduce
     - 64
     - 25,458
     - 1,155
     - 0
     - 0
     - 3,168
     - +589
     - +1,412
     - ``mod_i[317]`` to ``s3_fold_res[4]$_SDFFCE_PP0P_/D``
   * - cmd
     - 1
     - 494,402
     - 40,747
     - 32
     - 262,144
     - 66,623
     - +233
     - +959
     - ``apb_req_i[44]`` to ``u_integrity/fault_pop_i``
   * - load
     - 1
     - 464,727
     - 60,398
     - 56
     - 103,424
     - 69,452
     - +193
     - +387
     - ``u_load/u_spadwr.spad_wr_req_o[6096]$_DFF_PN0_/QN`` to ``u_spad/xfer_wr_req_i[6096]``
   * - store
     - 1
     - 694,406
     - 119,127
     - 9
     - 13,248
     - 96,705
     - +313
     - +445
     - ``u_store/u_rdsched.slot_valid_q[1]$_DFFE_PN0P_/QN`` to ``u_spad/xfer_rd_req_i[1937]``
   * - spad
     - 1
     - 265,875
     - 51,534
     - 0
     - 0
     - 39,873
     - +87
     - +694
     - ``u_vmu/spad_wr_req_o[6066]`` to ``u_load/spad_wr_gnt_i[5]``
   * - ntt
     - 1
     - 339,796
     - 33,515
     - 160
     - 1,146,880
     - 83,588
     - +308
     - +464
     - ``u_spad/wr_gnt_o[0]`` to ``u_ntt/u_issue.wr_cnt_q[13]$_DFFE_PN0P_/D``
   * - vmu
     - 1
     - 239,609
     - 27,472
     - 110
     - 161,920
     - 39,073
     - +101
     - +462
     - ``u_spad/rd_gnt_o[1]`` to ``u_vmu/u_issue.key_burst_q[18]$_DFFE_PN0P_/D``
   * - aut
     - 1
     - 489,270
     - 55,003
     - 109
     - 160,448
     - 71,084
     - +348
     - +486
     - ``u_spad/rd_rsp_o[9220]`` to ``u_aut/u_sum.gen_tree[0].sum0_q[237]$_DFFE_PP_/D``
   * - bcu
     - 1
     - 125,741
     - 12,175
     - 88
     - 351,296
     - 28,948
     - +200
     - +387
     - ``u_bcu/u_issue.req_half_q$_DFFE_PP_/Q`` to ``u_spad/rd_req_i[8068]``
   * - integrity
     - 1
     - 117,960
     - 12,666
     - 0
     - 0
     - 14,670
     - +1,097
     - +1,615
     - ``u_ntt/busy_o[25]`` to ``u_integrity/retries_q[65]$_DFFE_PN0P_/D``
   * - Design
     - 
     - 14,461,090
     - 920,677
     - 564
     - 2,199,360
     - 1,897,424
     - +87
     - +387
     - 

run: lane          1.8 min    0.2 GiB peak
run: bfly          2.0 min    0.2 GiB peak
run: vlane         1.9 min    0.2 GiB peak
run: blane         2.2 min    0.3 GiB peak
run: bred          1.6 min    0.2 GiB peak
run: cmd          21.3 min    3.1 GiB peak
run: load         63.4 min    3.2 GiB peak
run: store        20.1 min    3.1 GiB peak
run: spad         14.0 min    3.1 GiB peak
run: ntt          15.7 min    3.1 GiB peak
run: vmu           8.5 min    3.1 GiB peak
run: aut          15.5 min    3.2 GiB peak
run: bcu           4.8 min    3.1 GiB peak
run: integrity     6.6 min    3.1 GiB peak
run: total       179.3 min

Every row meets 360 MHz at both corners before placement. The scratchpad
has the least margin at the slow corner (+87 ps, its arbitration against
the grant budget), and the load engine and conversion unit at the fast
corner (+387 ps, with the budgets of the grant loop).

A path through a net of high fanout is pessimistic by the delay of the
buffer tree that placement would add, and is reported as measured. The seed
read address and write data reach 120 macros, which cover about 34,000 um²,
from one register each, so the layout must build buffer trees for these
nets.

Earlier Runs
------------

The paths that missed 360 MHz at the slow corner in earlier runs, or met
it with no margin, are listed below with the change that closed each. The
earliest run was made before the vector, automorphism and conversion units
were added.

.. list-table:: Paths without margin at the slow corner in earlier runs (``make synth``)
   :header-rows: 1
   :widths: 10 8 14 36 32

   * - Run
     - Unit
     - WC slack
     - Path
     - Change
   * - earliest
     - cmd
     - -278 ps
     - the dispatcher's job choice and 32-to-1 field select
     - a step is picked in one cycle and its command assembled in the next
   * - earliest
     - ntt
     - -306 ps
     - the sum check operands
     - operands and residues registered ahead of the multiplier
   * - earliest
     - ntt
     - -46 ps
     - the seed write encoder
     - seed writes registered before the table
   * - earliest
     - ntt
     - -2,548 ps
     - the seed read address into 120 macros
     - drivers resized before timing (``repair_design``)
   * - first
     - load
     - -1,313 ps
     - the write client's beat choice, which visited the four ports one
       after the other and took two beats from each against the classes
       left open by every earlier take, eight searches in series
     - both takes of a port chosen in one step from the oldest beat of each
       class and the age order of the class heads, one chain of four steps
       per starting port, picked by the rotation register at the end
       (+393 ps in the third run)
   * - first
     - aut
     - -400 ps
     - scratchpad write grant into the result buffer's pop and RAM read,
       which enable the head and skid registers, the RAM macros and the
       read pointer (117 loads, 1,763 ps on one unbuffered NOR2 cell)
     - the RAM output held as a third stage in front of two slots, so the
       RAM read and the slot loads depend on registered state only
   * - third
     - aut
     - -2,002 ps
     - the buffer's entry count through the RAM read enable, one
       ``AOI21x1`` cell of 3,490 ps driving 115 loads, with 119 failing
       endpoints (-125,899 ps in all): the read enables of the 109 macros
       at -990 ps each, the read pointer and the entry count
     - the RAM read decided a cycle ahead in nine registers, the RAM split
       into eight groups of whole macros, each with its own read enable
       and address (0 ps in the fourth run)
   * - fourth
     - aut
     - 0 ps
     - the head pointer of the two slots, which selects the 5,008-bit
       head, into the scratchpad's write request, buffered by ABC as a
       chain of an inverter and 33 buffers
     - the head pointer copied once per scratchpad bank group, so no
       register steers more than 639 head bits (+183 ps in the fifth run)

The automorphism unit's fifth run is the last with its hold slack recorded
here, and its figures are listed below. The negative hold slack at the fast
corner is at a macro's write data pin.

.. list-table:: Automorphism unit, fifth run (``make synth-unit UNIT=aut``)
   :header-rows: 1
   :widths: 28 36 36

   * - Figure
     - WC
     - BC
   * - Worst setup slack
     - +183 ps
     - +1,221 ps
   * - Worst setup path
     - ``u_spad/rd_rsp_o[11715]`` to
       ``u_aut.u_sum.gen_tree[0].sum0_q[880]``
     - ``u_spad/rd_rsp_o[11971]`` to
       ``u_aut.u_sum.gen_tree[0].sum0_q[950]``
   * - Worst hold slack (ideal clock)
     - +27 ps
     - -22 ps
   * - Worst hold path
     - ``u_aut.tag_d[2][93]`` to the write data of a macro of RAM group 7
       of the result buffer
     - the same

The Yosys wall time and peak memory of the earlier runs are listed below,
with the first run's figure first in every row. The runs shared the machine
with test builds and other runs at load averages between 7 and 31, so their
wall times follow the load as much as the design.

.. list-table:: Run time and memory of the earlier runs (``make synth-unit``)
   :header-rows: 1
   :widths: 40 30 30

   * - Run
     - Yosys wall time
     - Peak memory
   * - lane, bfly, vlane, blane
     - 1.6, 1.9, 1.8 and 2.9 min, 2.8, 3.0, 3.3 and 4.1 min in the seventh
       run
     - 0.2 GiB each
   * - cmd
     - 30.0 min, 64.1 min in the seventh run
     - 3.1 GiB
   * - load
     - 43.5 min, 103.6 min in the third run (106 min for the whole
       ``make synth-unit``), 114.6 min in the sixth run, stopped by the
       120-minute cap in technology mapping in the seventh run, after
       64 minutes of ABC processor time
     - 3.1 GiB, 3.2 GiB in the seventh run
   * - store
     - 25.1 min, a rerun stopped by the 120-minute cap after 110.6 min of
       ABC, 19.3 min in the third run (22 min for the whole
       ``make synth-unit``), 42.8 min in the sixth run
     - 3.1 GiB
   * - spad
     - 9.4 min
     - 3.1 GiB
   * - ntt
     - 38.9 min, 63.3 min in the seventh run
     - 3.1 GiB
   * - vmu
     - 8.4 min
     - 3.1 GiB
   * - aut
     - 14.2 min, 11.5 min in the third run, 35.7 min in the fourth run
       (42 min for the whole ``make synth-unit``), 14.8 min in the fifth
       run (18 min)
     - 3.1 GiB, 3.2 GiB in the fifth run
   * - integrity
     - 5.8 min, 5.9 min in the third run
     - 3.1 GiB
   * - bcu (table below)
     - 15.7 min, 27.0 min in the seventh run
     - 3.1 GiB

The conversion unit's 64 reduction lanes (``vz_bcu_reduce``, eleven 16x16
multipliers each, about 1.6 million cells in all) are a block of their own
(``bred`` in ``syn/units.tsv``) and a black box in the unit run, because
no run of the unit with the lanes inside completed technology mapping
within the time cap or the machine's memory. The runs of the unit and its
lane blocks are listed below.

.. list-table:: Runs of the conversion unit and its lane blocks (``make synth-unit``)
   :header-rows: 1
   :widths: 34 22 22 22

   * - Run
     - Yosys wall time
     - Peak memory
     - Outcome
   * - blane (``vz_bcu_mac``)
     - 6.1 min
     - 0.24 GiB
     - 7.6 min in all
   * - bred (``vz_bcu_reduce``)
     - 9.0 min
     - 0.23 GiB
     - 10.8 min in all
   * - blane and bred, seventh run
     - 4.1 and 6.0 min
     - 0.25 and 0.22 GiB
     - 5.3 and 6.9 min in all
   * - bcu, lanes of ``vz_bcu_reduce`` inside
     - 49.9 min elaboration, for 5.9 min of processor time
     - 3.1 GiB
     - stopped by the 60-minute cap then in force
   * - bcu, resumed twice after elaboration
     - 27.7 and 8.4 min
     - 1.6 and 3.0 GiB
     - killed by the kernel, machine out of memory
   * - bcu, both lane blocks as black boxes
     - 15.7 min
     - 3.1 GiB
     - 19.6 min in all
   * - bcu, seventh run, with the term of a scaling read
     - 27.0 min
     - 3.1 GiB
     - 37.4 min in all

Integrity Unit Netlist Simulation
---------------------------------

``make gls-integrity`` simulates the integrity unit as synthesized by the
unit flow, in place of its RTL. The flow of ``make synth-unit
UNIT=integrity`` is run again in its own folder
(``build/syn/gls-integrity``), so the run of ``make synth`` is left as it
is. The target runs that synthesis when the netlist is missing or older
than the RTL, and stops with a message when the netlist has no
``vz_integrity`` module. The netlist is never committed.

The netlist of the first run, at commit 4e7bd52, held 113,904 cells and
13,099 flip-flops (9,895 ``DFFHQx4`` and 3,204 ``DFFASRHQNx1``). Both
simulations use the platform's combinational cell models and the flip-flop
models of ``dv/gls/asap7_seq.v``, without delays.

The two checks of the target are listed below. Both last passed at commit
7ab2472, whose integrity unit RTL is that of the present tree.

.. list-table:: Integrity unit netlist checks (``make gls-integrity``)
   :header-rows: 1
   :widths: 24 40 36

   * - Check
     - What is run
     - Result
   * - Reset from X
     - Icarus Verilog 13 on the netlist alone, whose flip-flops have no
       initial value and start at X. Every input is held at zero, reset is
       asserted for 8 cycles and released, and the five outputs (537 bits)
       are checked for X or Z at each of the next 6 cycles.
     - passed, every output bit known and zero
   * - Top-level case
     - the top-level testbench with every other unit in RTL, built by
       Verilator, case errors:flip_once (seed 401). A data word flipped
       once in memory is seen only by the load checksum, which aborts the
       first attempt, and the retry is clean.
     - passed: completion with status OK after 2 attempts, cause
       LOAD_CHECKSUM from the load engine on limb 1, retry and error
       counters as the model expects, 884 memory beats matching, 7,131
       cycles

The reset check was also run once by hand without the reset pulse, to see
that it can fail. It then reported X on four of the five outputs in every
sampled cycle. That run is not part of the target.

The top-level testbench reads the unit's four timers in its transfer trace,
which the netlist does not have, so the target simulates a copy of the
testbench that prints zeros in their place. In the first run the netlist
synthesis took 6 minutes. With the netlist in place, the target took 59
minutes of wall time on a machine with a load average of about 27, nearly
all of it in the Verilator build (3.0 GiB peak), and the case took 3.5 s of
processor time. No other top-level case was run on the netlist.

Layout
======

The whole of ``vz_top`` is not laid out. Its cells, flip-flops and macros
after synthesis, without the 128 scratchpad banks, are those of the Design
row of the table in section `Unit Synthesis and Timing`_, and OpenROAD needs
far more than the 24 GiB of the build machine to place and route a design of
that size. Layout is therefore run on the repeated datapath blocks and on
the units that route within a few hours, one at a time, through the stock
flow at 360 MHz with the constraint file above.

Each layout is one line of ``syn/pnr/blocks.tsv``, read by the one flow
configuration ``syn/pnr/config.mk``. ``make pnr BLOCK=b`` runs synthesis,
floorplan, placement, clock tree synthesis and detailed routing, extracts
the parasitics with OpenRCX, times both corners with propagated clocks
(``syn/report.tcl``) and writes one table row (``syn/pnr_row.py``). The
RAM wrappers of a unit map onto the platform's fake macros through
``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, with a halo of 2 um and
``GDS_ALLOW_EMPTY`` for their empty layouts. The lines of the table are
listed below.

.. list-table:: Layout runs (``syn/pnr/blocks.tsv``)
   :header-rows: 1
   :widths: 12 16 12 20 12 12 16

   * - Line
     - Top
     - Instances in ``vz_top``
     - Parameters
     - Utilization
     - Density
     - Port clock
   * - lane
     - ``vz_modmul``
     - 71
     - ``Stages`` = 7
     - 50%
     - 0.60
     - ideal
   * - bfly
     - ``vz_ntt_bfly``
     - 64
     - defaults
     - 50%
     - 0.60
     - ideal
   * - vlane
     - ``vz_vmu_lane``
     - 128
     - defaults
     - 50%
     - 0.60
     - ideal
   * - blane
     - ``vz_bcu_mac``
     - 64
     - defaults
     - 50%
     - 0.60
     - ideal
   * - autnet
     - ``vz_aut_net``
     - 39
     - ``Width`` = 1
     - 25%
     - 0.40
     - ideal
   * - integrity
     - ``vz_integrity``
     - 1
     - defaults
     - 55%
     - 0.65
     - own tree
   * - cmd
     - ``vz_cmd``
     - 1
     - defaults
     - 40%
     - 0.55
     - ideal

The automorphism network has no module per slice. Its two instances of
``vz_aut_net`` (32 word bits and 7 residue bits) are made of bit slices,
each a 128-lane network of 17 multiplexer levels with eight register stages,
and all slices share one select pipeline. The autnet line lays out
``vz_aut_net`` at a width of one bit, which is one slice with its own copy
of the select pipeline.

A line with the port clock set to the block's own tree (``tree`` in
``syn/pnr/blocks.tsv``) times its ports against the clock at one of its own
registers instead of an ideal clock (``-reference_pin`` in
``syn/constraint.sdc``). The registers on the far side of those ports hang on
the same clock tree of ``vz_top``, so an ideal port clock adds the block's
whole insertion delay to the hold requirement of every input path. This
matters only for a unit with a deep tree and many registered inputs, which
is the integrity unit.

Layout Results
--------------

The figures below were measured by the make target named in each row,
after detailed routing, with parasitics extracted by OpenRCX and read back
as SPEF for both corners and with propagated clocks. Cells leave out tap,
filler and decap cells, area is that of those cells, and DRC is the
detailed router's violation count. Run time and peak memory cover the whole
flow from synthesis, on three threads beside other builds on a machine with
a load average of about 24.

.. list-table:: Layouts at 360 MHz on ASAP7
   :header-rows: 1

   * - Block (make target)
     - Instances
     - Cells
     - Flip-flops
     - Area (um²)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - DRC
     - Run time
     - Peak memory
   * - lane (``make pnr-lane``)
     - 71
     - 26,260
     - 1,080
     - not recorded
     - +58
     - +53
     - +1,230
     - +16
     - 0
     - 75 min on four threads
     - not recorded
   * - bfly (``make pnr BLOCK=bfly``)
     - 64
     - 32,225
     - 1,519
     - 3,944
     - +54
     - +43
     - +1,222
     - +10
     - 0
     - 84 min in the flow's logs, on two and three threads
     - 7.9 GiB
   * - autnet (``make pnr BLOCK=autnet``)
     - 39
     - 9,174
     - 1,088
     - 1,174
     - +1,662
     - +69
     - +1,946
     - +22
     - 0
     - 61 min on three threads, second attempt at 25% utilization
     - 3.8 GiB
   * - vlane (``make pnr BLOCK=vlane``)
     - 128
     - 31,508
     - 1,344
     - 3,822
     - +124
     - +59
     - +1,252
     - +16
     - 0
     - 74 min on three threads
     - 8.1 GiB
   * - blane (``make pnr BLOCK=blane``)
     - 64
     - 35,196
     - 1,378
     - 4,287
     - +60
     - +54
     - +1,208
     - +12
     - 0
     - 34 min on three threads
     - 8.8 GiB
   * - integrity (``make pnr BLOCK=integrity``)
     - 1
     - stopped in detailed routing
     - 
     - 
     - 
     - 
     - 
     - 
     - 
     - 43 min to a failed clock tree synthesis, then 104 min to detailed
       routing in the second attempt, ended by the kernel at 20% of its
       first pass; 78 min to global routing in the third, 69 min on the
       RTL of commit 2a4d015
     - 22.4 GiB in the second attempt, 2.8 and 3.2 GiB to global routing
   * - cmd (``make pnr BLOCK=cmd``)
     - 1
     - not run
     - 
     - 
     - 
     - 
     - 
     - 
     - 
     - 
     - 

The butterfly was routed in two runs. The first was stopped in detailed
routing, and the second resumed from its global routing and finished with
no violation. Detailed routing reached 7.9 GiB, above the 5 GiB planned for
one layout. Hold repair at clock tree synthesis inserted 1,381 buffers in
the butterfly, which left no setup violation. The figures after clock tree
synthesis, where the flow estimates wire parasitics from placement, are
listed below with those of the unfinished run.

.. list-table:: Layouts after clock tree synthesis (``syn/report.tcl`` at stage 4_cts)
   :header-rows: 1

   * - Block (make target)
     - Cells
     - Flip-flops
     - Area (um²)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
   * - bfly (``make pnr BLOCK=bfly``)
     - 32,225
     - 1,519
     - 3,944
     - +117
     - +38
     - +1,244
     - +0.1
   * - autnet (``make pnr BLOCK=autnet``)
     - 8,789
     - 1,088
     - 1,143
     - +1,655
     - +66
     - +1,933
     - +2
   * - integrity (``make pnr BLOCK=integrity``)
     - 110,602
     - 13,099
     - 14,424
     - +522
     - +30
     - +1,373
     - +0.6

The automorphism slice is small but hard to route. Its levels move words
between lanes far apart (rotations by up to 64 lanes, the sign and the
powers of 5 across the whole row), so most of its wires cross a large part
of the block. Its first attempt, at 50% utilization and a density of 0.60,
ended the initial pass of detailed routing with 2,212 violations after 25
minutes and was stopped in the first repair pass after 47 minutes in all.
The second attempt, at 25% and 0.40, gave the figures above.

The vector lane, the conversion lane and the automorphism slice route with
no violation and meet setup and hold at both corners.

The integrity unit's first attempt failed at clock tree synthesis, where
hold repair reached the resizer's buffer limit (RSZ-0060) after 43 minutes.
A timing query on a copy of that run made with ``SKIP_CTS_REPAIR_TIMING=1``
showed the cause. The tree's insertion delay is 330 ps at the fast corner
and 480 ps at the slow one, and against an ideal port clock 11,100 endpoints
fail hold, most of them input paths of a buffer or two. The second attempt
times the ports against the unit's own tree (port clock ``tree``). Hold
repair at clock tree synthesis then found 143 endpoints and inserted 141
buffers, global routing left no hold violation, and the figures after
clock tree synthesis are listed above. Detailed routing used 10 GiB after
3.4 minutes and 20 GiB after 8 minutes, at 20% of its first pass with no
violation, and was ended by the kernel's out-of-memory killer at 22.4 GiB.
Both attempts were made on the RTL of commit f34b957, and the figures
after clock tree synthesis above are those of the second.

The third attempt moved the unit to 55% utilization and a density of 0.65,
which shrinks the die by about a quarter. Run on the RTL of commit 25e5042
with a single router thread, detailed routing started at 3.2 GiB and
reached 9.2 GiB at 10% of its first pass, still without a violation, so
the router's memory grows with the part of the die it has routed and not
with its threads, and the run was stopped. The RTL of commit 52e0257 was
then taken through global routing with the same settings and timed with
the global router's parasitic estimates (``syn/report.tcl`` at stage
5_1_grt): 111,097 cells, 13,091 flip-flops and 14,424 um², WC setup
+464 ps and hold +33 ps, BC setup +1,346 ps and hold +2.6 ps. The RTL of
commit 2a4d015, whose record queue takes every record of a cycle into four
FIFOs, was taken through global routing in the same way: 115,845 cells,
12,666 flip-flops and 14,898 um², WC setup +510 ps and hold +41 ps, BC
setup +1,332 ps and hold +4.0 ps, in 69 minutes at 3.2 GiB. It differs
from the present RTL only in the adder of the dropped-record count.
Detailed routing of these runs was not started, and the unit has no routed
figure after three attempts.

The command processor was not laid out, because a run of its 495,496
cells after synthesis takes far longer than a few hours on the build
machine.

Butterfly Netlist Simulation
----------------------------

``make gls BLOCK=bfly`` (or ``make gls-bfly``) runs the NTT unit testbench
(``make test-ntt``) with its own reference vectors and checks, with all 64 butterflies of the unit
replaced by the butterfly netlist and the rest of the unit in RTL. The
netlist is simulated without delays, with the platform's combinational
cell models and flip-flop models of ``dv/gls/asap7_seq.v``, and is
compiled once into a library that the 64 instances share. The fault case
of the testbench forces a net inside one butterfly that the netlist does
not have, so it is left out, and the final count of injected faults is
lowered from five to four.

The runs are listed below. Before detailed routing had finished, the
netlist after global routing was written from ``5_1_grt.odb`` with
OpenROAD's ``write_verilog`` and simulated (``make gls-bfly
GLS_NET=.../5_1_grt.v``). The routed netlist ``5_route.v`` was simulated
once it existed, with ``make gls-bfly`` and its default netlist. After
the testbench came to count its error events per test and the target was
shared with the vector lane, it was run again on the netlist after
synthesis, from the synthesis step of the bfly line alone.

.. list-table:: NTT unit testbench on butterfly netlists (``make gls-bfly``)
   :header-rows: 1
   :widths: 34 18 48

   * - Netlist
     - Checks
     - Result
   * - After synthesis (``1_2_yosys.v``), first run, with the count
       of injected faults still at five
     - 33 of 34 passed
     - every case result matched its reference vectors, and the 2^16 case
       ran at 62.43 butterflies per cycle; the failed check is the final
       count, which saw the four error events of the remaining fault
       cases against the five it still expected
   * - After global routing (``5_1_grt.v``)
     - 34 of 34 passed
     - every case result matched its reference vectors, the 2^16 case ran
       at 62.43 butterflies per cycle as in RTL, and the four injected
       faults raised exactly four error events; 20 minutes in all, 7 of
       them simulating
   * - After detailed routing (``5_route.v``)
     - 34 of 34 passed
     - every case result matched its reference vectors, the 2^16 case ran
       at 62.43 butterflies per cycle, and the four injected faults raised
       exactly four error events; 121 s of simulation
   * - After synthesis (``1_2_yosys.v``), present testbench and target
     - 34 of 34 passed
     - every case result matched its reference vectors, the 2^16 case ran
       at 62.43 butterflies per cycle, and the four injected faults raised
       exactly four error events; 165 s of simulation, 8.9 minutes in all

Vector Lane Netlist Simulation
------------------------------

``make gls BLOCK=vlane`` runs the vector unit testbench (``make test-vmu``)
in the same way, with all 128 lanes of the unit replaced by the vector lane
netlist and the rest of the unit in RTL. The lane netlist is compiled once
into a library that the 128 instances share. Two cases of the testbench
force nets inside one lane that the netlist does not have, fault_add (the
adder output of lane 37, then the retry) and fault_acc (the accumulator sum
of lane 90). Both are left out with their five checks, so 45 of the 50
checks run. The count of error events that the final check expects is
added up by the cases that run, so it falls from four to two (the poisoned
read and the modulus double error of the ded case). The residue checks of the lane
are therefore not exercised on a netlist.

The runs are listed below. The netlist after synthesis was simulated while
the layout was still running (``make gls BLOCK=vlane
GLS_NET=.../1_2_yosys.v``), and the routed netlist ``5_route.v`` once it
existed. As a control, a copy of it with one XNOR cell
of the lane changed to XOR was simulated the same way, and it must fail.
Simulation time is Verilator's wall time for the testbench run, beside other
builds on the shared machine, and the time of the whole target adds the
builds of the netlist library and the testbench on two cores. The RTL
testbench of ``make test-vmu``, built at ``-O0``, simulates in 20 s.

.. list-table:: Vector unit testbench on vector lane netlists (``make gls BLOCK=vlane``)
   :header-rows: 1
   :widths: 26 14 40 20

   * - Netlist
     - Checks
     - Result
     - Simulation time
   * - After synthesis (``1_2_yosys.v``)
     - 45 of 45 passed
     - every case result matched its reference vectors, the 2^16 cases ran
       at the rates of RTL (128.00 words per cycle for the constant
       multiply, 64.00 for the two-operand forms and products, one key
       burst per 3 cycles), and the ded case raised exactly its two error
       events
     - 137 s, 12.3 minutes in all
   * - After synthesis, one cell changed (control), in_place test alone
       (``UNIT_TEST=in_place``)
     - 1 of 3 passed
     - the add raised a RESIDUE error event in its first cycles, its
       result did not match the reference, and the final count saw one
       error event against none expected; the whole suite was not run,
       because every failing case waits 100,000 cycles for its limbs
     - 345 s
   * - After detailed routing (``5_route.v``)
     - 45 of 45 passed
     - every case result matched its reference vectors, the 2^16 cases ran
       at the same rates as after synthesis, and the ded case raised
       exactly its two error events
     - 106 s, 4.6 minutes in all

Multiplier Lane
---------------

One multiplier lane (``vz_modmul`` with ``Stages`` = 7 and the default
one-bit tag) is the block that the NTT butterflies and the vector lanes
instantiate, so its timing sets the clock of the whole datapath. Its
figures below come from the run before the layout target was generalized,
with the same flow settings.

Lane Synthesis and Floorplan
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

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

Lane Placement and Routing
^^^^^^^^^^^^^^^^^^^^^^^^^^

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

Not Run
=======

The following were not run, and no figure above depends on them.

* Layout of the whole of ``vz_top``, which does not fit the machine's
  memory.
* Layout of the command processor (``make pnr BLOCK=cmd``), for the reason
  given in section `Layout Results`_.
* Detailed routing of the integrity unit, for the reason given in section
  `Layout Results`_.
* Timing with wire parasitics or propagated clocks, and so hold timing
  with a clock tree, for any unit other than the integrity unit.
* Simulation with delays, the fault cases of the NTT and vector unit
  testbenches on a netlist, and equivalence checking of a netlist against
  the RTL.
* Top-level cases on the integrity unit's netlist other than
  errors:flip_once, and netlist simulation of any other unit or block.
* A completed equivalence proof of the load write client's beat choice
  against the serial one. With the age matrix built from free ranks, a
  counterexample to a one-bit change was found at once, but the proof of
  the unchanged choice had not finished, with PDR and with induction, at
  four skid entries per port.
* A scratchpad bank built from macros at full depth.
* Fill, GDS merge and KLayout DRC (``make finish``). The router's own DRC
  count is the only layout check.
