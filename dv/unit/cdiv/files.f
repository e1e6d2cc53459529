+incdir+rtl/common
rtl/cdiv/cal_cdiv_lut_pkg.sv
rtl/cdiv/cal_cdiv_digit_residue.sv
rtl/cdiv/cal_cdiv_rem3_tree.sv
rtl/cdiv/cal_cdiv_div3_scan.sv
rtl/cdiv/cal_cdiv_div3_digits.sv
rtl/cdiv/cal_cdiv_div3_quot_residue.sv
rtl/cdiv/cal_cdiv_chan_rem.sv
rtl/cdiv/cal_cdiv_mul25_low.sv
rtl/cdiv/cal_cdiv_mul25_high.sv
rtl/cdiv/cal_cdiv_chan.sv
rtl/cdiv/cal_cdiv_ns.sv
dv/unit/cdiv/tb_cdiv.sv
