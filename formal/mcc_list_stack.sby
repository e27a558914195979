[options]
# The state assertions of the wrapper make the count of copies inductive at a depth of 4.
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top coo_mcc_list_stack -G ENTRIES=4 -G BEAT_WORDS=2 coo_pkg.sv coo_mcc_pkg.sv coo_mcc_al_list.sv coo_mcc_list_stack.sv
prep -top coo_mcc_list_stack

[files]
../rtl/pkg/coo_pkg.sv
../rtl/mcc/coo_mcc_pkg.sv
../rtl/mcc/alloc/coo_mcc_al_list.sv
coo_mcc_list_stack.sv
