# =============================================================================
# M66.eqy : store read scheduler, landing loop run one past SpadGroups
# =============================================================================

# The extra pass g = SpadGroups writes land_tag_q, land_data_q and
# land_poison_q one past their arrays, so every tool drops the write and no
# output changes. The scheduler is wrapped with one 512-bit data port per
# landing group, so each group's data registers form one partition, and every
# other multi-bit net is proved as a whole. Bit by bit the 4,096 data bits
# made about 4,400 partitions, too many for the time limit of mutants-eqy,
# and as one partition the sat problem was too large. Every x the front end
# makes, such as an out-of-range read, becomes a free value in each cycle, on
# both sides. The gate is build/eqy/M66/gate.sv, made by eqy.mk from the
# table row.
# Every partition is proved with PDR through SymbiYosys, which is unbounded,
# and the row's control gate in controls.tsv fails the same proof.

[gold]
read_slang --ignore-assertions rtl/pkg/vz_pkg.sv rtl/store/vz_store_pkg.sv rtl/store/vz_store_rdsched.sv dv/mutants/eqy/vz_store_rdsched_groups.sv --top vz_store_rdsched_groups
setundef -anyseq
prep -flatten -top vz_store_rdsched_groups
opt_clean -purge

[gate]
read_slang --ignore-assertions rtl/pkg/vz_pkg.sv rtl/store/vz_store_pkg.sv build/eqy/M66/gate.sv dv/mutants/eqy/vz_store_rdsched_groups.sv --top vz_store_rdsched_groups
setundef -anyseq
prep -flatten -top vz_store_rdsched_groups
opt_clean -purge

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
