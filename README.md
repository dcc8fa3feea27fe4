# Vierzon-FHE

Vierzon-FHE is an RNS polynomial engine for lattice homomorphic encryption
(BFV- and CKKS-style ciphertexts), written in SystemVerilog. It executes jobs
from 16 descriptor rings in card memory: a job loads 32-bit RNS limbs
(N = 2^12 to 2^16, up to 60 moduli) into a private region of a 16 MiB SECDED
scratchpad, runs NTTs, modular vector arithmetic, automorphisms and basis
conversion on them, and stores the results with checksummed trailers. Every
modular multiply, add and subtract is checked with a residue code, and every
uncorrected error aborts, fences and retries the job that it hit, while the
other queues go on.

```
              APB4                                                  irq_o
               |                                                      ^
  +------------v------------------------------------------------------+-----+
  |  vz_cmd: registers, 16 rings, validation, allocator, job table,         |
  |          dispatcher, in-order retirement, modulus table                 |
  +--+---------+---------+---------+---------+---------+---------+----------+
     | steps   | steps   | steps   | steps   | steps   | steps   | outcome
  +--v-----+ +-v------+ +v-------+ +v-------+ +v-------+ +v-------+ +v-----------+
  |vz_load | |vz_store| |vz_ntt  | |vz_vmu  | |vz_aut  | |vz_bcu  | |vz_integrity|
  |4 x AR/R| |4xAW/W/B| |64      | |128     | |row     | |64      | |abort, fence|
  |key and | |trailers| |bflies, | |lanes,  | |permut- | |lanes,  | |retry, wdog,|
  |constant| |fence   | |sum     | |key MAC | |ation,  | |constant| |fault       |
  |contexts| |        | |check   | |        | |sum chk | |RAM     | |records     |
  +--+-----+ +-+------+ +-+---+--+ +-+---+--+ +-+---+--+ +-+---+--+ +------------+
     | wr      | rd       |rd |wr    |rd |wr    |rd |wr    |rd |wr
  +--v---------v----------v---v------v---v------v---v------v---v-------------+
  |  vz_spad: 128 banks x 1R1W 39-bit, skew, compute-first arbiters,         |
  |           transfer beats in free bank groups, clear sweep, scrub         |
  +--------------------------------------------------------------------------+
  4 x AXI4 512-bit managers to HBM: AR/R from vz_load, AW/W/B from vz_store.
  vz_load streams key rings into the scratchpad and constant blocks to
  vz_vmu and vz_bcu.
```

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, one folder per unit, file lists `rtl/vz.f` and `rtl/<unit>/*.f` |
| `dv/model/` | Python transaction-level reference model |
| `dv/tb/` | top-level testbench: HBM stand-in, host model, checkers |
| `dv/unit/` | unit testbenches (multiplier, scratchpad, NTT, vector, automorphism, conversion and others) |
| `dv/macros/` | simulation models of the ASAP7 fake RAM macros behind the RAM wrappers |
| `dv/tests/cases/` | test cases written by the project |
| `dv/murphi/` | Murphi models of the job lifecycle protocol |
| `dv/mutants/` | mutant table (deliberate test bugs) and its runner |
| `dv/formal/` | SymbiYosys proofs |
| `doc/` | Interface Datasheet (the specification), Job Lifecycle Protocol, Design Review Record, Physical Design Datasheet and the verification reports |
| `syn/` | elaboration checks, unit-by-unit synthesis, timing and layout flow |
| `sw/vz_regs.h` | register header |

## Use

The test command is `make ci`, which CI calls through `.ci/run` after
installing the Python packages that the model imports and `ccache`. It runs
these checks one after the other, lint, elab and test-gates side by side, each on the
cores that the run may use (`nproc`, which follows `taskset`, lowered by a
cgroup quota, and at most eight build jobs and six mutant rows at once), and
ends with one line `ci: N passed, N failed`:

