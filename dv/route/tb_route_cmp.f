rtl/tmw_pkg.sv
rtl/tmw_route_unit.sv
dv/ref/tmw_ref_route_pkg.sv
dv/route/tb_route_conv_pkg.sv
dv/route/tb_route_cmp.sv
