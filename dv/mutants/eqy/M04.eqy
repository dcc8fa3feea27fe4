# =============================================================================
# M04.eqy : SECDED encoder, check loop run one past CheckW
# =============================================================================

# gate: build/eqy/M04/gate.sv, made by eqy.mk from the table row; slang
# rejects the constant index 7 (index-oob), so the gate reads it as a warning

[gold]
read_slang --ignore-assertions rtl/pkg/vz_pkg.sv rtl/common/vz_secded_enc.sv --top vz_secded_enc
prep -top vz_secded_enc

[gate]
read_slang --ignore-assertions -Wno-error=index-oob rtl/pkg/vz_pkg.sv build/eqy/M04/gate.sv --top vz_secded_enc
prep -top vz_secded_enc

[strategy sat]
use sat
depth 5
