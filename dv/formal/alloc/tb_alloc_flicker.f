rtl/tmw_pkg.sv
rtl/tmw_arbiter.sv
rtl/tmw_vc_alloc.sv
rtl/tmw_sw_alloc.sv
dv/formal/alloc/fv_alloc.sv
dv/formal/alloc/tb_alloc_flicker.sv
