+incdir+rtl/common
rtl/pkg/cal_pkg.sv
rtl/rx/cal_rx_pkg.sv
rtl/common/cal_fifo.sv
rtl/common/cal_skid.sv
rtl/common/cal_rst_sync.sv
rtl/common/cal_wrr_arb.sv
rtl/common/cal_ram_1r1w.sv
rtl/common/cal_ram_1r1w_stream.sv
rtl/common/cal_ram_1rw.sv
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
rtl/rx/cal_rx_parse.sv
rtl/rx/cal_rx_hdrq.sv
rtl/rx/cal_rx_beat_list.sv
rtl/rx/cal_rx_cplq.sv
rtl/rx/cal_rx_syn.sv
rtl/rx/cal_rx_credit.sv
rtl/rx/cal_rx_fence.sv
rtl/rx/cal_rx.sv
rtl/route/cal_route.sv
rtl/p2pcam/cal_p2pcam.sv
rtl/order/cal_order_fence.sv
rtl/order/cal_order_issue_push.sv
rtl/order/cal_order_issue_cpl.sv
rtl/order/cal_order_issue_park.sv
rtl/order/cal_order_issue_release.sv
rtl/order/cal_order_ingress.sv
rtl/order/cal_order_egress_queue.sv
rtl/order/cal_order_egress_port.sv
rtl/order/cal_order_egress.sv
rtl/order/cal_order.sv
rtl/tx/cal_tx_stall.sv
rtl/tx/cal_tx.sv
rtl/dwr/cal_dwr_stream.sv
rtl/dwr/cal_dwr_chan.sv
rtl/dwr/cal_dwr_bell.sv
rtl/dwr/cal_dwr.sv
rtl/drd/cal_drd_pkg.sv
rtl/drd/cal_drd_slots.sv
rtl/drd/cal_drd_reader.sv
rtl/drd/cal_drd_chan.sv
rtl/drd/cal_drd_stage.sv
rtl/drd/cal_drd_xbar.sv
rtl/drd/cal_drd.sv
rtl/outb/cal_outb_pkg.sv
rtl/outb/cal_outb_decode.sv
rtl/outb/cal_outb_idorder.sv
rtl/outb/cal_outb_pick.sv
rtl/outb/cal_outb_fence.sv
rtl/outb/cal_outb_porder.sv
rtl/outb/cal_outb_cpl.sv
rtl/outb/cal_outb_rdtxn.sv
rtl/outb/cal_outb_timer.sv
rtl/outb/cal_outb_port.sv
rtl/outb/cal_outb_rd.sv
rtl/outb/cal_outb_wseg.sv
rtl/outb/cal_outb_wr.sv
rtl/outb/cal_outb.sv
rtl/err/cal_err_contain.sv
rtl/err/cal_err_port.sv
rtl/err/cal_err_event.sv
rtl/err/cal_err_syn.sv
rtl/err/cal_err.sv
rtl/time/cal_time_log_arb.sv
rtl/time/cal_time_log.sv
rtl/time/cal_time.sv
rtl/ptm/cal_ptm_port.sv
rtl/ptm/cal_ptm.sv
rtl/regs/cal_regs_type1.sv
rtl/regs/cal_regs.sv
rtl/cal_top.sv
