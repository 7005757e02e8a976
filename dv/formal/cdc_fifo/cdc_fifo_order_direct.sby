[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -D FV_DIRECT tmw_sync.sv tmw_rst_sync.sv tmw_cdc_fifo.sv fv_cdc_fifo.sv -G Depth=2 --top fv_cdc_fifo
prep -top fv_cdc_fifo
formalff -clk2ff w:gclk_i %co1

[files]
rtl/tmw_sync.sv
rtl/tmw_rst_sync.sv
rtl/tmw_cdc_fifo.sv
dv/formal/cdc_fifo/fv_cdc_fifo.sv
