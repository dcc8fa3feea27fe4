# =============================================================================
# M66.eqy : store read scheduler, landing loop run one past SpadGroups
# =============================================================================

# The read scheduler has no parameters, so it is compared as it is. The gate
# is build/eqy/M66/gate.sv, made by eqy.mk from the table row.
# Every x the front end makes, such as an out-of-range read, becomes a free
# value in each cycle, on both sides, so a proof holds whatever a simulator
# or a synthesis tool returns for such a read.

[gold]
read_slang --ignore-assertions rtl/pkg/vz_pkg.sv rtl/store/vz_store_pkg.sv rtl/store/vz_store_rdsched.sv --top vz_store_rdsched
setundef -anyseq
prep -top vz_store_rdsched

[gate]
read_slang --ignore-assertions rtl/pkg/vz_pkg.sv rtl/store/vz_store_pkg.sv build/eqy/M66/gate.sv --top vz_store_rdsched
setundef -anyseq
prep -top vz_store_rdsched

[strategy sat]
use sat
depth 5
