# =============================================================================
# fifo.sby : vz_fifo order and handshake proof, depths 1 to 3
# =============================================================================

[tasks]
depth1 prove
depth2 prove
depth3 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
depth1: read_slang -D FORMAL vz_pkg.sv vz_fifo.sv fv_fifo.sv --top fv_fifo -G Depth=1
depth2: read_slang -D FORMAL vz_pkg.sv vz_fifo.sv fv_fifo.sv --top fv_fifo -G Depth=2
depth3: read_slang -D FORMAL vz_pkg.sv vz_fifo.sv fv_fifo.sv --top fv_fifo -G Depth=3
cover: read_slang -D FORMAL vz_pkg.sv vz_fifo.sv fv_fifo.sv --top fv_fifo -G Depth=3
prep -top fv_fifo
memory_map

[files]
../../../rtl/pkg/vz_pkg.sv
../../../rtl/common/vz_fifo.sv
fv_fifo.sv
