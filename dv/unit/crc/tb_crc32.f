rtl/tmw_crc32.sv
dv/unit/crc/tb_crc32.sv
