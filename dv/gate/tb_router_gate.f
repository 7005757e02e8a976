+incdir+rtl
rtl/tmw_pkg.sv
rtl/tmw_secded_pkg.sv
rtl/tmw_route_unit.sv
dv/gate/tmw_router.sv
dv/ref/tmw_ref_route_pkg.sv
dv/router/tb_link_pkg.sv
+incdir+dv/router
+define+TB_ROUTER_TILE=0
dv/router/tb_router.sv
