+define+TB_INI_CAP=8
-f rtl/tmw_ini_ni.f
dv/ref/tmw_ref_route_pkg.sv
+incdir+dv/unit/ini_ni
dv/unit/ini_ni/tb_ini_pkg.sv
dv/unit/ini_ni/tb_ini_ni.sv
