# =============================================================================
# agu.sby : vz_agu modes against the reference index model
# =============================================================================

[tasks]
index8 prove
index32 prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
index8: read_slang -D FORMAL vz_pkg.sv vz_agu.sv fv_agu.sv --top fv_agu -G IndexW=8 -G BaseW=16 -G Shift=4
index32: read_slang -D FORMAL vz_pkg.sv vz_agu.sv fv_agu.sv --top fv_agu -G IndexW=32 -G BaseW=48 -G Shift=10
cover: read_slang -D FORMAL vz_pkg.sv vz_agu.sv fv_agu.sv --top fv_agu -G IndexW=8 -G BaseW=16 -G Shift=4
prep -top fv_agu

[files]
../../../rtl/pkg/vz_pkg.sv
../../../rtl/common/vz_agu.sv
fv_agu.sv
