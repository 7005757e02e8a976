+define+FV_DIRECT
-f dv/formal/cdc_fifo/tb_fv_cdc_fifo.f
