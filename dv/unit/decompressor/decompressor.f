rtl/pkg/coo_pkg.sv
rtl/if/coo_comp_req_if.sv
rtl/if/coo_comp_res_if.sv
rtl/if/coo_rdret_if.sv
rtl/if/coo_line_out_if.sv
