+incdir+rtl
+incdir+dv/top
dv/ref/tmw_ref_route_pkg.sv
dv/bfm/tb_axi_pkg.sv
dv/ref/tmw_ref_noc_pkg.sv
dv/top/tb_sb_pkg.sv
dv/bfm/tb_axi_master.sv
dv/bfm/tb_axi_slave.sv
dv/bfm/tb_apb_master.sv
dv/top/tb_top.sv
