-f rtl/tmw_mesh.f
dv/ref/tmw_ref_route_pkg.sv
dv/router/tb_link_pkg.sv
+incdir+dv/mesh
dv/mesh/tb_mesh.sv
