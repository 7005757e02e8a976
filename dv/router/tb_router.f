-f rtl/tmw_router.f
dv/ref/tmw_ref_route_pkg.sv
dv/router/tb_link_pkg.sv
+incdir+dv/router
dv/router/tb_router.sv
