dv/ref/tmw_ref_route_pkg.sv
dv/route/tb_route_cdg.sv
