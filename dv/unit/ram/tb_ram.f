rtl/tmw_ram_1r1w.sv
-f rtl/macros/models.f
dv/unit/ram/tb_ram_case.sv
dv/unit/ram/tb_ram.sv
