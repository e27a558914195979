# Until placement has buffered it, the reset is one net to every register, so only data pins are timed.
set_false_path -from [get_ports rst_n]
