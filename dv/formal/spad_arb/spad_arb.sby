# =============================================================================
# spad_arb.sby : scratchpad side arbiter proof, two to four compute clients
# =============================================================================

[tasks]
clients2 prove
clients3 prove
clients4 prove
tight3 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 18

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
clients2: read_slang -D FORMAL vz_pkg.sv vz_spad_arb.sv vz_spad_side.sv fv_spad_arb.sv --top fv_spad_arb -G NumClients=2
clients3: read_slang -D FORMAL vz_pkg.sv vz_spad_arb.sv vz_spad_side.sv fv_spad_arb.sv --top fv_spad_arb -G NumClients=3
clients4: read_slang -D FORMAL vz_pkg.sv vz_spad_arb.sv vz_spad_side.sv fv_spad_arb.sv --top fv_spad_arb -G NumClients=4
tight3: read_slang -D FORMAL vz_pkg.sv vz_spad_arb.sv vz_spad_side.sv fv_spad_arb.sv --top fv_spad_arb -G NumClients=3 -G Bound=3
cover: read_slang -D FORMAL vz_pkg.sv vz_spad_arb.sv vz_spad_side.sv fv_spad_arb.sv --top fv_spad_arb -G NumClients=3
prep -top fv_spad_arb

[files]
../../../rtl/pkg/vz_pkg.sv
../../../rtl/spad/vz_spad_arb.sv
../../../rtl/spad/vz_spad_side.sv
fv_spad_arb.sv
