# Checks of the layout that only the router's own commands give. syn/final_checks.tcl sources this
# file through LAYOUT_CHECKS_TCL, which layout_run sets.

# OPEN NETS
# Number of nets whose wires leave a pin unconnected or form more than one piece.
proc wiring_faults {} {
  return [check_wiring]
}
