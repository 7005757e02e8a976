// top: tmw_regs
rtl/tmw_pkg.sv
rtl/tmw_regs_pkg.sv
rtl/tmw_err_mgr.sv
rtl/tmw_regs.sv
