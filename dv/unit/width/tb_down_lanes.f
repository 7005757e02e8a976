+incdir+rtl
rtl/tmw_pkg.sv
rtl/tmw_axi_pkg.sv
rtl/tmw_conv_pkg.sv
rtl/tmw_sync_fifo.sv
rtl/tmw_skid_buffer.sv
rtl/tmw_id_queue.sv
rtl/tmw_axi_burst_split.sv
rtl/tmw_axi_downsize.sv
dv/unit/width/tb_axi_util_pkg.sv
dv/unit/width/tb_down_lanes.sv
