[options]
# The allocator holds no state, so one step covers every input and the proof is complete.
mode bmc
depth 1

[engines]
smtbmc yices

[script]
read_slang --top coo_seg_alloc_fit -G SEGS=64 coo_seg_alloc.sv coo_seg_alloc_fit.sv
prep -top coo_seg_alloc_fit

[files]
../rtl/data/coo_seg_alloc.sv
coo_seg_alloc_fit.sv
