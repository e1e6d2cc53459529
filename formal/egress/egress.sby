# result: bounded, depth 6
[options]
mode bmc
depth 6

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I . cal_pkg.sv cal_ram_1r1w.sv cal_fifo.sv cal_wrr_arb.sv cal_order_egress_queue.sv cal_order_egress_port.sv cal_tx_stall.sv cal_tx.sv egress_harness.sv --top egress_harness
prep -top egress_harness
async2sync

[files]
rtl/common/cal_assert.svh
rtl/pkg/cal_pkg.sv
formal/stubs/cal_ram_1r1w.sv
rtl/common/cal_fifo.sv
rtl/common/cal_wrr_arb.sv
rtl/order/cal_order_egress_queue.sv
rtl/order/cal_order_egress_port.sv
rtl/tx/cal_tx_stall.sv
rtl/tx/cal_tx.sv
formal/egress/egress_harness.sv