| Check | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on `vz_top` |
| `elab` | Yosys elaboration of every unit: no latch, loop, undriven or multiply driven net |
| `test-gates` | the sign-off checks of synthesis, loop timing and layout on planted reports |
| `test-common` to `test-bcu`, `test-regs` | the unit testbenches, and the register header against the datasheet |
| `test-top` | the top-level cases of `dv/tests/cases/top.list` against the reference model |
| `mutants-ci` | the CI set of 30 rows of `dv/mutants/mutants.tsv`, each against the one test named in its row |

A unit testbench runs one of its tests alone with `UNIT_TEST=name` (for
example `make test-load UNIT_TEST=abort_skid`). The testbenches of the
common library, multiplier, NTT, command processor, load and store engines,
vector and automorphism units build their C++ at `-O0`, because their build
takes longer than their suite runs; the scratchpad, integrity and
conversion testbenches keep Verilator's `-Os`. Each mutant row builds on one
core at its unit's level and shares the compiler cache of the unit suites,
so it recompiles only the C++ that its change touches. A row counts as
killed only when its test fails; a build error or the wall-clock limit of
the runner counts as a failure of the check.

The top-level list in CI keeps at least one case of every feature, error
cause, reset case and corner case of the requirements. The random mixed
programs, the sweeps at 2^16, the throughput cases and most transfer-share
cases are in `dv/tests/cases/top_long.list` and run in `make test-top-long`
outside CI.

The time of `.ci/run` was measured on two cores with
`taskset -c 0,1 bash .ci/run` in a fresh clone of commit 2eeb87c, whose RTL
and tests are those of the present tree, with an empty HOME and an empty
compiler cache (the Python packages were already installed, so their
download is not included, and the run installed ccache), while synthesis
and timing runs used the other six cores. It passed in 53.0 minutes against
the budget of 60: lint, elaboration and `test-gates` side by side 3.4
minutes, the unit suites 13.2, `test-top` 22.3 (226 cases) and `mutants-ci`
14.1.

The following targets run outside CI. Their last results are in the
measured-results table below, each with the target that produced it.

| Target | What it runs | Why it is outside CI |
|---|---|---|
| `make test-top-long` | the longer top-level cases on the reduced scratchpad (`dv/tests/cases/top_long.list`) | run time |
| `make mutants` | every row of the mutant table against the test named in its row | run time |
| `make test-top-full` | top-level cases on the full 16 MiB scratchpad (`dv/tests/cases/top_full.list`) | needs a second testbench build |
| `make formal` | SymbiYosys proofs and their SVA simulations (Formal Verification) | proof time |
| `make mutants-eqy` | equivalence proofs of the mutant rows listed in `dv/mutants/equivalent.tsv` | proof time |
| `make mutants-eqy-controls` | the same proofs on a control copy with a real change per row, each of which must fail (`dv/mutants/eqy/controls.tsv`) | proof time |
| `make coverage` | unit suites, `test-top` and `test-top-long` with line, branch and cover-point coverage (Coverage Report) | two coverage builds of the top-level testbench |
| `make perf-ntt24` | 24 resident limbs at 2^16 on the full scratchpad | run time |
| `make perf-keyswitch` | read-port use of the key inner product at a fixed 200-cycle read latency and at latencies drawn up to 200 cycles, with a per-port table of how the cycles were spent | run time |
| `make test-keyswitch` | the 24-limb key switch at 2^16 as the six tile jobs of the Interface Datasheet's slot plan, and a key switch of two 12-limb digits in one job | run time |
| `make faultsim` | stuck-at fault simulation of one multiplier lane | run time |
| `make synth`, `make synth-unit UNIT=u` | synthesis and timing of every unit and block, or of one (Physical Design Datasheet, section Unit Synthesis and Timing); a unit with negative setup slack at either corner, or a missing figure, fails | hours, and memory |
| `make synth-lane` | synthesis and floorplan of the multiplier lane, for reading | minutes |
| `make sta-unit UNIT=u`, `make sta-top` | timing of one unit's netlist again without Yosys, and every path between the units of `vz_top` timed on the unit netlists, each unit but the scratchpad by its own timing model (Physical Design Datasheet, sections Grant Loop and Timing Between Units); both fail on negative setup slack or a missing figure | needs the unit netlists of `make synth` |
| `make pnr BLOCK=b`, `make pnr-lane` | layout of one line of `syn/pnr/blocks.tsv` (a datapath block or a unit) to routing, timed at both corners with propagated clocks; fails on negative setup or hold slack at either corner, a router violation, an unrouted net or a missing figure | hours each, one at a time |
| `make gls BLOCK=b`, `make gls-bfly` | the NTT unit testbench with every butterfly (bfly), or the vector unit testbench with every vector lane (vlane), replaced by the routed netlist of the block, or by the netlist named in `GLS_NET` | needs `make pnr BLOCK=b` first |
| `make gls-integrity` | a reset check from X in Icarus and one top-level case, errors:flip_once, with the integrity unit replaced by its netlist from the unit flow | a unit synthesis and a second top-level testbench build |
| `make model` | the Murphi models of the job lifecycle and of the store engine's step records and write fence (Debian package `rumur`) | run time |

