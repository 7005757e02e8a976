// The reset check on the RTL of the 2x2 mesh that make pnr lays out
-f rtl/tmw_mesh.f
dv/gate/tb_mesh_reset.sv
-GMeshCols=2
-GMeshRows=2
