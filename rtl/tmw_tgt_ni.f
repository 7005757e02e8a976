// top: tmw_tgt_ni
+incdir+rtl
rtl/tmw_pkg.sv
rtl/tmw_axi_pkg.sv
rtl/tmw_tgt_pkg.sv
rtl/tmw_crc32.sv
rtl/tmw_ram_1r1w.sv
-f rtl/macros/models.f
rtl/tmw_route_unit.sv
rtl/tmw_tgt_input.sv
rtl/tmw_tgt_filter.sv
rtl/tmw_tgt_table.sv
rtl/tmw_tgt_issue.sv
rtl/tmw_tgt_resp.sv
rtl/tmw_tgt_ni.sv
