+incdir+rtl/common
rtl/pkg/cal_pkg.sv
rtl/common/cal_fifo.sv
rtl/order/cal_order_fence.sv
rtl/order/cal_order_issue_push.sv
rtl/order/cal_order_issue_cpl.sv
rtl/order/cal_order_issue_release.sv
rtl/order/cal_order_ingress.sv
dv/unit/order/tb_order.sv
