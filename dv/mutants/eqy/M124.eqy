# =============================================================================
# M124.eqy : store engine, move window loop run one past NumJobs
# =============================================================================

# The extra pass j = NumJobs writes recent_q and turn_wait_q one past their
# vectors, so every tool drops the writes, and its reads of moved, recent_q
# and turn_ready past their vectors feed only those writes. The window is the
# store engine's own logic, so the eight submodules are black boxes, matched
# by instance name, whose outputs are the same free values on both sides.
# Every x the front end makes, such as an out-of-range read, becomes a free
# value in each cycle, on both sides. The gate is build/eqy/M124/gate.sv,
# made by eqy.mk from the table row.
# Every partition is proved with PDR through SymbiYosys, which is unbounded,
# and the row's control gate in controls.tsv fails the same proof.

[gold]
read_slang --ignore-assertions rtl/pkg/vz_pkg.sv rtl/store/vz_store_pkg.sv dv/macros/fakeram7_128x64.sv dv/macros/fakeram7_2048x39.sv dv/macros/fakeram7_256x256.sv dv/macros/fakeram7_256x32.sv dv/macros/fakeram7_256x34.sv dv/macros/fakeram7_64x21.sv dv/macros/fakeram7_64x25.sv dv/macros/fakeram7_64x256.sv dv/macros/fakeram7_64x28.sv dv/macros/fakeregfile_128x64.sv dv/macros/fakeregfile_32x46.sv dv/macros/fakeregfile_64x64.sv rtl/common/vz_ram_1r1w_tiles.sv rtl/common/vz_ram_1r1w.sv rtl/common/vz_fifo.sv rtl/common/vz_agu.sv rtl/common/vz_csum_reduce.sv rtl/common/vz_err_capture.sv rtl/store/vz_store_steps.sv rtl/store/vz_store_agen.sv rtl/store/vz_store_issue.sv rtl/store/vz_store_port.sv rtl/store/vz_store_rdsched.sv rtl/store/vz_store_csum_tree.sv rtl/store/vz_store_csum.sv rtl/store/vz_store_limbs.sv rtl/store/vz_store_err.sv rtl/store/vz_store.sv --blackboxed-module vz_store_steps --blackboxed-module vz_store_agen --blackboxed-module vz_store_issue --blackboxed-module vz_store_port --blackboxed-module vz_store_rdsched --blackboxed-module vz_store_csum --blackboxed-module vz_store_limbs --blackboxed-module vz_store_err --top vz_store
setundef -anyseq
prep -flatten -top vz_store
memory_map
opt_clean -purge

[gate]
read_slang --ignore-assertions rtl/pkg/vz_pkg.sv rtl/store/vz_store_pkg.sv dv/macros/fakeram7_128x64.sv dv/macros/fakeram7_2048x39.sv dv/macros/fakeram7_256x256.sv dv/macros/fakeram7_256x32.sv dv/macros/fakeram7_256x34.sv dv/macros/fakeram7_64x21.sv dv/macros/fakeram7_64x25.sv dv/macros/fakeram7_64x256.sv dv/macros/fakeram7_64x28.sv dv/macros/fakeregfile_128x64.sv dv/macros/fakeregfile_32x46.sv dv/macros/fakeregfile_64x64.sv rtl/common/vz_ram_1r1w_tiles.sv rtl/common/vz_ram_1r1w.sv rtl/common/vz_fifo.sv rtl/common/vz_agu.sv rtl/common/vz_csum_reduce.sv rtl/common/vz_err_capture.sv rtl/store/vz_store_steps.sv rtl/store/vz_store_agen.sv rtl/store/vz_store_issue.sv rtl/store/vz_store_port.sv rtl/store/vz_store_rdsched.sv rtl/store/vz_store_csum_tree.sv rtl/store/vz_store_csum.sv rtl/store/vz_store_limbs.sv rtl/store/vz_store_err.sv build/eqy/M124/gate.sv --blackboxed-module vz_store_steps --blackboxed-module vz_store_agen --blackboxed-module vz_store_issue --blackboxed-module vz_store_port --blackboxed-module vz_store_rdsched --blackboxed-module vz_store_csum --blackboxed-module vz_store_limbs --blackboxed-module vz_store_err --top vz_store
setundef -anyseq
prep -flatten -top vz_store
memory_map
opt_clean -purge

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
