# =============================================================================
# M71.eqy : vector lane, multiplier tag input tied high
# =============================================================================

# The lane leaves the multiplier's tag output open, so the tag pipeline
# drives nothing and its input value cannot reach an output of the lane.
# The lane is flattened, so the dead tag flops are removed on both sides.
# The gate is build/eqy/M71/gate.sv, made by eqy.mk from the table row.
# Every partition is proved with PDR through SymbiYosys, which is unbounded,
# and the row's control gate in controls.tsv fails the same proof.

[gold]
read_slang --ignore-assertions rtl/pkg/vz_pkg.sv rtl/vmu/vz_vmu_pkg.sv rtl/common/vz_modmul_mul16.sv rtl/common/vz_modmul.sv rtl/vmu/vz_vmu_lane.sv --top vz_vmu_lane
setundef -anyseq
prep -flatten -top vz_vmu_lane
opt_clean -purge

[gate]
read_slang --ignore-assertions rtl/pkg/vz_pkg.sv rtl/vmu/vz_vmu_pkg.sv rtl/common/vz_modmul_mul16.sv rtl/common/vz_modmul.sv build/eqy/M71/gate.sv --top vz_vmu_lane
setundef -anyseq
prep -flatten -top vz_vmu_lane
opt_clean -purge

[strategy pdr]
use sby
engine abc pdr
