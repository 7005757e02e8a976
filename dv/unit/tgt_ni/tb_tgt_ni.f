-f rtl/tmw_tgt_ni.f
+incdir+dv/unit/tgt_ni
dv/ref/tmw_ref_route_pkg.sv
dv/unit/tgt_ni/tb_tgt_pkg.sv
dv/unit/tgt_ni/tb_tgt_ni.sv
dv/unit/tgt_ni/tb_tgt_ni_nonidem.sv
