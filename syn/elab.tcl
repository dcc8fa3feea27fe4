# =============================================================================
# elab.tcl : unit by unit elaboration with structural checks
# =============================================================================

# The flattened whole design outgrows the machine's memory, so each unit is
# elaborated and flattened on its own. Undriven and multiply driven nets and
# loops in the top-level wiring are reported by Verilator's lint.
set units {vz_cmd vz_load vz_store vz_spad vz_ntt vz_vmu vz_aut vz_bcu vz_integrity}
set macros [lsort [glob dv/macros/*.sv]]
set boxes {}
foreach file $macros {
  lappend boxes --blackboxed-module [file rootname [file tail $file]]
}

foreach unit $units {
  yosys design -reset
  yosys log "elab: $unit"

  # platform macros behind the RAM wrappers stay black boxes
  yosys read_slang -f rtl/vz.f {*}$macros {*}$boxes --top $unit
  yosys hierarchy -check -top $unit
  yosys proc
  yosys flatten
  yosys opt_clean

  # no latch may be inferred anywhere
  yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

  # undriven, multiply driven nets and logic loops fail the run
  yosys check -assert
}
