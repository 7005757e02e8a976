dv/cover/tb_cover_noc.sv
dv/cover/tb_cover_input.sv
dv/cover/tb_cover_alloc.sv
dv/cover/tb_cover_filter.sv
dv/cover/tb_cover_bind.sv
