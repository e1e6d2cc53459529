+incdir+rtl/common
rtl/pkg/cal_pkg.sv
rtl/common/cal_fifo.sv
rtl/common/cal_wrr_arb.sv
rtl/err/cal_err_port.sv
rtl/err/cal_err_contain.sv
rtl/err/cal_err_syn.sv
rtl/err/cal_err_event.sv
rtl/err/cal_err.sv
dv/unit/err/tb_err.sv
