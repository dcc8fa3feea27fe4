# =============================================================================
# store_limbs.sby : store limb tracker busy proof
# =============================================================================

[tasks]
busy prove
cover

[options]
busy: mode prove
busy: depth 8
cover: mode cover
cover: depth 12

[engines]
busy: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL vz_pkg.sv vz_store_pkg.sv vz_store_limbs.sv fv_store_entry.sv fv_store_limbs.sv --top fv_store_limbs
prep -flatten -top fv_store_limbs

[files]
../../../rtl/pkg/vz_pkg.sv
../../../rtl/store/vz_store_pkg.sv
../../../rtl/store/vz_store_limbs.sv
fv_store_entry.sv
fv_store_limbs.sv
