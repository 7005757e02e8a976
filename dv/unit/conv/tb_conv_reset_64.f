+define+TB_CONV_64
-f dv/unit/conv/tb_conv_reset.f
