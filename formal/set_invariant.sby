[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top coo_set_invariant -G SEGS=8 coo_seg_alloc.sv coo_set_invariant.sv
prep -top coo_set_invariant

[files]
../rtl/data/coo_seg_alloc.sv
coo_set_invariant.sv
