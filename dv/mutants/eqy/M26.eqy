# =============================================================================
# M26.eqy : store burst issue, accumulator rotation turned backwards
# =============================================================================

# The store engine has two checksum accumulators (NumAcc 2, AccW 1), so the
# one-bit rotation register steps the same way up or down. Every register of
# the issue block keeps its name in the gate and is matched. The partitions
# are proved with PDR, which is unbounded. The sat strategy is not used here:
# with matched registers it also passed a gate whose rotation register never
# moves, and PDR reports that gate as different. With more accumulators the
# rotation order changes and this row needs a new proof. The gate is
# build/eqy/M26/gate.sv, made by eqy.mk from the table row.

[gold]
read_slang --ignore-assertions rtl/pkg/vz_pkg.sv rtl/store/vz_store_pkg.sv rtl/store/vz_store_issue.sv --top vz_store_issue
setundef -anyseq
prep -flatten -top vz_store_issue
opt_clean -purge

[gate]
read_slang --ignore-assertions rtl/pkg/vz_pkg.sv rtl/store/vz_store_pkg.sv build/eqy/M26/gate.sv --top vz_store_issue
setundef -anyseq
prep -flatten -top vz_store_issue
opt_clean -purge

[strategy pdr]
use sby
engine abc pdr
