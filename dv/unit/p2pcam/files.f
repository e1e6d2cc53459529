+incdir+rtl/common
rtl/pkg/cal_pkg.sv
rtl/p2pcam/cal_p2pcam.sv
dv/unit/p2pcam/tb_p2pcam.sv
