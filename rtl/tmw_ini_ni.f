// top: tmw_ini_ni
+incdir+rtl
rtl/tmw_pkg.sv
rtl/tmw_axi_pkg.sv
rtl/tmw_ini_pkg.sv
rtl/tmw_crc32.sv
rtl/tmw_ram_1r1w.sv
-f rtl/macros/models.f
rtl/tmw_route_unit.sv
rtl/tmw_qos_reg.sv
rtl/tmw_ini_split.sv
rtl/tmw_ini_wdata.sv
rtl/tmw_ini_slots.sv
rtl/tmw_ini_dest.sv
rtl/tmw_ini_inject.sv
rtl/tmw_reorder_stage.sv
rtl/tmw_reorder_release.sv
rtl/tmw_reorder.sv
rtl/tmw_ini_ni.sv
