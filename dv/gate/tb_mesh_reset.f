rtl/tmw_pkg.sv
dv/gate/tmw_mesh.sv
dv/gate/tb_mesh_reset.sv
