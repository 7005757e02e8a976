rtl/tmw_pkg.sv
rtl/tmw_qos_reg.sv
dv/unit/qos/tb_qos.sv
