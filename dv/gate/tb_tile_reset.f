-f rtl/tmw_tile.f
// The stand-in comes after the RTL tile, so it replaces it
dv/gate/tmw_tile.sv
dv/gate/tb_tile_reset.sv
