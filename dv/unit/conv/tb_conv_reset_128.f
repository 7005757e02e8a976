+define+TB_CONV_128
-f dv/unit/conv/tb_conv_reset.f
