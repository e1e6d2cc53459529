# result: k-induction, depth 3
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I . cal_pkg.sv cal_rx_pkg.sv cal_fifo.sv cal_route.sv route_harness.sv --top route_harness
prep -top route_harness
async2sync

[files]
rtl/common/cal_assert.svh
rtl/pkg/cal_pkg.sv
rtl/rx/cal_rx_pkg.sv
rtl/common/cal_fifo.sv
rtl/route/cal_route.sv
formal/route/route_harness.sv
