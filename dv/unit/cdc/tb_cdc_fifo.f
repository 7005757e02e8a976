rtl/tmw_sync.sv
rtl/tmw_rst_sync.sv
rtl/tmw_cdc_fifo.sv
dv/unit/width/tb_axi_util_pkg.sv
dv/unit/cdc/tb_cdc_fifo.sv
