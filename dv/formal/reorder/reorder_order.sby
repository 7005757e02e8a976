[options]
mode bmc
depth 9

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL tmw_pkg.sv tmw_axi_pkg.sv tmw_ini_pkg.sv tmw_reorder_release.sv fv_reorder.sv --top fv_reorder
prep -top fv_reorder

[files]
rtl/tmw_pkg.sv
rtl/tmw_axi_typedef.svh
rtl/tmw_axi_pkg.sv
rtl/tmw_ini_pkg.sv
rtl/tmw_reorder_release.sv
dv/formal/reorder/fv_reorder.sv
