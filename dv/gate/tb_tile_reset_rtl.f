// The reset check on the RTL of the tile that make pnr lays out
-f rtl/tmw_tile.f
dv/gate/tb_tile_reset.sv
