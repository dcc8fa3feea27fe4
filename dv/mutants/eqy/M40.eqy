# =============================================================================
# M40.eqy : constant context, pass flag reset high
# =============================================================================

# The context clears its pass flag with the take that leaves ConstIdle and
# reads it only in ConstRun, so the flag's reset value never reaches a port.
# The pass flag and the block state are left unmatched, so the three
# partitions that read the state (drop_o, idle_o and the active term) hold
# both copies of each as internal state. Every partition is proved with PDR
# through SymbiYosys, which is unbounded, and the row's control gate in
# controls.tsv fails the same proof. The gold flops start
# unknown, and an unknown gold value constrains nothing, so the proof covers
# every trace from the first reset on, and the reset input stays free after
# it. The constant beat buffer's RAM is a black box in both designs, so its
# outputs are the same free inputs on both sides. The gate is
# build/eqy/M40/gate.sv, made by eqy.mk from the table row.

[gold]
read_slang --ignore-assertions rtl/pkg/vz_pkg.sv rtl/load/vz_load_pkg.sv rtl/common/vz_csum_reduce.sv rtl/load/vz_load_sum.sv dv/macros/fakeram7_128x64.sv dv/macros/fakeram7_2048x39.sv dv/macros/fakeram7_256x256.sv dv/macros/fakeram7_256x32.sv dv/macros/fakeram7_256x34.sv dv/macros/fakeram7_64x21.sv dv/macros/fakeram7_64x25.sv dv/macros/fakeram7_64x256.sv dv/macros/fakeram7_64x28.sv dv/macros/fakeregfile_128x64.sv dv/macros/fakeregfile_32x46.sv dv/macros/fakeregfile_64x64.sv rtl/common/vz_ram_1r1w_tiles.sv rtl/common/vz_ram_1r1w.sv rtl/load/vz_load_const.sv --blackboxed-module vz_ram_1r1w --top vz_load_const
setundef -anyseq
prep -flatten -top vz_load_const
opt_clean -purge

[gate]
read_slang --ignore-assertions rtl/pkg/vz_pkg.sv rtl/load/vz_load_pkg.sv rtl/common/vz_csum_reduce.sv rtl/load/vz_load_sum.sv dv/macros/fakeram7_128x64.sv dv/macros/fakeram7_2048x39.sv dv/macros/fakeram7_256x256.sv dv/macros/fakeram7_256x32.sv dv/macros/fakeram7_256x34.sv dv/macros/fakeram7_64x21.sv dv/macros/fakeram7_64x25.sv dv/macros/fakeram7_64x256.sv dv/macros/fakeram7_64x28.sv dv/macros/fakeregfile_128x64.sv dv/macros/fakeregfile_32x46.sv dv/macros/fakeregfile_64x64.sv rtl/common/vz_ram_1r1w_tiles.sv rtl/common/vz_ram_1r1w.sv build/eqy/M40/gate.sv --blackboxed-module vz_ram_1r1w --top vz_load_const
setundef -anyseq
prep -flatten -top vz_load_const
opt_clean -purge

[match *]
gold-nomatch passed_q
gate-nomatch passed_q
gold-nomatch state_q
gate-nomatch state_q

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
