+define+TB_CDC_FIFO_HEAD_REGISTER
+define+TB_CDC_FIFO_DIRECT
-f dv/unit/cdc/tb_cdc_fifo.f
