rtl/tagpipe/coo_tp_pkg.sv
rtl/tagpipe/coo_tp_arb.sv
rtl/tagpipe/coo_tp_lookup.sv
rtl/tagpipe/coo_tp_decide.sv
rtl/tagpipe/coo_tp_place.sv
rtl/tagpipe/coo_tp_pool.sv
rtl/tagpipe/coo_tag_pipe.sv
