+incdir+rtl/common
rtl/pkg/cal_pkg.sv
rtl/common/cal_fifo.sv
rtl/common/cal_wrr_arb.sv
rtl/common/cal_ram_1r1w.sv
rtl/common/cal_ram_1r1w_stream.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/drd/cal_drd_pkg.sv
rtl/drd/cal_drd_slots.sv
rtl/drd/cal_drd_reader.sv
rtl/drd/cal_drd_chan.sv
rtl/drd/cal_drd_stage.sv
rtl/drd/cal_drd_xbar.sv
rtl/drd/cal_drd.sv
dv/unit/drd/tb_drd.sv
