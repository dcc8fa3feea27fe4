# =============================================================================
# elab.tcl : whole-design elaboration with structural checks
# =============================================================================

# platform macros behind the RAM wrappers stay black boxes
yosys read_slang -f rtl/vz.f {*}[lsort [glob dv/macros/*.sv]] --top vz_top
yosys blackbox fake*
yosys hierarchy -check -top vz_top
yosys proc
yosys flatten
yosys opt_clean

# no latch may be inferred anywhere
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# undriven, multiply driven nets and logic loops fail the run
yosys check -assert
