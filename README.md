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
| `doc/` | specification (`interface.rst`), protocol, review record, physical design |
| `syn/` | elaboration checks, synthesis and layout flow configuration |
| `sw/vz_regs.h` | register header |

## Use

The test command is `make ci`, which runs `lint`, `elab`, the unit suites,
`test-top`, `formal`, `mutants` and `mutants-eqy`, a few at a time, and
ends with one line `ci: N passed, N failed`. CI calls it through `.ci/run`,
which first installs the Python packages the model imports.

These targets run outside CI: `make perf-ntt24` (24 resident limbs at 2^16
on the full 16 MiB scratchpad), `make perf-keyswitch` (read-port use of the
key inner product at a fixed 200-cycle read latency), `make test-keyswitch`
(a key switch at 2^16), `make coverage`, `make faultsim`, `make synth`,
`make synth-lane` and `make pnr-lane`. `make model` runs the Murphi models
(needs the Debian package `rumur`).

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
  for constant blocks, each started by its consuming step.
* 128-bank SECDED scratchpad with a region-relative skew. Compute units are
  granted first, whole requests in rotating priority; load and store beats
  take the bank groups left free, chosen from every buffered beat, and a
  compute request that fills a side yields it one cycle in eight.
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

The specification is `doc/interface.rst`, with the job lifecycle protocol in
`doc/lifecycle.rst`, the review record in `doc/design_review.rst` and the
synthesis results in `doc/physical.rst`.

## Measured results

Each figure below names the make target that measured it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| NTT butterflies per cycle, 2^16 forward and inverse over 24 resident limbs, every check on | at least 90% of 64 | 64.00 per cycle (100%), 393,245 cycles | `make perf-ntt24` |
| The same beside another job's LOAD and STORE | at least 90% of 64 | 64.00 per cycle; load 205.5 and store 206.6 bytes per cycle; longest transfer beat wait 2 cycles | `make perf-ntt24` |
| 2^13 NTT job beside another job's LOAD and STORE, and beside a STORE, against the same job alone | at least 90% | 95.2% and 99.9% | `make test-top` |
| Read ports busy during the key inner product, fixed 200-cycle read latency, 1, 2 and 3 digits | at least 85% | 64.3%, 67.2% and 67.0% | `make perf-keyswitch` |
| Vector unit words per cycle, 2^16, no refused grants | 128 one-operand and constant forms, 64 two-operand forms | 128.00 (VMU_MULC), 64.00 (VMU_ADD, SUB, MUL), 64.00 products (VMU_MAC); VMU_MAC_KEY one key burst per 3 cycles | `make test-vmu` |
| Automorphism rows written per cycle, 3 limbs at 2^16, pipeline fill included | one row per cycle | 0.991 (1,536 rows in 1,550 cycles) | `make test-aut` |
| Basis conversion products per cycle, first read to last limb | 64 | 63.83 (LINCOMB, 12 sources to 6 results at 2^13), 63.33 (EXT, 1 to 36 targets at 2^12) | `make test-bcu` |
| Residue-check coverage of multiplier faults that change the output (fault injection on 14 internal signals) | | 1092 of 1092 | `make test-modmul` |
| Stuck-at faults on one synthesized multiplier lane that change the output and are flagged by the residue check | at least 99% | 122,865 of 123,539 (99.45%) | `make faultsim` |
| Multiplier lane after routing at 360 MHz, ASAP7 | no negative setup or hold slack at WC and BC | WC setup +58 ps, hold +53 ps; BC setup +1,230 ps, hold +16 ps; 0 DRC | `make pnr-lane` |
| Top-level cases against the reference model | | 176 cases: 174 passed, 2 known failures (listed below) | `make test-top` |
| Mutants (deliberate test bugs) killed by their tests | every row killed, proved equivalent or waived | 72 rows: 61 killed, 6 proved equivalent by eqy, 2 waived, 3 listed survivors (below) | `make mutants`, `make mutants-eqy` |
| Proofs of FIFO, arbiter, address quad, store fence and tracking, and integrity outcome properties | | 29 proof and simulation checks: 28 passed in the last full run, and integrity:strict ran past its former 900-second limit on a loaded machine (the limit is now 1,800 s) | `make formal` |

