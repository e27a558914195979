rtl/pkg/coo_pkg.sv
rtl/if/coo_ans_if.sv
rtl/if/coo_bg_if.sv
rtl/if/coo_comp_req_if.sv
rtl/if/coo_comp_res_if.sv
rtl/if/coo_dn_rd_if.sv
rtl/if/coo_dn_wr_if.sv
rtl/if/coo_engine_if.sv
rtl/if/coo_fg_if.sv
rtl/if/coo_line_out_if.sv
rtl/if/coo_mshr_if.sv
rtl/if/coo_op_if.sv
rtl/if/coo_rdret_if.sv
rtl/if/coo_res_if.sv
rtl/if/coo_resv_if.sv
rtl/if/coo_status_if.sv
rtl/if/coo_wb_if.sv
rtl/ram/coo_ram_1p.sv
rtl/ram/coo_ram_1r1w.sv
rtl/data/coo_seg_alloc.sv
rtl/data/coo_data_bank.sv
rtl/data/coo_data_ctrl.sv
rtl/data/coo_compact_layout.sv
rtl/data/coo_compact_port.sv
rtl/data/coo_compact_buf.sv
rtl/data/coo_compactor.sv
rtl/tagpipe/coo_tp_pkg.sv
rtl/tagpipe/coo_tp_arb.sv
rtl/tagpipe/coo_tp_lookup.sv
rtl/tagpipe/coo_tp_decide.sv
rtl/tagpipe/coo_tp_place.sv
rtl/tagpipe/coo_tp_pool.sv
rtl/tagpipe/coo_tag_pipe.sv
rtl/compress/coo_bdi_pkg.sv
rtl/compress/coo_prefix_add.sv
rtl/compress/coo_comp_bdi.sv
rtl/compress/coo_compressor.sv
rtl/compress/coo_compress_unit.sv
rtl/compress/coo_decomp_bdi.sv
rtl/compress/coo_decompressor.sv
rtl/mshr/coo_mshr_arb.sv
rtl/mshr/coo_mshr_install.sv
rtl/mshr/coo_mshr.sv
rtl/mshr/coo_wb_buf.sv
rtl/mshr/coo_axi_master.sv
rtl/frontend/coo_fe_pkg.sv
rtl/frontend/coo_fe_age.sv
rtl/frontend/coo_fe_retry.sv
rtl/frontend/coo_fe_intake.sv
rtl/frontend/coo_fe_wbuf.sv
rtl/frontend/coo_fe_rret.sv
rtl/frontend/coo_fe_commit.sv
rtl/frontend/coo_fe_issue.sv
rtl/frontend/coo_fe_deps.sv
rtl/frontend/coo_fe_bret.sv
rtl/frontend/coo_fe_table.sv
rtl/frontend/coo_frontend.sv
rtl/regs/coo_regs.sv
rtl/top/coo_llc.sv
