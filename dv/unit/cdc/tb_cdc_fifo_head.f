+define+TB_CDC_FIFO_HEAD_REGISTER
-f dv/unit/cdc/tb_cdc_fifo.f
