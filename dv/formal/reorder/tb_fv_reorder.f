+incdir+rtl
rtl/tmw_pkg.sv
rtl/tmw_axi_pkg.sv
rtl/tmw_ini_pkg.sv
rtl/tmw_reorder_release.sv
dv/formal/reorder/fv_reorder.sv
dv/formal/reorder/tb_fv_reorder.sv
