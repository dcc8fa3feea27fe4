# =============================================================================
# M18.eqy : job table, admission hit loop run one past NumQueues
# =============================================================================

# gate: build/eqy/M18/gate.sv, made by eqy.mk from the table row

[gold]
read_slang --ignore-assertions rtl/pkg/vz_pkg.sv rtl/cmd/vz_cmd_pkg.sv rtl/cmd/vz_cmd_jobs.sv --top vz_cmd_jobs
prep -top vz_cmd_jobs

[gate]
read_slang --ignore-assertions rtl/pkg/vz_pkg.sv rtl/cmd/vz_cmd_pkg.sv build/eqy/M18/gate.sv --top vz_cmd_jobs
prep -top vz_cmd_jobs

# every bit of a net in one partition: some hundred partitions, not 13000
[collect *]
join *

[strategy sat]
use sat
depth 5
