-f rtl/tmw_ini_ni.f
rtl/tmw_regs_pkg.sv
rtl/tmw_err_mgr.sv
dv/ref/tmw_ref_route_pkg.sv
+incdir+dv/unit/ini_ni
dv/unit/ini_ni/tb_ini_pkg.sv
dv/unit/ini_ni/tb_ini_ni.sv
