syn/units/coo_mcc_meta_flat.sv
