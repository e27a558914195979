rtl/mcc/meta/coo_mcc_md_pkg.sv
rtl/mcc/meta/coo_mcc_md_arb.sv
rtl/mcc/meta/coo_mcc_md_tags.sv
rtl/mcc/meta/coo_mcc_md_locate.sv
rtl/mcc/meta/coo_mcc_md_decide.sv
rtl/mcc/meta/coo_mcc_md_fill.sv
rtl/mcc/meta/coo_mcc_md_wb.sv
rtl/mcc/meta/coo_mcc_meta.sv
