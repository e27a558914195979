# Figures of the finished layout, one section per heading, for syn/layout_report.py.
set checks_file [file join $::env(REPORTS_DIR) 6_layout_checks.rpt]
set drc_file [file join $::env(REPORTS_DIR) 6_final_drc.rpt]
set checks [open $checks_file w]

# CELLS
set block [ord::get_db_block]
set cells 0
set macros 0
set physical 0
set area 0.0
set microns [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master isEndCap] || [string match TAPCELL* [$master getName]]} {
    incr physical
    continue
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($microns * $microns)}]
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
}
puts $checks "== cells"
puts $checks "standard cells $cells"
puts $checks "macros $macros"
puts $checks "fill and tap cells $physical"
puts $checks "area [format %.1f $area]"

# FLOORPLAN
# Utilization counts standard cells and macros against the core, without fill and tap cells.
set core [$block getCoreArea]
set core_width [expr {double([$core dx]) / $microns}]
set core_height [expr {double([$core dy]) / $microns}]
puts $checks "== floorplan"
puts $checks "core width [format %.1f $core_width]"
puts $checks "core height [format %.1f $core_height]"
puts $checks "utilization [format %.1f [expr {100.0 * $area / ($core_width * $core_height)}]]"

# ROUTING
# A net with two or more pins and no wire is left open by the router. Clock nets count too,
# so only the supplies are skipped.
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $checks "== routing"
puts $checks "signal nets $nets"
puts $checks "unrouted nets $unrouted"
# The open-net check is the router's own, so the tool include supplies it (LAYOUT_CHECKS_TCL).
source $::env(LAYOUT_CHECKS_TCL)
puts $checks "wiring faults [wiring_faults]"
drt::check_drc -output_file $drc_file
puts $checks "drc report $drc_file"

# TIMING
# Slacks per corner after extraction, in the library time unit (ps).
foreach corner $::env(CORNERS) {
  puts $checks "== timing $corner"
  puts $checks "setup slack [format %.1f [worst_slack -corner $corner -max]]"
  puts $checks "hold slack [format %.1f [worst_slack -corner $corner -min]]"
}

# RESET
# The worst path from rst_n per corner. A corner without such a path writes no number, so the
# report check fails on a reset that is left untimed.
set reset_port [get_ports rst_n]
foreach corner $::env(CORNERS) {
  puts $checks "== reset $corner"
  foreach {side delay} {setup max hold min} {
    set worst ""
    foreach path [find_timing_paths -from $reset_port -path_delay $delay -corner $corner] {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst eq ""} {
      puts $checks "$side slack untimed"
    } else {
      puts $checks "$side slack [format %.1f $worst]"
    }
  }
}
close $checks

# CONSTRAINTS
# check_setup writes nothing when every port has a min and max delay and every endpoint is timed.
# The constraints in force are written out for the report check, which compares them with those
# read at the start of the flow.
check_setup -verbose > [file join $::env(REPORTS_DIR) 6_check_setup.rpt]
write_sdc [file join $::env(REPORTS_DIR) 6_layout_checks.sdc]

# PATHS
# The worst path to each of many endpoints, so that every unit with a failing path shows up.
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 300 -endpoint_count 1 \
    -format full_clock_expanded > [file join $::env(REPORTS_DIR) 6_setup_$corner.rpt]
  report_checks -path_delay min -corner $corner -group_path_count 300 -endpoint_count 1 \
    -format full_clock_expanded > [file join $::env(REPORTS_DIR) 6_hold_$corner.rpt]
  report_checks -from $reset_port -path_delay max -corner $corner \
    -format full_clock_expanded > [file join $::env(REPORTS_DIR) 6_reset_setup_$corner.rpt]
  report_checks -from $reset_port -path_delay min -corner $corner \
    -format full_clock_expanded > [file join $::env(REPORTS_DIR) 6_reset_hold_$corner.rpt]
}
