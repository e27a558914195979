# ASAP7 times are in picoseconds.
set clock_period 1876
create_clock -name clk -period $clock_period [get_ports clk]

# PORT CLOCK
# The port budgets are timed against a virtual clock that stands for the registers of the
# neighbouring unit, which sit behind a tree of their own. Its source latency of 370 ps is
# the middle of the tree latency of the tag pipeline's first unit layout (234 to 507 ps).
# clk gets the same latency while it is ideal, so synthesis and placement time the ports
# as without it. Once the tree is built, the ports keep the 370 ps and registers see their
# real tree.
set port_latency 370
create_clock -name clk_port -period $clock_period
set_clock_latency -source $port_latency [get_clocks clk_port]
set_clock_latency $port_latency [get_clocks clk]

# PORT BUDGETS
# Every port, of the slice or of a unit laid out on its own, is taken to meet a
# register of its neighbour through a short route, so 30% of the period goes to
# the far side on the latest path and 5% on the earliest. Reset is synchronous
# and takes the same budget.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {0.30 * $clock_period}] -clock clk_port $data_inputs
set_input_delay -min [expr {0.05 * $clock_period}] -clock clk_port $data_inputs
set_output_delay -max [expr {0.30 * $clock_period}] -clock clk_port [all_outputs]
set_output_delay -min [expr {0.05 * $clock_period}] -clock clk_port [all_outputs]

# DESIGN RULES
# Wide selects (the T4 access fields, the sub-array write selects) reach over a hundred gates.
# The limit makes synthesis time them through buffer trees, as layout will build them.
set_max_fanout 16 [current_design]
