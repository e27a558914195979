// Cooma-MCC product sources in compile order.
rtl/pkg/coo_pkg.sv
rtl/mcc/coo_mcc_pkg.sv
rtl/if/coo_rdret_if.sv
rtl/if/coo_line_out_if.sv
rtl/mcc/if/coo_mcc_lookup_if.sv
rtl/mcc/if/coo_mcc_result_if.sv
rtl/mcc/if/coo_mcc_done_if.sv
rtl/mcc/if/coo_mcc_dp_cmd_if.sv
rtl/mcc/if/coo_mcc_rp_dp_if.sv
rtl/mcc/if/coo_mcc_trigger_if.sv
rtl/mcc/if/coo_mcc_rp_op_if.sv
rtl/mcc/if/coo_mcc_pool_if.sv
rtl/mcc/if/coo_mcc_dn_if.sv
rtl/mcc/if/coo_mcc_ctl_if.sv
rtl/mcc/if/coo_mcc_fl_regs_if.sv
rtl/mcc/if/coo_mcc_event_if.sv
rtl/ram/coo_ram_1p.sv
rtl/ram/coo_ram_1r1w.sv
rtl/compress/coo_bdi_pkg.sv
rtl/compress/coo_prefix_add.sv
rtl/compress/coo_comp_bdi.sv
rtl/compress/coo_compressor.sv
rtl/compress/coo_decomp_bdi.sv
rtl/compress/coo_decompressor.sv
// front end
rtl/mcc/frontend/coo_mcc_fe_pkg.sv
rtl/mcc/frontend/coo_mcc_fe_age.sv
rtl/mcc/frontend/coo_mcc_fe_intake.sv
rtl/mcc/frontend/coo_mcc_fe_table.sv
rtl/mcc/frontend/coo_mcc_fe_issue.sv
rtl/mcc/frontend/coo_mcc_fe_comp.sv
rtl/mcc/frontend/coo_mcc_fe_rret.sv
rtl/mcc/frontend/coo_mcc_fe_bret.sv
rtl/mcc/frontend/coo_mcc_frontend.sv
// metadata pipeline
rtl/mcc/meta/coo_mcc_md_pkg.sv
rtl/mcc/meta/coo_mcc_md_arb.sv
rtl/mcc/meta/coo_mcc_md_tags.sv
rtl/mcc/meta/coo_mcc_md_locate.sv
rtl/mcc/meta/coo_mcc_md_decide.sv
rtl/mcc/meta/coo_mcc_md_fill.sv
rtl/mcc/meta/coo_mcc_md_wb.sv
rtl/mcc/meta/coo_mcc_meta.sv
// data path and AXI master
rtl/mcc/datapath/coo_mcc_dp_pkg.sv
rtl/mcc/datapath/coo_mcc_dp_read.sv
rtl/mcc/datapath/coo_mcc_dp_write.sv
rtl/mcc/datapath/coo_mcc_datapath.sv
rtl/mcc/axi/coo_mcc_axi_master.sv
// repack engine and allocator
rtl/mcc/repack/coo_mcc_rp_walk.sv
rtl/mcc/repack/coo_mcc_repack.sv
rtl/mcc/alloc/coo_mcc_al_list.sv
rtl/mcc/alloc/coo_mcc_al_port.sv
rtl/mcc/alloc/coo_mcc_alloc.sv
// registers
rtl/mcc/regs/coo_mcc_regs.sv
rtl/mcc/top/coo_mcc.sv