## Features

* 16 descriptor rings and 16 completion rings in card memory, APB4 register
  file with the C header `sw/vz_regs.h`, level interrupt.
* Validation of every descriptor against 21 numbered rules, first-fit region
  allocation in 16 KiB pages with a starvation limit, 32-entry job table,
  in-order retirement per queue, DEPENDENCY status behind failed jobs.
* Load and store engines with four AXI4 ports each way, 64 trackers per port,
  address quads (linear, modulo, reverse carry) after the I/O processors of
  the PRECISION coprocessor, limb trailers with a position-weighted checksum,
  extent, window and region checks on every burst, write fence on abort.
  The load engine has contexts reserved for key streams into a key ring and
  for constant blocks, each started by its consuming step. A key stream
  keeps at most 24 bursts in flight on each read port, and 8 on a port that
  another stream uses. Constant bursts take any port.
* 128-bank SECDED scratchpad with a region-relative skew. Compute units are
  granted first, whole requests in rotating priority; load and store beats
  take the bank groups left free, longest-waiting beat first in every group.
  Once a beat has lost seven cycles the side yields for a share of eight
  beats, at most four cycles, holding back requests that fill the side or
  use that beat's group, so every presented beat is granted within eight
  cycles beside any compute form. A job's watchdog does not count cycles in
  which one of its transfer beats waits for the scratchpad within that bound,
  or in which its ready STORE waits for its turn while the store engine moves
  another job's data.
* NTT unit with 64 constant-geometry butterflies in two columns, forward and
  inverse negacyclic transforms from 2^12 to 2^16, twiddles from per-modulus
  SECDED seed tables, and the sum check.
* Vector unit with 128 lanes: add, subtract, Barrett and Shoup multiply,
  multiply-accumulate across limbs, and the key inner product with each digit
  row read once for both key halves.
* Automorphism unit: X to X^k for every odd k below 2N on limbs in the
  evaluation order, one row per cycle through a permutation network of fixed
  stages controlled from k and the row number, sum-preserved check.
* Basis conversion unit with 64 lanes: fast base extension, rescale with
  rounding and general linear combinations, accumulated at full width and
  reduced once, constants in a SECDED RAM.
* Residue code modulo 127 carried beside every word and checked on every
  add, subtract and multiply in the NTT, vector, automorphism and conversion
  datapaths; checked modular multiplier (Barrett and Shoup, seven stages).
* Integrity unit: first-error intake per unit and attempt, abort mask,
  retry sequencer, no-progress watchdog, drain timeout with quarantine,
  32-record fault queue and ECC and error counters.

The specification is the Interface Datasheet. The Job Lifecycle Protocol,
the Design Review Record and the Physical Design Datasheet give the job
lifecycle protocol, the review findings and the synthesis and layout
results.

## Measured results

