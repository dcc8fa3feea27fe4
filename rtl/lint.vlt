// =============================================================================
// lint.vlt : Verilator lint waivers for the shipped build
// =============================================================================

`verilator_config

// The package holds constants for every unit and for software-visible
// layouts, so each build uses only some of them.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/vz_pkg.sv"
