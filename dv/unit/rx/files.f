+incdir+rtl/common
rtl/pkg/cal_pkg.sv
rtl/rx/cal_rx_pkg.sv
rtl/common/cal_fifo.sv
rtl/common/cal_ram_1r1w.sv
rtl/common/cal_ram_1r1w_stream.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/cdiv/cal_cdiv_lut_pkg.sv
rtl/cdiv/cal_cdiv_digit_residue.sv
rtl/cdiv/cal_cdiv_rem3_tree.sv
rtl/cdiv/cal_cdiv_div3_scan.sv
rtl/cdiv/cal_cdiv_div3_digits.sv
rtl/cdiv/cal_cdiv_div3_quot_residue.sv
rtl/cdiv/cal_cdiv_chan_rem.sv
rtl/cdiv/cal_cdiv_chan.sv
rtl/rx/cal_rx_parse.sv
rtl/rx/cal_rx_hdrq.sv
rtl/rx/cal_rx_beat_list.sv
rtl/rx/cal_rx_cplq.sv
rtl/rx/cal_rx_syn.sv
rtl/rx/cal_rx_credit.sv
rtl/rx/cal_rx_fence.sv
rtl/rx/cal_rx.sv
rtl/route/cal_route.sv
dv/unit/rx/tb_rx.sv
