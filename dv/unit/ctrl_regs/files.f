rtl/top/flt_ctrl_regs.sv
dv/unit/ctrl_regs/tb_ctrl_regs.sv
