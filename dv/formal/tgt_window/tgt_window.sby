[options]
mode bmc
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL tmw_pkg.sv tmw_axi_pkg.sv tmw_tgt_pkg.sv tmw_regfile_model.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv tmw_ram_1r1w.sv tmw_tgt_filter.sv fv_tgt_window.sv --top fv_tgt_window
prep -top fv_tgt_window

[files]
rtl/tmw_pkg.sv
rtl/tmw_axi_typedef.svh
rtl/tmw_axi_pkg.sv
rtl/tmw_tgt_pkg.sv
rtl/macros/tmw_regfile_model.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/tmw_ram_1r1w.sv
rtl/tmw_tgt_filter.sv
dv/formal/tgt_window/fv_tgt_window.sv
