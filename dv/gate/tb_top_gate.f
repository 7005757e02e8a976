-f rtl/tmw_noc.f
-f dv/top/tb_top_tb.f
// The stand-in comes last, so it replaces the RTL router in the mesh
dv/gate/tmw_router.sv
