+define+TB_TOP_CAP=8
-f dv/top/tb_top.f
