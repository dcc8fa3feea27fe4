# =============================================================================
# integrity.sby : integrity unit outcome and mask proof
# =============================================================================

[tasks]
outcome
strict
cover

[options]
outcome: mode bmc
outcome: depth 12
strict: mode bmc
strict: depth 12
cover: mode cover
cover: depth 24

[engines]
outcome: abc bmc3
strict: abc bmc3
cover: smtbmc yices

[script]
outcome: read_slang -D FORMAL vz_pkg.sv vz_fifo.sv vz_integrity_rr.sv vz_integrity_ctr.sv vz_integrity_log.sv vz_integrity.sv fv_integrity.sv --top fv_integrity
strict: read_slang -D FORMAL -D FV_UNITS_STRICT vz_pkg.sv vz_fifo.sv vz_integrity_rr.sv vz_integrity_ctr.sv vz_integrity_log.sv vz_integrity.sv fv_integrity.sv --top fv_integrity
cover: read_slang -D FORMAL vz_pkg.sv vz_fifo.sv vz_integrity_rr.sv vz_integrity_ctr.sv vz_integrity_log.sv vz_integrity.sv fv_integrity.sv --top fv_integrity
prep -flatten -top fv_integrity
memory_map
opt -fast
bmuxmap
demuxmap
simplemap
opt_clean

[files]
../../../rtl/pkg/vz_pkg.sv
../../../rtl/common/vz_fifo.sv
../../../rtl/integrity/vz_integrity_rr.sv
../../../rtl/integrity/vz_integrity_ctr.sv
../../../rtl/integrity/vz_integrity_log.sv
../../../rtl/integrity/vz_integrity.sv
fv_integrity.sv
