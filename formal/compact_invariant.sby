[options]
# Induction needs a depth of at least Latency, and with four stages the base case runs one calc to ready.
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
