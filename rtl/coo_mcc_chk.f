rtl/mcc/chk/coo_mcc_meta_chk.sv
