-f rtl/tmw_noc.f
-f dv/top/tb_top_tb.f
// The stand-in comes last, so it replaces the RTL tile in the top
dv/gate/tmw_tile.sv
