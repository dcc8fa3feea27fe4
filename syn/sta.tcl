# =============================================================================
# sta.tcl : slow and fast corner timing of one synthesized netlist
# =============================================================================

# Runs in OpenROAD on the Yosys netlist, before placement. Yosys buffers
# only the logic it maps, so nets into macros and black boxes are first
# repaired for the library's slew and capacitance limits, by buffering and
# sizing alone. Nets have no wire load and the clock is ideal, so the hold
# slack is for reading only, because hold is repaired at clock tree
# synthesis. Resets are not yet buffered, so recovery and removal checks
# are left out and data pins only are timed.

set top     $::env(DESIGN_NAME)
set results $::env(RESULTS_DIR)
set out     $::env(VZ_STA_OUT)

set sta_recovery_removal_checks_enabled 0

# -----------------------------------------------------------------------------
# Libraries and design
# -----------------------------------------------------------------------------

read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
read_lef $::env(VZ_MODEL_DIR)/blackboxes.lef

define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
  set model $::env(VZ_MODEL_DIR)/blackboxes_$corner.lib
  if { [file exists $model] } {
    read_liberty -corner $corner $model
  }
}

read_verilog $results/1_2_yosys.v
link_design $top
read_sdc $::env(SDC_FILE)
set_cmd_units -time ps

set_dont_use $::env(DONT_USE_CELLS)
set_max_fanout 16 [current_design]
repair_design

# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------

set report [open $out w]

proc vz_worst { corner delay args } {
  set ends [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 \
              -sort_by_slack {*}$args]
  if { [llength $ends] == 0 } {
    return [list "" "" ""]
  }
  set end [lindex $ends 0]
  return [list [format %.0f [get_property $end slack]] \
            [get_full_name [get_property $end startpoint]] \
            [get_full_name [get_property $end endpoint]]]
}

set inputs [all_inputs -no_clocks]
foreach corner $::env(CORNERS) {
  lassign [vz_worst $corner max] slack start end
  puts $report "$corner setup_slack $slack"
  puts $report "$corner start $start"
  puts $report "$corner end $end"
  set tns [format %.0f [total_negative_slack -corner $corner -max]]
  puts $report "$corner tns $tns"
  lassign [vz_worst $corner max -from $inputs] slack
  puts $report "$corner input_slack $slack"
  lassign [vz_worst $corner max -to [all_outputs]] slack
  puts $report "$corner output_slack $slack"
  lassign [vz_worst $corner min] slack start end
  puts $report "$corner hold_slack $slack"
  puts $report "$corner hold_start $start"
  puts $report "$corner hold_end $end"
}
close $report

# failing endpoints by register, and the worst paths, for reading
set ends [find_timing_paths -path_delay max -corner WC -group_path_count 100000 \
            -endpoint_path_count 1 -slack_max 0]
set groups [dict create]
foreach end $ends {
  set name [get_full_name [get_property $end endpoint]]
  regsub {(\$_[A-Z0-9_]+)?/[A-Za-z_]+(\[[0-9]+\])?$} $name "" name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  set slack [get_property $end slack]
  if { ![dict exists $groups $name] } {
    dict set groups $name [list 0 $slack [get_property $end endpoint]]
  }
  lassign [dict get $groups $name] count worst pin
  if { $slack < $worst } {
    set worst $slack
    set pin [get_property $end endpoint]
  }
  dict set groups $name [list [expr {$count + 1}] $worst $pin]
}
set failing [open $::env(REPORTS_DIR)/sta_failing.txt w]
dict for {name figures} $groups {
  lassign $figures count worst
  puts $failing [format "%8.0f %6d %s" $worst $count $name]
}
close $failing
set worst_paths [open $::env(REPORTS_DIR)/sta_failing.rpt w]
close $worst_paths
dict for {name figures} $groups {
  report_checks -path_delay max -corner WC -to [lindex $figures 2] -fields {fanout cap slew} \
    -digits 0 >> $::env(REPORTS_DIR)/sta_failing.rpt
}

foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 10 -endpoint_path_count 1 \
    -fields {fanout cap slew} -digits 0 > $::env(REPORTS_DIR)/sta_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 10 -endpoint_path_count 1 \
    -fields {fanout cap slew} -digits 0 > $::env(REPORTS_DIR)/sta_${corner}_hold.rpt
}
