# =============================================================================
# store_port.sby : store write manager fence proof
# =============================================================================

[tasks]
fence prove
track
cover

[options]
fence: mode prove
track: mode bmc
track: depth 20
cover: mode cover
cover: depth 24

[engines]
fence: abc pdr
track: abc bmc3
cover: smtbmc bitwuzla

[script]
fence: read_slang -D FORMAL -D FV_FENCE vz_pkg.sv vz_store_pkg.sv vz_ram_1r1w.sv vz_store_port.sv fv_store_port.sv --top fv_store_port
track: read_slang -D FORMAL -D FV_TRACK vz_pkg.sv vz_store_pkg.sv vz_ram_1r1w.sv vz_store_port.sv fv_store_port.sv --top fv_store_port
cover: read_slang -D FORMAL vz_pkg.sv vz_store_pkg.sv vz_ram_1r1w.sv vz_store_port.sv fv_store_port.sv --top fv_store_port
prep -flatten -top fv_store_port
memory_map
opt -fast
bmuxmap
demuxmap
simplemap
opt_clean

[files]
../../../rtl/pkg/vz_pkg.sv
../../../rtl/store/vz_store_pkg.sv
../../../rtl/common/vz_ram_1r1w.sv
../../../rtl/store/vz_store_port.sv
fv_store_port.sv
