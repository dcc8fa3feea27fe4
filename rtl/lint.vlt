// =============================================================================
// lint.vlt : Verilator lint waivers for the shipped build
// =============================================================================

`verilator_config
