+incdir+rtl/common
rtl/pkg/cal_pkg.sv
rtl/common/cal_fifo.sv
rtl/common/cal_skid.sv
rtl/common/cal_wrr_arb.sv
rtl/dwr/cal_dwr_stream.sv
rtl/dwr/cal_dwr_chan.sv
rtl/dwr/cal_dwr_bell.sv
rtl/dwr/cal_dwr.sv
dv/unit/dwr/tb_dwr.sv
