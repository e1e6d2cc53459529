+incdir+rtl/common
rtl/pkg/cal_pkg.sv
rtl/common/cal_fifo.sv
rtl/common/cal_ram_1r1w.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/outb/cal_outb_pkg.sv
rtl/outb/cal_outb_decode.sv
rtl/outb/cal_outb_idorder.sv
rtl/outb/cal_outb_pick.sv
rtl/outb/cal_outb_fence.sv
rtl/outb/cal_outb_porder.sv
rtl/outb/cal_outb_cpl.sv
rtl/outb/cal_outb_rdtxn.sv
rtl/outb/cal_outb_timer.sv
rtl/outb/cal_outb_port.sv
rtl/outb/cal_outb_rd.sv
rtl/outb/cal_outb_wseg.sv
rtl/outb/cal_outb_wr.sv
rtl/outb/cal_outb.sv
dv/unit/outb/tb_outb.sv
