rtl/tmw_pkg.sv
rtl/tmw_regs_pkg.sv
rtl/tmw_err_mgr.sv
rtl/tmw_regs.sv
dv/unit/regs/tb_regs_map_pkg.sv
dv/bfm/tmw_apb_bfm.sv
dv/unit/regs/tb_regs.sv
