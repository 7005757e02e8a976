[options]
mode cover
depth 12

[engines]
smtbmc yices

[script]
read_slang --unroll-limit=10000000 -D SYNTHESIS -D FORMAL -G LinkPort=0 tmw_pkg.sv tmw_secded_pkg.sv tmw_secded_enc.sv tmw_secded_dec.sv tmw_output_unit.sv fv_credit.sv --top fv_credit
prep -top fv_credit

[files]
rtl/tmw_pkg.sv
rtl/tmw_secded_pkg.sv
rtl/tmw_secded_enc.sv
rtl/tmw_secded_dec.sv
rtl/tmw_output_unit.sv
dv/formal/credit/fv_credit.sv
