[options]
# The wrapper runs one pass from reset and then holds still, so a bounded run past its last step
# covers every pass of an 8-segment set.
mode bmc
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang --top coo_compact_pass coo_pkg.sv coo_compact_layout.sv coo_compact_buf.sv coo_compact_pass.sv
prep -top coo_compact_pass

[files]
../rtl/pkg/coo_pkg.sv
../rtl/data/coo_compact_layout.sv
../rtl/data/coo_compact_buf.sv
coo_compact_pass.sv
