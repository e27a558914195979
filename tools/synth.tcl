proc required {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "synthesis: $name is not set"
    exit 1
  }
  return $::env($name)
}

proc read_list {path} {
  set channel [open $path]
  set files {}
  foreach line [split [read $channel] "\n"] {
    regsub {//.*} $line {} line
    set line [string trim $line]
    if {$line ne ""} {
      lappend files $line
    }
  }
  close $channel
  return $files
}

set top [required SYNTH_TOP]
set out [required SYNTH_OUT]
set sdc [required SYNTH_SDC]
set libs [required SYNTH_LIBS]
set sources {}
foreach list [required SYNTH_LISTS] {
  lappend sources {*}[read_list $list]
}

# LIBRARIES
# The first library sets the time unit, so the macros come last.
set_thread_count [required SYNTH_THREADS]
if {[info exists ::env(SYNTH_DONT_USE)] && $::env(SYNTH_DONT_USE) ne ""} {
  read_liberty -dont_use $::env(SYNTH_DONT_USE) {*}$libs
} else {
  read_liberty {*}$libs
}

# DESIGN
set defines {}
if {[info exists ::env(SYNTH_DEFINES)]} {
  foreach define $::env(SYNTH_DEFINES) {
    lappend defines -define $define
  }
}
read_rtl -top $top -ignore_assertions {*}$defines {*}$sources
set_design_rules -same_polarity
if {[info exists ::env(SYNTH_RESET)] && $::env(SYNTH_RESET) ne ""} {
  set_reset_inputs $::env(SYNTH_RESET)
}
read_sdc $sdc

# WIDE NETS
# Build buffer trees on every net that reaches four or more data pins of registers and macros.
# Left to layout by default, such nets would be timed unbuffered, which layout never sees.
set_layout_estimate -figures {pin_trees 4}

# EFFORT
# High effort with the speed goal keeps the SDC clock and searches the sized cells longer. At the
# default effort the report slack of the tag pipeline's T2 decision moved by up to 100 ps between
# builds of unchanged logic and stayed negative, so the build time is spent here instead.
set effort {-effort high -goal speed}

# The equivalence checker takes the inner stages as hints.
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  synthesize {*}$effort -stages $::env(SYNTH_STAGES)
} else {
  synthesize {*}$effort
}
write_netlist $out/$top.v

# REPORTS
# Every section opens with a heading line of its own, which the timing check looks for.
proc heading {report title} {
  set channel [open $report a]
  puts $channel "== $title"
  close $channel
}

set report $out/$top.rpt
close [open $report w]
heading $report "summary"
report_results >> $report
heading $report "worst setup slack"
report_worst_slack -max -digits 1 >> $report
heading $report "cell usage"
report_cell_usage -flat >> $report
heading $report "memories"
report_memories >> $report
heading $report "layout estimate"
report_estimate -path_count 4 >> $report
heading $report "setup paths"
report_checks -path_count [required SYNTH_PATHS] -digits 1 >> $report
