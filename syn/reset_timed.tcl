# Placement is done, so the reset is timed like any other input from here on.
unset_path_exceptions -from [get_ports rst_n]
