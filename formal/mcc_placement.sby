[options]
# The locate and placement logic holds no state, so one step covers every entry and write.
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top coo_mcc_placement -G LINES=8 -G WRITES=0 coo_pkg.sv coo_mcc_pkg.sv coo_mcc_md_pkg.sv coo_mcc_md_locate.sv coo_mcc_md_decide.sv coo_mcc_placement.sv
prep -top coo_mcc_placement

[files]
../rtl/pkg/coo_pkg.sv
../rtl/mcc/coo_mcc_pkg.sv
../rtl/mcc/meta/coo_mcc_md_pkg.sv
../rtl/mcc/meta/coo_mcc_md_locate.sv
../rtl/mcc/meta/coo_mcc_md_decide.sv
coo_mcc_placement.sv
