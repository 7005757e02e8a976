rtl/tmw_pkg.sv
rtl/tmw_secded_pkg.sv
rtl/tmw_secded_enc.sv
rtl/tmw_secded_dec.sv
dv/unit/secded/tb_secded.sv
