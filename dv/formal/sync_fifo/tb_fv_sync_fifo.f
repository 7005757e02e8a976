rtl/tmw_sync_fifo.sv
dv/formal/sync_fifo/fv_sync_fifo.sv
dv/formal/sync_fifo/tb_fv_sync_fifo.sv
