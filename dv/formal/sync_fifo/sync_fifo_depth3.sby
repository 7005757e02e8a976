[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -G Depth=3 tmw_sync_fifo.sv fv_sync_fifo.sv --top fv_sync_fifo
prep -top fv_sync_fifo
memory_map
opt_clean

[files]
rtl/tmw_sync_fifo.sv
dv/formal/sync_fifo/fv_sync_fifo.sv
