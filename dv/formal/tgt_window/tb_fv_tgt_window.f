+incdir+rtl
rtl/tmw_pkg.sv
rtl/tmw_axi_pkg.sv
rtl/tmw_tgt_pkg.sv
-f rtl/macros/models.f
rtl/tmw_ram_1r1w.sv
rtl/tmw_tgt_filter.sv
dv/formal/tgt_window/fv_tgt_window.sv
dv/formal/tgt_window/tb_fv_tgt_window.sv
