dv/unit/regs/tb_regs_header.sv
