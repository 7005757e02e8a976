+incdir+rtl
rtl/tmw_pkg.sv
rtl/tmw_axi_pkg.sv
rtl/tmw_conv_pkg.sv
rtl/tmw_sync.sv
rtl/tmw_rst_sync.sv
rtl/tmw_cdc_fifo.sv
rtl/tmw_sync_fifo.sv
rtl/tmw_id_queue.sv
rtl/tmw_skid_buffer.sv
rtl/tmw_axi_burst_split.sv
rtl/tmw_axi_downsize.sv
rtl/tmw_cdc_side_down.sv
rtl/tmw_open_ids.sv
rtl/tmw_cdc_rsp_hold.sv
rtl/tmw_axi_cdc.sv
dv/unit/width/tb_axi_util_pkg.sv
dv/unit/cdc/tb_cdc_master.sv
dv/unit/cdc/tb_cdc_slave.sv
dv/unit/cdc/tb_axi_cdc.sv
