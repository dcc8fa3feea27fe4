# =============================================================================
# M136.eqy : store read scheduler, age loop run one past AxiPorts
# =============================================================================

# The extra pass p = AxiPorts writes older_q[g][AxiPorts], a port that does
# not exist, so every tool drops the write. Its reads of stay and older_q past
# their vectors feed only that write, so no offer changes its age order.
# The scheduler is wrapped with one 512-bit data port per landing group, as
# in M66, and the wrapper also brings out the refused and granted jobs. The
# cycle tags of the read pipeline form a memory, which is mapped to registers
# so that eqy can match it. Every x the front end makes, such as an
# out-of-range read, becomes a free value in each cycle, on both sides. The
# gate is build/eqy/M136/gate.sv, made by eqy.mk from the table row.
# Every partition is proved with PDR through SymbiYosys, which is unbounded,
# and the row's control gate in controls.tsv fails the same proof.

[gold]
read_slang --ignore-assertions rtl/pkg/vz_pkg.sv rtl/store/vz_store_pkg.sv rtl/store/vz_store_rdsched.sv dv/mutants/eqy/vz_store_rdsched_groups.sv --top vz_store_rdsched_groups
setundef -anyseq
prep -flatten -top vz_store_rdsched_groups
memory_map
opt_clean -purge

[gate]
read_slang --ignore-assertions rtl/pkg/vz_pkg.sv rtl/store/vz_store_pkg.sv build/eqy/M136/gate.sv dv/mutants/eqy/vz_store_rdsched_groups.sv --top vz_store_rdsched_groups
setundef -anyseq
prep -flatten -top vz_store_rdsched_groups
memory_map
opt_clean -purge

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
