// top: tmw_noc
+incdir+rtl
rtl/tmw_pkg.sv
rtl/tmw_axi_pkg.sv
rtl/tmw_conv_pkg.sv
rtl/tmw_ini_pkg.sv
rtl/tmw_tgt_pkg.sv
rtl/tmw_sync.sv
rtl/tmw_rst_sync.sv
rtl/tmw_crc32.sv
rtl/tmw_ram_1r1w.sv
-f rtl/macros/models.f
rtl/tmw_route_unit.sv
rtl/tmw_qos_reg.sv
rtl/tmw_ini_split.sv
rtl/tmw_ini_wdata.sv
rtl/tmw_ini_slots.sv
rtl/tmw_ini_dest.sv
rtl/tmw_ini_inject.sv
rtl/tmw_reorder_stage.sv
rtl/tmw_reorder_release.sv
rtl/tmw_reorder.sv
rtl/tmw_ini_ni.sv
rtl/tmw_tgt_input.sv
rtl/tmw_tgt_filter.sv
rtl/tmw_tgt_table.sv
rtl/tmw_tgt_issue.sv
rtl/tmw_tgt_resp.sv
rtl/tmw_tgt_ni.sv
rtl/tmw_cdc_fifo.sv
rtl/tmw_sync_fifo.sv
rtl/tmw_skid_buffer.sv
rtl/tmw_axi_req_slice.sv
rtl/tmw_id_queue.sv
rtl/tmw_axi_burst_split.sv
rtl/tmw_axi_upsize.sv
rtl/tmw_axi_downsize.sv
rtl/tmw_cdc_side_down.sv
rtl/tmw_open_ids.sv
rtl/tmw_cdc_rsp_hold.sv
rtl/tmw_axi_cdc.sv
rtl/tmw_secded_pkg.sv
rtl/tmw_secded_enc.sv
rtl/tmw_secded_dec.sv
rtl/tmw_input_unit.sv
rtl/tmw_output_unit.sv
rtl/tmw_crossbar.sv
rtl/tmw_arbiter.sv
rtl/tmw_vc_alloc.sv
rtl/tmw_sw_alloc.sv
rtl/tmw_fault_mgr.sv
rtl/tmw_router.sv
rtl/tmw_mesh.sv
rtl/tmw_regs_pkg.sv
rtl/tmw_err_mgr.sv
rtl/tmw_regs.sv
rtl/tmw_tile.sv
rtl/tmw_noc.sv
