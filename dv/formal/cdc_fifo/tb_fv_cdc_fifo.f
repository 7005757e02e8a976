rtl/tmw_sync.sv
rtl/tmw_rst_sync.sv
rtl/tmw_cdc_fifo.sv
dv/formal/cdc_fifo/fv_cdc_fifo.sv
dv/formal/cdc_fifo/tb_fv_cdc_fifo.sv