Each figure below names the make target that measured it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| NTT butterflies per cycle, 2^16 forward and inverse over 24 resident limbs, every check on | at least 90% of 64 | 64.00 per cycle (100%), 393,245 cycles | `make perf-ntt24` |
| The same beside another job's LOAD and STORE | at least 90% of 64 | 64.00 per cycle (100%), 393,245 cycles; load 178.7 and store 179.8 bytes per cycle; longest transfer beat wait 2 cycles | `make perf-ntt24` |
| Transfer beats per yielded cycle beside thirteen automorphism steps with four other queues' LOAD and STORE jobs (aut:four_beside) | eight beats per yield | store reads 8.00 and load writes 7.97 per yielded cycle; 8.00 and 8.01 beats per yield, fewest 8 and 6; every job OK at the first attempt at the 1,484-cycle default budget | `make test-top` |
| 2^13 NTT job beside another job's LOAD and STORE, and beside a STORE, against the same job alone | at least 90% | 95.8% and 99.7% | `make test-top-long` |
| Read ports busy during the key inner product, 1, 2 and 3 digits, key window of 24 bursts per port and 8 on a port that another stream uses, 256 landing slots | at least 85% at a fixed 200-cycle read latency | 85.1%, 95.4% and 95.8% at a fixed 200-cycle latency (vmu:perf_d1 to vmu:perf_d3); 86.8%, 98.6% and 98.6% at latencies drawn up to 200 cycles with reordering across IDs (the `_rand` cases); at commit feabe0c | `make perf-keyswitch` |
| Descriptor fetch and another job's LOAD during a key stream at a fixed 200-cycle read latency, AR to last beat | below 1,024 cycles | descriptor 246 cycles; LOAD bursts mean 423 to 454, worst 824 cycles (vmu:key_beside_latency); at commit feabe0c | vmu:key_beside_latency (`make test-top-full`) |
| Vector unit words per cycle, 2^16, no refused grants | 128 one-operand and constant forms, 64 two-operand forms | 128.00 (VMU_MULC), 64.00 (VMU_ADD, SUB, MUL), 64.00 products (VMU_MAC); VMU_MAC_KEY one key burst per 3 cycles | `make test-vmu` |
| Automorphism rows written per cycle, 3 limbs at 2^16, pipeline fill included | one row per cycle | 0.991 (1,536 rows in 1,550 cycles) | `make test-aut` |
| Basis conversion products per cycle, first read to last limb | 64 | 63.83 (LINCOMB, 12 sources to 6 results at 2^13), 63.33 (EXT, 1 to 36 targets at 2^12) | `make test-bcu` |
| Residue-check coverage of multiplier faults that change the output (fault injection on 14 internal signals) | | 1092 of 1092 | `make test-modmul` |
| Stuck-at faults on one synthesized multiplier lane that change the output and are flagged by the residue check | at least 99% | 122,865 of 123,539 (99.45%) | `make faultsim` |
| Worst setup slack of every unit and block of `vz_top` before placement, 360 MHz, ASAP7, with the scratchpad grant loop budgeted (Physical Design Datasheet, section Grant Loop) | no negative setup slack at WC and BC | WC +87 ps (scratchpad, from the vector unit's write request through its arbitration to the load engine's write grant); load engine +193, NTT +308, conversion unit +200, vector unit +101, automorphism unit +348, store engine +313, command processor +233, integrity unit +1,097 ps; every block +428 ps or more; BC +387 ps (load engine and conversion unit); one run of every unit and block on the RTL of commit 7ab2472, that of the present tree, every unit kept as a module of its own; `make sta-unit` again on the command processor and integrity unit netlists | `make synth-unit`, `make sta-unit` |
| Every path between units of `vz_top` timed whole on the unit netlists, each unit but the scratchpad by its own timing model, the scratchpad grant loop included | no negative setup slack at WC and BC | WC +382 ps worst (command processor through the store engine's step ready back into the command processor), BC +549 ps (between the APB ports through the command processor); grant loop paths WC +583 ps worst (conversion unit's write request to the load engine's write grant), BC +1,532 ps; on the netlists of the row above | `make sta-top` |
| Standard cells, flip-flops and macros of `vz_top` after synthesis, scratchpad banks left out | | 14,461,090 cells, 920,677 flip-flops, 564 macros of 2,199,360 bits (the run of the row above) | `make synth-unit` (every block and unit) |
| Multiplier lane after routing at 360 MHz, ASAP7 | no negative setup or hold slack at WC and BC | WC setup +58 ps, hold +53 ps; BC setup +1,230 ps, hold +16 ps; 0 DRC | `make pnr-lane` |
| NTT butterfly, vector lane, conversion lane, one automorphism network slice, integrity unit and command processor after routing at 360 MHz, ASAP7 | no negative setup or hold slack at WC and BC, 0 DRC | butterfly WC setup +54 ps, hold +43 ps, BC setup +1,222 ps, hold +10 ps; vector lane +124, +59, +1,252, +16 ps; conversion lane +60, +54, +1,208, +12 ps; automorphism slice (second attempt, 25% utilization) +1,662, +69, +1,946, +22 ps; each with 0 DRC; integrity unit (55% utilization, ports timed against its own clock tree, commit 2a4d015) +510, +41, +1,332, +4.0 ps after global routing, not routed in detail (see known issues); command processor not laid out (495,496 cells) | `make pnr BLOCK=b` (bfly, vlane, blane, autnet, integrity) |
| NTT unit testbench with every butterfly replaced by the butterfly netlist | every check passes | routed netlist: 34 of 34 checks passed, the fault case (a force on an internal net) left out; with the present testbench, 34 of 34 on the netlist after synthesis | `make gls-bfly` |
| Vector unit testbench with every vector lane replaced by the vector lane netlist | every check passes | routed netlist: 45 of 45 checks passed, the two fault cases (forces on internal nets) left out | `make gls BLOCK=vlane` |
| Key switch of a 24-limb ciphertext at 2^16 against the reference model | every case passes | 2 of 2 passed: the six tile jobs of the slot plan in 1,643,562 cycles (about 225,000 per ciphertext tile and 337,000 per special tile), two 12-limb digits in one job in 485,006 cycles; 23 minutes on two cores beside other builds | `make test-keyswitch` |
| Integrity unit netlist from the unit flow: outputs after reset from X, and a top-level case with an uncorrected error and a retry | every output known, the case passes | every one of the 537 output bits known in the 6 cycles after reset (Icarus); errors:flip_once passed with 2 attempts, as the model expects; both at commit 7ab2472 | `make gls-integrity` |
| Top-level cases against the reference model, with the AXI port checkers in every case | | `make test-top` (CI): 226 cases, 226 passed, no known failures, at commit 2eeb87c; `make test-top-long`: 109 cases, 109 passed at commit b345055, among them perf:ntt_load_store and perf:ntt_store at 95.8% and 99.7% of the NTT alone; all 318 cases of the two lists as they were then passed in `make coverage` at commit dfe9a86. `make test-top-full`: 5 cases, 5 passed at commit feabe0c | `make test-top`, `make test-top-long`, `make coverage`, `make test-top-full` |
| Lines and branches of `rtl/` hit by the unit and top-level tests, and test-plan cover points hit by their tests | at least 90% of lines and of branches, every cover point | complete run on commit dfe9a86, 329 of 329 runs passed (11 unit suites, 318 top-level cases): lines 6,644 of 6,645 (100.0%), branches 2,010 of 2,014 (99.8%), every unit at 97.3% of branches or more, 114 of 115 cover points hit and c_store_fence_held a listed known miss, closing line `coverage: 122 passed, 0 failed`, 6,350 s on six cores shared with other runs; the RTL and tests changed since have not been measured (Coverage Report, section Changes after the complete run) | `make coverage` |
| Mutants (deliberate test bugs) killed by their tests | every row killed, proved equivalent or listed | 164 rows, none waived. CI set of 30 rows (`make mutants-ci`) at commit 2eeb87c: 28 killed by the one test named in each row, M04 and M92 survive and are proved equivalent by eqy. Whole table at its 113 rows of commit e9e310c: 96 killed, 8 proved equivalent, 9 listed survivors, of which M91, M94 and M100 are now killed by `test-spad`, `test-store` and `test-spad:clear_first` and M92 is proved equivalent. M117 to M167, each run against its own test: all killed except M124, now proved equivalent, and M136, M137 and M141, listed survivors (`dv/mutants/known_survivors.tsv`). The rows whose lines moved into the result buffers' shared queue and read ahead, the registered write valid and the load engine's limb write count (M10, M11, M22, M23, M44, M50 to M52, M55, M83, M84, M138 to M141, M150 to M153 and M155), each run again against its test at commit 91baaa6 or before it: all killed except M141. `make mutants-eqy` at commit 426bebc: 9 of 12 rows proved (M04, M07, M08, M26, M40, M59, M71, M92 and M124), M66, M136 and M137 undecided at 600 s and listed survivors; `make mutants-eqy-controls`: the control of every proved row different. M30 on the dropped count's register, killed by its test again at commit 7ab2472 after the record queue was rewritten, and M44 on its line in `vz_step_track`, killed by its test after it moved. Not run: the whole table at 164 rows | `make mutants`, `make mutants-eqy`, `make mutants-eqy-controls` |
| Proofs of FIFO, arbiter, address quad, store port fence and tracking, store retry fence and step records, integrity outcome and key stream window properties | every proof task within `FORMAL_LIMIT` (1,800 s) on two cores | `formal: 34 passed, 0 failed` (25 proof tasks, 9 simulations) at commit 9966ab2 with `taskset -c 6,7` beside other builds, in 36 minutes, longest task 670 s (key_window:cover); the integrity tasks (outcome, strict, cover and their two simulations) again at commit 7ab2472, 5 passed, 0 failed | `make formal` |
| Key stream bounds: no burst past the releases plus the ring, at most 24 bursts per read port, landed count never past the issued count, landing slots never overrun | proved | proved by k-induction with 256 landing slots and the shared-port window's flag left free (key_window:prove, 461 s at commit 9966ab2), and a copy with the window check at 25 fails (Formal Verification, section Findings); the three cover points reached within 28 cycles (key_window:cover) | `make formal` |

The `make perf-ntt24` figures were measured at commit 67eae7b, with the
vector, automorphism and basis conversion units connected as compute clients,
by running both cases of the target (perf:ntt24 and perf:ntt24_load_store on
the full 16 MiB scratchpad). The 2^13 ratios come from perf:ntt_load_store
and perf:ntt_store in the run of `make test-top-long` counted above, at commit b345055.
The vector, automorphism and conversion figures come from their unit
testbenches with no refused grants.

## Known issues

Each line below is a missing feature, a missed target or a known weakness,
with its reason.

* The key inner product with one digit meets its read-port target with
  little margin, 85.1% of the cycles against 85% at a fixed 200-cycle read
  latency (`make perf-keyswitch`, vmu:perf_d1). With one digit the vector
  unit's two result rows and sixteen landing beats per four cycles fill the
  scratchpad write side, and R waits on a full skid buffer in 11.1% of the
  port cycles. Writing result rows in halves into banks that the load
  leaves free is not built.
* The landing slots were the limit of the key inner product. The stream
  counters of `make perf-keyswitch` show that memory, which returns the due
  bursts of a port in random order, lets the issued count run 128 or more
  bursts ahead of the in-order landed count in 91% to 99% of the stream's
  cycles, so 128 slots stopped the whole stream and every port then refilled
  together. With 256 slots (the width of the tracker's burst field) they are
  still all taken in 14% to 36% of the cycles, but a port then rarely runs
  dry.
* Of the mutant rows added for the load engine's key, constant and burst
  logic, M105 to M116 were run against `test-load` on the design with 128
  landing slots. All are killed except M107 (reset value of the constant
  context's output valid) and M112 (an extra pass over the skid buffer
  count), which are listed in `dv/mutants/known_survivors.tsv` without an
  eqy proof. M107 changes only the first cycle after reset, in which the
  context is idle and its flush masks the beat, so no test can see it. M112
  reads an index past the buffer that the design never forms, which
  Verilator returns as zero, so no test or index assertion can see it either,
  but its eqy proof, which leaves such a read free, finds the skid count
  different.
* A constant block has at most four bursts in flight, one per port, because
  each port keeps room for one burst of constant beats. At a 200-cycle read
  latency a block of 16 bursts therefore takes about four round trips
  instead of one.
* A transfer beat stops exempting its job's watchdog once the beat presented
  in its group has waited past the scratchpad's bound of eight unblocked
  cycles, so a scratchpad that never grants lets the watchdog expire. This is
  checked only by the load and store unit testbenches (refused_bound), which
  hold their grants low. No top-level case does, because the scratchpad
  asserts its own bound. A beat queued second in a group of the load
  engine's write client is not reported as waiting, as the Interface
  Datasheet's table of waiting beats states, so a job whose only waiting
  beat sits there counts that cycle.
* M66, M136 and M137 of the store read scheduler (extra loop passes one
  group or port past a vector) were proved equivalent by eqy before the
  scheduler took the group wait counts of the bounded watchdog exemption.
  Run again on the present scheduler, each proof was undecided at the limit
  of 600 s beside other runs (M136 proved 34 of its 140 partitions), so the
  three are listed in `dv/mutants/known_survivors.tsv` and `make
  mutants-eqy` fails until a run decides them.
* M141 of the automorphism result buffer (an extra RAM group past the
  entry) looks equivalent on reading, but its eqy proof left the partition
  of the slot registers undecided at the limit of 600 s, so it stays listed
  in `dv/mutants/known_survivors.tsv`.
* Mutant M88 of the load engine's write client survives `test-load` and
  is listed in `dv/mutants/known_survivors.tsv`. It reverses the order in
  which the ports after the first are visited, which the Interface
  Datasheet leaves to the design.
* Mutants M79 and M81 of the store engine survive `test-store` and are
  listed in `dv/mutants/known_survivors.tsv`. M79 reads a record past the
  busy decode, which Verilator returns as zero, and its eqy proof, which
  leaves such a read free, finds the busy output different. M81 is seen
  only if the end of a limb comes after the trailer's take, which depends on
  stages outside its module, and its proof of that module alone fails.
* The top-level cases of transfer beat waits beside partial-request compute
  forms (xfer:group_hold_bcu, xfer:group_hold_vmu and xfer:group_hold_aut)
  never saw a wait above seven cycles, on the design before the hold rule
  as well. Every burst covers all eight bank groups and the skew moves the
  compute requests between halves every cycle or two, so a top-level case
  could not keep beats falling into one group. The single-group hold is
  checked by the scratchpad, load and store unit testbenches and by the
  arbiter proof.
* `make gls BLOCK=bfly` and `BLOCK=vlane` copy their unit testbenches
  without the fault cases, which force nets inside one instance, so the
  residue checks of the butterfly and the vector lane are not exercised on
  a netlist. Since the NTT testbench came to count its error events per
  test, the butterfly case has been run on the netlist after synthesis
  only, not on the routed one.
* The store retry fence proof (`make formal`, store_fence:fence) checks the
  issue stage and limb tracking with address generation and the ports left
  free, and has no simulation run of its harness. That a port presents an
  AW only after the burst's push is read from the port's design, not proved.
* The cover point of the store fence at the issue stage
  (`c_store_fence_held`) is a listed known miss of `make coverage`, because
  the step records hold a fenced job's steps before they reach it.
* The scratchpad grant loop meets its budgets in every unit run, and
  every path between units has positive slack in `make sta-top`, but only
  before placement, with no wires and at setup only. The scratchpad's
  arbitration takes 1,157 ps of its 1,244 ps (+87 ps at the slow corner).
* `make synth` times the units before placement only, with ideal clocks,
  no wire load and drivers resized but not buffered, and the scratchpad
  banks are black boxes timed as one register-file macro. The seed table's
  read address and write data each reach 120 macros and need buffer trees
  in layout. The whole of `vz_top` does not route on the 24 GiB build
  machine, so layout is run per block and unit (`make pnr BLOCK=b`). The
  multiplier lane, the NTT butterfly, the vector lane, the conversion lane
  and one automorphism network slice are routed with no DRC violation and
  meet setup and hold at both corners. The command processor (495,496
  cells after synthesis, Physical Design Datasheet, section Unit Synthesis
  and Timing) has not been laid out, because a run of that size takes far
  longer than a few hours on the build machine.
* The integrity unit has no routed layout after three attempts, a miss of
  the layout target. The first failed at clock tree synthesis. The second
  (commit f34b957) was ended by the kernel at 22.4 GiB at 20% of the
  detailed router's first pass. The third, at 55% utilization, was run on
  one router thread (commit 25e5042) and stopped at 9.2 GiB at 10% of that
  pass, because the router's memory grows with its progress and not with
  its threads. The RTL of commit 2a4d015, whose record queue takes every
  record of a cycle and differs from the present RTL only in the adder of
  the dropped-record count, was taken to global routing at 55% utilization,
  where it meets setup and hold at both corners with the global router's
  parasitic estimates (WC +510 and +41 ps, BC +1,332 and +4.0 ps), and
  detailed routing was not started.
* `make pnr` counts a net as routed when it has any wire (`syn/report.tcl`),
  as the flow's own `design_is_routed` check does, so an open inside a net
  is not caught by its check of routed against signal nets.
* The Interface Datasheet gives no bound on how long RREADY of a port
  stays low beside a compute form. The load engine's write client picks the
  longest-waiting beat of each bank group by wait counts that saturate at
  63 and breaks ties by a pointer that steps every cycle, so on reading,
  one port can win every tie while another port's full skid buffer waits.
  No test or proof shows a bound or an unbounded wait.
* The modulus table (60 entries of 97 bits, one-cycle lookups for every
  unit) is held in flip-flops and costs about 80,000 Yosys generic gates,
  more area than a build from register-file macros, which would change the
  lookup timing of the load and store engines. The store engine's write
  lanes and trackers are also in flip-flops, for the reasons given in the
  Physical Design Datasheet, section Memories.
* The automorphism unit's checks miss a misrouted word whose residue equals
  that of the correct word (about 1 in 127 per word), and neither check sees
  a wrong row address.
* Writes of a job that retired FAULT with cause DRAIN_TIMEOUT may land after
  a later job writes or reads the same window, a WAIT_PREV job of its own
  queue included. The specification makes this a
  software rule (wait for STATUS.QUARANTINED to read zero) instead of an AW
  hold. The message model checks that under this rule no later write to the
  window is overtaken, and shows the overtaking when software does not wait.
  The store pipeline model covers two jobs, two step records and one port,
  and leaves out the scratchpad read side, the trailer parking slot,
  completion records and entry reuse (Job Lifecycle Protocol, section
  Store pipeline model).
* The testbench takes every single-beat write into a completion ring for a
  completion record, so a STORE whose trailer lands in a completion ring
  cannot be checked, and the model rejects such a case. The case
  sharing:ring_overlap therefore stores over a completion ring with its
  trailer just past the ring.
* The DETAIL of an NTT scratchpad read error is compared without its beat,
  whose read order the datasheet leaves open, and forced residue errors are
  compared without the pass, row, term or chunk that the force happens to
  hit. MOD_DED is compared
  with its UNIT and STEP only where one unit alone reads the modulus, or the
  case's timing decides between two readers (the store engine in
  detail:store_mod_ded, a key stream in detail:key_mod_ded). MOD_DED of the
  NTT, vector and conversion units and of a constant block is not produced
  by any top-level case.
* `make mutants` was last run over the whole table when it had 113 rows
  (commit e9e310c). The 51 rows added since (M117 to M167) were each run
  against their own test when they were added, and the rows of changed lines
  again, but the table of 164 rows has not been run in full on the present
  design.
* No top-level case checks the order in which completion responses of
  several queues are taken, one per cycle with the lowest-numbered queue
  first (Interface Datasheet, section Steps and progress), because the host
  holds the B of one completion record at a time. The cases of the
  completion edge and of the writes at it (regs:meet_tail_edge,
  regs:meet_irq_clear and regs:meet_cr_head) each hold one record of one
  queue.
* The top-level cases do not check SEED_ADDR past 16,383, because the
  Register map forbids SEED_DATA writes at or above 15,360 and only such a
  write moves SEED_ADDR there; regs:seed_addr_wrap stops at 15,360. Of the
  write-one-to-clear bits only CPL is written in the cycle of its set,
  because the datasheet ties FAULT and QSTOP only to cycles seen through
  register reads (Interface Datasheet, section Interrupt) and QUEUE_FAILED
  to no cycle. regs:meet_seed_valid takes the cycle in which
  `seed_ded_t` is valid as the cycle of the VALID clear, since the
  datasheet gives no latency from that report to the clear.
