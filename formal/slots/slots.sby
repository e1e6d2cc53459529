# result: k-induction, depth 3
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I . cal_pkg.sv cal_drd_pkg.sv cal_drd_slots.sv slots_harness.sv --top slots_harness
prep -top slots_harness
async2sync

[files]
rtl/common/cal_assert.svh
rtl/pkg/cal_pkg.sv
rtl/drd/cal_drd_pkg.sv
rtl/drd/cal_drd_slots.sv
formal/slots/slots_harness.sv
