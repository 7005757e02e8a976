rtl/tmw_pkg.sv
rtl/tmw_secded_pkg.sv
rtl/tmw_secded_enc.sv
rtl/tmw_secded_dec.sv
rtl/tmw_output_unit.sv
dv/formal/credit/fv_credit.sv
dv/formal/credit/tb_fv_credit.sv
