[options]
# Depth 6 lets the base case run one calc from reset to ready, four cycles later.
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang --top coo_compact_invariant -G SEGS=8 coo_pkg.sv coo_compact_layout.sv coo_compact_invariant.sv
prep -top coo_compact_invariant

[files]
../rtl/pkg/coo_pkg.sv
../rtl/data/coo_compact_layout.sv
coo_compact_invariant.sv
