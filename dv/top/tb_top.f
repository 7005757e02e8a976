-f rtl/tmw_noc.f
-f dv/top/tb_top_tb.f
-f dv/cover/cover.f
dv/top/tb_local_credit.sv
