-f rtl/tmw_ini_ni.f
dv/unit/ini_ni/tb_ini_pkg.sv
dv/unit/reorder/tb_reorder.sv
