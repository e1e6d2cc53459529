+incdir+rtl/common
rtl/pkg/cal_pkg.sv
rtl/regs/cal_regs_type1.sv
rtl/regs/cal_regs.sv
dv/unit/regs/tb_regs.sv
