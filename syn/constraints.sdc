# ASAP7 times are in picoseconds.
set clock_period 1876
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGETS
# Every port is taken to meet a register of the neighbouring block through a
# short route, so 30% of the period goes to the far side on the latest path
# and 5% on the earliest. Reset is synchronous and takes the same budget.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {0.30 * $clock_period}] -clock clk $data_inputs
set_input_delay -min [expr {0.05 * $clock_period}] -clock clk $data_inputs
set_output_delay -max [expr {0.30 * $clock_period}] -clock clk [all_outputs]
set_output_delay -min [expr {0.05 * $clock_period}] -clock clk [all_outputs]

# DESIGN RULES
# Wide selects (the T4 access fields, the sub-array write selects) reach over a hundred gates.
# The limit makes synthesis time them through buffer trees, as layout will build them.
set_max_fanout 16 [current_design]
