# The reset is one net to every register until placement buffers it, so it stays out of
# timing-driven placement.
set_false_path -from [get_ports rst_n]
