# result: k-induction, depth 6
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I . cal_pkg.sv cal_order_fence.sv fence_harness.sv --top fence_harness
prep -top fence_harness
async2sync

[files]
rtl/common/cal_assert.svh
rtl/pkg/cal_pkg.sv
rtl/order/cal_order_fence.sv
formal/fence/fence_harness.sv
