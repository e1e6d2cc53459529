[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I . cal_cdiv_lut_pkg.sv cal_cdiv_digit_residue.sv cal_cdiv_rem3_tree.sv cal_cdiv_div3_scan.sv cal_cdiv_div3_digits.sv cal_cdiv_div3_quot_residue.sv cal_cdiv_div3_core.sv cal_cdiv_chan_rem.sv cal_cdiv_chan_core.sv cal_cdiv_mul25_low.sv cal_cdiv_mul25_high.sv cal_cdiv_ns_core.sv cal_cdiv_chan.sv pipe_cdiv_chan.sv --top pipe_cdiv_chan -G NumChannels=6
prep -flatten -top pipe_cdiv_chan
memory_map
opt -fast

[files]
rtl/common/cal_assert.svh
rtl/cdiv/cal_cdiv_lut_pkg.sv
rtl/cdiv/cal_cdiv_digit_residue.sv
rtl/cdiv/cal_cdiv_rem3_tree.sv
rtl/cdiv/cal_cdiv_div3_scan.sv
rtl/cdiv/cal_cdiv_div3_digits.sv
rtl/cdiv/cal_cdiv_div3_quot_residue.sv
rtl/cdiv/cal_cdiv_div3_core.sv
rtl/cdiv/cal_cdiv_chan_rem.sv
rtl/cdiv/cal_cdiv_chan_core.sv
rtl/cdiv/cal_cdiv_mul25_low.sv
rtl/cdiv/cal_cdiv_mul25_high.sv
rtl/cdiv/cal_cdiv_ns_core.sv
rtl/cdiv/cal_cdiv_chan.sv
formal/eqy/pipe_cdiv_chan.sv
