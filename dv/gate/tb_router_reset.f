rtl/tmw_pkg.sv
dv/gate/tmw_router.sv
dv/router/tb_link_pkg.sv
dv/gate/tb_router_reset.sv
