[options]
# Every entry of an 8-segment set, which holds 4 line entries as 64 segments hold 32.
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang --top coo_compact_invariant -G SEGS=8 -G ENTRIES=4 -G ACTIVE=32'hffff_ffff coo_pkg.sv coo_compact_layout.sv coo_compact_invariant.sv
prep -top coo_compact_invariant

[files]
../rtl/pkg/coo_pkg.sv
../rtl/data/coo_compact_layout.sv
coo_compact_invariant.sv
