# =============================================================================
# loop.tcl : scratchpad request and grant loop on the unit netlists
# =============================================================================

# Runs in OpenROAD in two steps, each on its own netlist. The model step links
# one client unit from the netlist of its own run and writes its timing model
# at both corners, under the name of its black box in the scratchpad's run.
# The loop step links vz_top from the scratchpad's netlist with those models
# in place of the clients' interface models. Nets are repaired as in sta.tcl.

set step    $::env(VZ_LOOP_STEP)
set models  $::env(VZ_MODEL_DIR)
set loop    $::env(VZ_LOOP_DIR)

set sta_recovery_removal_checks_enabled 0

# loop pins: black box, port, high and low bit or -, figure name
set pins {}
foreach line [split [string trim [read [open $loop/pins.txt]]] "\n"] {
  lappend pins [split $line]
}

proc vz_pins { instance port high low } {
  set names [list $instance/$port]
  if { $high ne "-" } {
    set names {}
    for { set bit $low } { $bit <= $high } { incr bit } {
      lappend names "$instance/$port\[$bit\]"
    }
  }
  set found {}
  foreach name $names {
    set pin [get_pins -quiet $name]
    if { [llength $pin] != 1 } {
      error "loop: no pin $name"
    }
    lappend found $pin
  }
  return $found
}

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------

read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
read_lef $models/blackboxes.lef

define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
  read_liberty -corner $corner $models/blackboxes_$corner.lib
  if { $step eq "loop" } {
    foreach box [lsort -unique [lmap pin $pins { lindex $pin 0 }]] {
      read_liberty -corner $corner $loop/timing/${box}_$corner.lib
    }
  }
}

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

set top $::env(DESIGN_NAME)
if { $step eq "model" } {
  set box [lindex [lsearch -inline -glob -index 0 $pins "*__$::env(VZ_LOOP_KEPT)"] 0]
  if { $box eq "" } {
    error "loop: $::env(VZ_LOOP_KEPT) is not a client in $loop/pins.txt"
  }
  set top [regsub {__.*$} $box ""]
}

read_verilog $::env(VZ_NETLIST)
link_design $top
read_sdc $::env(SDC_FILE)
set_cmd_units -time ps

set_dont_use $::env(DONT_USE_CELLS)
set_max_fanout 16 [current_design]
repair_design

# -----------------------------------------------------------------------------
# Timing model of one client
# -----------------------------------------------------------------------------

if { $step eq "model" } {
  file mkdir $loop/timing
  foreach corner $::env(CORNERS) {
    write_timing_model -scene $corner -library_name ${box}_$corner -cell_name $box \
      $loop/timing/${box}_$corner.lib
  }
  exit
}

# -----------------------------------------------------------------------------
# Loop figures
# -----------------------------------------------------------------------------

# Per client and port, the worst path through the request's valid and enables
# or into the grant, and at the slow corner the budget left: the request
# budget less the latest request, or the time by which the grant is required
# less the grant budget. Path points are not read, because reading them
# crashes this OpenSTA with more than one corner.
set report [open $::env(VZ_LOOP_OUT) w]
set every {}
foreach pin $pins {
  lassign $pin box port high low key
  set instance [regsub {^.*?__} $box ""]
  set through [vz_pins $instance $port $high $low]
  set names [lmap p $through { get_full_name $p }]
  lappend every {*}$through

  foreach corner $::env(CORNERS) {
    set ends [find_timing_paths -path_delay max -corner $corner -through $through \
                -group_path_count 1 -sort_by_slack]
    if { [llength $ends] == 0 } {
      puts $report "$corner $instance $key"
      continue
    }
    set end [lindex $ends 0]
    set slack [get_property $end slack]
    set startpoint [get_full_name [get_property $end startpoint]]
    set endpoint [get_full_name [get_property $end endpoint]]
    set required [expr {[$end data_required_time] * 1e12}]

    # pin arrivals are read last, because they free the path ends
    set budget -
    if { $corner eq "WC" && [string match *_req $key] } {
      set latest [tcl::mathfunc::max {*}[lmap p $through {
        expr {max([get_property $p arrival_max_rise], [get_property $p arrival_max_fall])}
      }]]
      set budget [format %.0f [expr {$::req_max - $latest}]]
    } elseif { $corner eq "WC" && $endpoint in $names } {
      set budget [format %.0f [expr {$required - $::gnt_max}]]
    }
    puts $report [format "%s %s %s %.0f %s %s %s" $corner $instance $key $slack $startpoint \
                    $endpoint $budget]
  }
}
close $report

foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -through $every -group_path_count 10 \
    -endpoint_path_count 1 -fields {fanout cap slew} -digits 0 > $::env(REPORTS_DIR)/loop_$corner.rpt
}
