rtl/ram/coo_ram_1p.sv
rtl/ram/coo_ram_1r1w.sv
rtl/data/coo_seg_alloc.sv
rtl/data/coo_data_bank.sv
rtl/data/coo_data_ctrl.sv
rtl/data/coo_compact_layout.sv
rtl/data/coo_compact_port.sv
rtl/data/coo_compact_buf.sv
rtl/data/coo_compactor.sv
