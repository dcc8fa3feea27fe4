# =============================================================================
# store_fence.sby : store retry fence and step table proofs
# =============================================================================

[tasks]
fence prove
steps prove
cover

[options]
fence: mode prove
fence: depth 2
steps: mode prove
steps: depth 2
cover: mode cover
cover: depth 24

[engines]
fence: smtbmc bitwuzla
steps: smtbmc bitwuzla
cover: smtbmc yices

[script]
fence: read_slang -D FORMAL -D FV_FENCE vz_pkg.sv vz_store_pkg.sv vz_ram_1r1w.sv fv_ram_free.sv vz_store_steps.sv vz_store_issue.sv vz_store_limbs.sv fv_store_entry.sv fv_store_fence.sv --top fv_store_fence
steps: read_slang -D FORMAL -D FV_STEPS vz_pkg.sv vz_store_pkg.sv vz_ram_1r1w.sv fv_ram_free.sv vz_store_steps.sv vz_store_issue.sv vz_store_limbs.sv fv_store_entry.sv fv_store_fence.sv --top fv_store_fence
cover: read_slang -D FORMAL -D FV_COVER vz_pkg.sv vz_store_pkg.sv vz_ram_1r1w.sv fv_ram_free.sv vz_store_steps.sv vz_store_issue.sv vz_store_limbs.sv fv_store_entry.sv fv_store_fence.sv --top fv_store_fence
prep -flatten -top fv_store_fence
memory_map
opt -fast
opt_clean

[files]
../../../rtl/pkg/vz_pkg.sv
../../../rtl/store/vz_store_pkg.sv
../../../rtl/common/vz_ram_1r1w.sv
fv_ram_free.sv
../../../rtl/store/vz_store_steps.sv
../../../rtl/store/vz_store_issue.sv
../../../rtl/store/vz_store_limbs.sv
../store_limbs/fv_store_entry.sv
fv_store_fence.sv
