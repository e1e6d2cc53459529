# result: k-induction, depth 3
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I . cal_pkg.sv cal_outb_pkg.sv cal_ram_1r1w.sv cal_fifo.sv cal_outb_fence.sv cal_outb_pick.sv cal_outb_cpl.sv cal_outb_rdtxn.sv cal_outb_timer.sv cal_outb_port.sv tags_harness.sv --top tags_harness --blackboxed-module cal_outb_rdtxn
hierarchy -top tags_harness
cutpoint -blackbox
prep -top tags_harness
async2sync

[files]
rtl/common/cal_assert.svh
rtl/pkg/cal_pkg.sv
rtl/outb/cal_outb_pkg.sv
formal/stubs/cal_ram_1r1w.sv
rtl/common/cal_fifo.sv
rtl/outb/cal_outb_fence.sv
rtl/outb/cal_outb_pick.sv
rtl/outb/cal_outb_cpl.sv
rtl/outb/cal_outb_rdtxn.sv
rtl/outb/cal_outb_timer.sv
rtl/outb/cal_outb_port.sv
formal/tags/tags_harness.sv
