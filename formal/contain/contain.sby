# result: k-induction, depth 3
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I . cal_pkg.sv cal_rx_pkg.sv cal_ram_1r1w.sv cal_ram_1r1w_stream.sv cal_fifo.sv cal_rx_parse.sv cal_rx_hdrq.sv cal_rx_beat_list.sv cal_rx_cplq.sv cal_rx_syn.sv cal_rx_credit.sv cal_rx_fence.sv cal_rx.sv cal_err_contain.sv contain_harness.sv --top contain_harness --blackboxed-module cal_rx_hdrq --blackboxed-module cal_rx_cplq --blackboxed-module cal_rx_beat_list --blackboxed-module cal_ram_1r1w_stream
hierarchy -top contain_harness
cutpoint -blackbox
prep -top contain_harness
async2sync

[files]
rtl/common/cal_assert.svh
rtl/pkg/cal_pkg.sv
rtl/rx/cal_rx_pkg.sv
formal/stubs/cal_ram_1r1w.sv
rtl/common/cal_ram_1r1w_stream.sv
rtl/common/cal_fifo.sv
rtl/rx/cal_rx_parse.sv
rtl/rx/cal_rx_hdrq.sv
rtl/rx/cal_rx_beat_list.sv
rtl/rx/cal_rx_cplq.sv
rtl/rx/cal_rx_syn.sv
rtl/rx/cal_rx_credit.sv
rtl/rx/cal_rx_fence.sv
rtl/rx/cal_rx.sv
rtl/err/cal_err_contain.sv
formal/contain/contain_harness.sv
