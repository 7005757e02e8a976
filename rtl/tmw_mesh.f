// top: tmw_mesh
rtl/tmw_pkg.sv
rtl/tmw_secded_pkg.sv
rtl/tmw_secded_enc.sv
rtl/tmw_secded_dec.sv
rtl/tmw_ram_1r1w.sv
-f rtl/macros/models.f
rtl/tmw_route_unit.sv
rtl/tmw_input_unit.sv
rtl/tmw_output_unit.sv
rtl/tmw_crossbar.sv
rtl/tmw_arbiter.sv
rtl/tmw_vc_alloc.sv
rtl/tmw_sw_alloc.sv
rtl/tmw_fault_mgr.sv
rtl/tmw_router.sv
rtl/tmw_mesh.sv
