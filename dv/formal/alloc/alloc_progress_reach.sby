# long: a 23-cycle cover, about 4 minutes on a loaded machine
[options]
mode cover
depth 23
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -D FV_PROGRESS -D FV_REACH tmw_pkg.sv tmw_arbiter.sv tmw_vc_alloc.sv tmw_sw_alloc.sv fv_alloc.sv --top fv_alloc
prep -top fv_alloc

[files]
rtl/tmw_pkg.sv
rtl/tmw_arbiter.sv
rtl/tmw_vc_alloc.sv
rtl/tmw_sw_alloc.sv
dv/formal/alloc/fv_alloc.sv
