# =============================================================================
# key_window.sby : key stream ring, port window and landing bounds
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 32

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
# the unit's own assertions stay out, because their inputs are free here
prove: read_slang -D FORMAL -D SYNTHESIS vz_pkg.sv vz_load_pkg.sv vz_csum_reduce.sv vz_load_sum.sv vz_load_key_win.sv vz_load_key.sv fv_key_window.sv --top fv_key_window
cover: read_slang -D FORMAL -D SYNTHESIS -D FV_COVER vz_pkg.sv vz_load_pkg.sv vz_csum_reduce.sv vz_load_sum.sv vz_load_key_win.sv vz_load_key.sv fv_key_window.sv --top fv_key_window
prep -flatten -top fv_key_window
memory_map
opt -fast

[files]
../../../rtl/pkg/vz_pkg.sv
../../../rtl/load/vz_load_pkg.sv
../../../rtl/common/vz_csum_reduce.sv
../../../rtl/load/vz_load_sum.sv
../../../rtl/load/vz_load_key_win.sv
../../../rtl/load/vz_load_key.sv
fv_key_window.sv
