rtl/tmw_pkg.sv
rtl/tmw_fault_mgr.sv
dv/unit/fault_mgr/tb_fault_mgr.sv
