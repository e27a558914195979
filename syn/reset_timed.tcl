# From the clock tree on, the reset is timed like any other input, hold repair included.
unset_path_exceptions -from [get_ports rst_n]
