-f rtl/tmw_router.f
dv/ref/tmw_ref_route_pkg.sv
dv/route/tb_route_conv_pkg.sv
dv/route/tb_route_early.sv
