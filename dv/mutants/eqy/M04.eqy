# =============================================================================
# M04.eqy : SECDED encoder, check-bit loop run one past CheckW
# =============================================================================

# The gate is build/eqy/M04/gate.sv, made by eqy.mk from the table row. Slang
# rejects its constant index 7 (index-oob), so the gate reads it as a warning.
# Every x the front end makes, such as an out-of-range read, becomes a free
# value in each cycle, on both sides, so a proof holds whatever a simulator
# or a synthesis tool returns for such a read.
# Every partition is proved with PDR through SymbiYosys, which is unbounded,
# and the row's control gate in controls.tsv fails the same proof. The bits
# of each net share one partition, which keeps the count of SymbiYosys runs
# within the time limit.

[gold]
read_slang --ignore-assertions rtl/pkg/vz_pkg.sv rtl/common/vz_secded_enc.sv --top vz_secded_enc
setundef -anyseq
prep -top vz_secded_enc

[gate]
read_slang --ignore-assertions -Wno-error=index-oob rtl/pkg/vz_pkg.sv build/eqy/M04/gate.sv --top vz_secded_enc
setundef -anyseq
prep -top vz_secded_enc

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
