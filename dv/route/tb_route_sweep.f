+incdir+rtl
rtl/tmw_pkg.sv
dv/ref/tmw_ref_route_pkg.sv
dv/bfm/tb_axi_pkg.sv
dv/ref/tmw_ref_noc_pkg.sv
dv/route/tb_route_sweep.sv
