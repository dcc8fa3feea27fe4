// =============================================================================
// lint.vlt : Verilator lint waivers for the shipped build
// =============================================================================

`verilator_config

// The package holds constants and helpers for every unit and for the layouts
// software sees, so each build uses only part of them.
lint_off -rule UNUSEDPARAM -file "*vz_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*vz_pkg.sv"

// The struct field name queue is the specification's; only the generated C++
// model renames it.
lint_off -rule SYMRSVDWORD -file "*vz_pkg.sv"

// The reset synchronizer is the one place where a flop's asynchronous reset
// net also feeds synchronous logic by design.
lint_off -rule SYNCASYNCNET -file "*vz_rst_sync.sv"
