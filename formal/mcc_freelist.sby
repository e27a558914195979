[options]
# Bounded at a 4-entry cache and 2-word beats, to a depth of 13 steps, which takes about two and a half minutes.
# A copy of the list that writes a pushed block over the top entry fails at step 3.
mode bmc
depth 13

[engines]
smtbmc bitwuzla

[script]
read_slang --top coo_mcc_freelist coo_pkg.sv coo_mcc_pkg.sv coo_mcc_al_list.sv coo_mcc_freelist.sv
prep -flatten -top coo_mcc_freelist

[files]
../rtl/pkg/coo_pkg.sv
../rtl/mcc/coo_mcc_pkg.sv
../rtl/mcc/alloc/coo_mcc_al_list.sv
coo_mcc_freelist.sv