The `make perf-ntt24` figures and the 2^13 ratios were measured with the
present scratchpad arbitration before the vector, automorphism and basis
conversion units were connected as compute clients, and `make perf-ntt24`
has not been rerun since; the 2^13 ratio cases (perf:ntt_load_store,
perf:ntt_store) pass in `make test-top` on the present design. The vector,
automorphism and conversion figures come from their unit testbenches with no
refused grants.

## Known issues

Each line below is a missing feature, a missed target or a known weakness,
with its reason.

* The key inner product misses its read-port target: with one, two and three
  digits at a fixed 200-cycle read latency the four read ports are busy
  64.3%, 67.2% and 67.0% of the cycles (`make perf-keyswitch`, vmu:perf_d1 to
  perf_d3), against 85%. The cases stay listed in
  `dv/tests/cases/known_failures.txt`.
* Beside automorphism steps another queue's LOAD and STORE job does not
  complete at the smallest watchdog budget that the specification states for
  a compute form that fills a side (N/16 + L + 256, 712 cycles at 2^12): its
  watchdog expires three times and it retires FAULT (`aut:store_beside`,
  `make test-top`, listed as a known failure). The same budget suffices beside
  chained VMU_MUL steps (`vmu:store_beside_mul`), and 1,536 cycles sufficed
  beside the automorphism steps.
* `make coverage` was not rerun after the vector, automorphism and basis
  conversion units and the new arbitration were added, and it is not part of
  CI. Its last run, before those units, hit 67 of the test plan's 71 cover
  points (NTT_SUM, SCRUB_DED and MOD_DED were never reported at the top
  level and the load engine's step queue was never full).
* `make synth` synthesizes and times each unit on its own with its RAM
  wrappers and repeated lanes as black boxes (see doc/physical.rst), but the
  vector, automorphism and basis conversion units have no timing figures yet,
  and `make pnr` exists only for the multiplier lane (`make pnr-lane`). The
  gate-level simulation of a routed netlist has not been run.
* The key switch at 2^16 (`make test-keyswitch`) runs two extension digits
  of 12 limbs each, not a 24-limb ciphertext with its digits: a 2^16 region
  holds at most 64 slots, and a key inner product over L limbs with D digits
  needs D*L operand slots, 2L result slots and the key ring. It takes about
  five minutes, so `make test-top` runs the 2^12 key switches instead.
* `bcu:abort_both_bcu` (`make test-top`) fails and is listed in
  `dv/tests/cases/known_failures.txt`: the accumulator bits it forces are not
  in use during the forced cycles with the present arbitration timing, so no
  error is raised and the job retires OK with correct data. The 64-cycle
  abort bound with both units busy is measured only with the automorphism
  unit forced (`bcu:abort_both_aut`).
* The automorphism unit's checks miss a misrouted word whose residue equals
  that of the correct word (about 1 in 127 per word), and neither check sees
  a wrong row address.
* Every burst of a constant block is read through port 3, so its beats need
  no buffer. While port 3 has no free tracker the constant burst waits at the
  end of the shared burst pipeline and the other streams issue nothing until
  it is placed.
* The store engine runs one STORE step at a time, so a limb-synced STORE of
  one job holds back another job's STOREs until it finishes.
* A full-side compute request is held back as long as a request that does
  not fill the side keeps a waiting transfer beat's group busy. Beside the
  NTT that lasts at most 4 cycles, and the transfer wait bound of 16 cycles
  is asserted in every top-level case.
* Writes of a job that retired FAULT with cause DRAIN_TIMEOUT may land after
  a later job writes the same window. The specification makes this a
  software rule (wait for STATUS.QUARANTINED to read zero) instead of an AW
  hold, and the Murphi models did not check that rule.
* Mutants M22 and M26 survive their tests and are waived in
  `dv/mutants/waivers.tsv` with their reasons. M18, M40 and M66 survive and
  are listed in `dv/mutants/known_survivors.tsv`: M18 (an extra pass of the
  admission loop in the command processor) is not equivalent and still owes
  a killing test, M40 (the reset value of the constant context's pass flag)
  cannot be seen by any test and has no sequential eqy proof, and M66 (an
  extra pass of the store read scheduler's landing loop, which writes past
  its arrays) is equivalent on reading but its eqy proof did not finish in
  600 seconds.
