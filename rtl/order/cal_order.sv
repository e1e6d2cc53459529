// Ordering unit: per-port issue logic on the ingress side and the egress queues.
`include "cal_assert.svh"

module cal_order
  import cal_pkg::*;
#(
    parameter build_e Build = BuildLarge,
    localparam int unsigned NumPorts = build_ports(Build)
) (
    input logic clk_i,
    input logic rst_ni,
    input cal_cfg_t cfg_i,
    input port_ctl_t [NumPorts-1:0] ctl_i,
    input logic [NumPorts-1:0][2:0] rx_head_valid_i,
    input rx_entry_t [NumPorts-1:0][2:0] rx_head_i,
    input logic [NumPorts-1:0] rx_np_doom_i,
    input logic [NumPorts-1:0] rx_np_skip_i,
    output logic [NumPorts-1:0] rx_np_held_o,
    output logic [NumPorts-1:0][2:0] rx_pop_o,
    output logic [NumPorts-1:0] rx_p_release_o,
    output rx_data_rd_t [NumPorts-1:0] rx_p_rd_o,
    input logic [NumPorts-1:0][DataWidth-1:0] rx_p_data_i,
    output rx_cpl_rd_t [NumPorts-1:0] rx_cpl_rd_o,
    input logic [NumPorts-1:0][DataWidth-1:0] rx_cpl_data_i,
    input logic [NumPorts-1:0] rx_cpl_pass_i,
    output logic [NumPorts-1:0][MaxPorts-1:0] rx_cpl_hold_ports_o,
    output logic [NumPorts-1:0][MaxPorts-1:0] rx_cpl_pass_ports_o,
    output logic [NumPorts-1:0] rx_cpl_keep_o,
    output logic [NumPorts-1:0] host_wr_valid_o,
    input logic [NumPorts-1:0] host_wr_ready_i,
    output host_wr_t [NumPorts-1:0] host_wr_o,
    input rx_data_rd_t [NumPorts-1:0] dwr_data_rd_i,
    output logic [NumPorts-1:0][DataWidth-1:0] dwr_data_o,
    output logic [NumPorts-1:0] msi_valid_o,
    input logic [NumPorts-1:0] msi_ready_i,
    output msi_req_t [NumPorts-1:0] msi_o,
    input logic [NumPorts-1:0][NumWriteDest-1:0] wr_done_i,
    output logic [NumPorts-1:0] rd_req_valid_o,
    input logic [NumPorts-1:0] rd_req_ready_i,
    input logic [NumPorts-1:0] rd_req_open_i,
    output rd_req_t [NumPorts-1:0] rd_req_o,
    output logic [NumPorts-1:0] peer_chk_valid_o,
    input logic [NumPorts-1:0] peer_chk_ready_i,
    output peer_cpl_chk_t [NumPorts-1:0] peer_chk_o,
    input logic [NumPorts-1:0] peer_rsp_valid_i,
    input peer_cpl_rsp_t [NumPorts-1:0] peer_rsp_i,
    output logic [NumPorts-1:0] cpu_cpl_valid_o,
    input logic [NumPorts-1:0] cpu_cpl_ready_i,
    output egr_beat_t [NumPorts-1:0] cpu_cpl_o,
    output err_report_t [NumPorts-1:0] err_o,
    output logic [NumPorts-1:0] syn_valid_o,
    input logic [NumPorts-1:0] syn_ready_i,
    output syn_cpl_t [NumPorts-1:0] syn_o,
    output logic [NumPorts-1:0] intx_valid_o,
    output intx_update_t [NumPorts-1:0] intx_o,
    input logic outb_push_valid_i,
    output logic outb_push_ready_o,
    output logic outb_push_full_o,
    input egr_beat_t outb_push_i,
    input logic [NumPorts-1:0] drd_push_valid_i,
    output logic [NumPorts-1:0] drd_push_ready_o,
    input egr_beat_t [NumPorts-1:0] drd_push_i,
    input logic [NumPorts-1:0] err_syn_valid_i,
    output logic [NumPorts-1:0] err_syn_ready_o,
    input syn_cpl_t [NumPorts-1:0] err_syn_i,
    input logic [NumPorts-1:0] ptm_push_valid_i,
    output logic [NumPorts-1:0] ptm_push_ready_o,
    input egr_beat_t [NumPorts-1:0] ptm_push_i,
    output logic [NumPorts-1:0][2:0] egr_head_valid_o,
    output egr_entry_t [NumPorts-1:0][2:0] egr_head_o,
    input logic [NumPorts-1:0][2:0] egr_pop_i,
    input egr_data_rd_t [NumPorts-1:0] egr_rd_i,
    output logic [NumPorts-1:0][DataWidth-1:0] egr_data_o,
    output logic [NumPorts-1:0] ingress_busy_o,  // an issue by or to the port is open
    output logic [NumPorts-1:0] egress_busy_o,
    output peer_push_t [NumPorts-1:0] peer_push_o,  // an accepted peer completion starts into egress
    output peer_find_t [NumPorts-1:0] peer_find_o,  // a peer read offered to egress, by requester
    input peer_ref_t [NumPorts-1:0] peer_found_i,
    output peer_push_t [NumPorts-1:0] peer_join_o  // a peer read joins egress, by target
);

  // INGRESS PORTS
  logic [NumPorts-1:0] ing_push_valid;
  logic [NumPorts-1:0] ing_push_ready;
  logic [NumPorts-1:0] ing_push_full;
  egr_beat_t [NumPorts-1:0] ing_push;
  logic [NumPorts-1:0] ing_cpl_park;
  logic [NumPorts-1:0] port_down;
  logic [NumPorts-1:0] ing_busy;
  logic [NumPorts-1:0][NumPorts-1:0] ing_busy_to;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_down
    assign port_down[p] = ctl_i[p].state != PortNormal;
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_ingress
    rx_data_rd_t ingress_p_rd;

    // Host write data reads take the posted RAM first, because cal_dwr cannot wait
    assign rx_p_rd_o[p]  = dwr_data_rd_i[p].en ? dwr_data_rd_i[p] : ingress_p_rd;
    assign dwr_data_o[p] = rx_p_data_i[p];

    cal_order_ingress #(
        .NumPorts (NumPorts),
        .PortIndex(p)
    ) u_ingress (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .msi_base_i      (cfg_i.msi_base),
        .ctl_i           (ctl_i[p]),
        .port_down_i     (port_down),
        .head_valid_i    (rx_head_valid_i[p]),
        .head_i          (rx_head_i[p]),
        .np_doom_i       (rx_np_doom_i[p]),
        .np_skip_i       (rx_np_skip_i[p]),
        .np_held_o       (rx_np_held_o[p]),
        .pop_o           (rx_pop_o[p]),
        .p_rd_o          (ingress_p_rd),
        .dwr_rd_i        (dwr_data_rd_i[p]),
        .p_release_o     (rx_p_release_o[p]),
        .p_data_i        (rx_p_data_i[p]),
        .cpl_rd_o        (rx_cpl_rd_o[p]),
        .cpl_data_i      (rx_cpl_data_i[p]),
        .cpl_pass_i      (rx_cpl_pass_i[p]),
        .cpl_hold_ports_o(rx_cpl_hold_ports_o[p]),
        .cpl_pass_ports_o(rx_cpl_pass_ports_o[p]),
        .cpl_keep_o      (rx_cpl_keep_o[p]),
        .cpl_park_o      (ing_cpl_park[p]),
        .host_wr_valid_o (host_wr_valid_o[p]),
        .host_wr_ready_i (host_wr_ready_i[p]),
        .host_wr_o       (host_wr_o[p]),
        .msi_valid_o     (msi_valid_o[p]),
        .msi_ready_i     (msi_ready_i[p]),
        .msi_o           (msi_o[p]),
        .wr_done_i       (wr_done_i[p]),
        .rd_req_valid_o  (rd_req_valid_o[p]),
        .rd_req_ready_i  (rd_req_ready_i[p]),
        .rd_req_open_i   (rd_req_open_i[p]),
        .rd_req_o        (rd_req_o[p]),
        .peer_chk_valid_o(peer_chk_valid_o[p]),
        .peer_chk_ready_i(peer_chk_ready_i[p]),
        .peer_chk_o      (peer_chk_o[p]),
        .peer_rsp_valid_i(peer_rsp_valid_i[p]),
        .peer_rsp_i      (peer_rsp_i[p]),
        .cpu_cpl_valid_o (cpu_cpl_valid_o[p]),
        .cpu_cpl_ready_i (cpu_cpl_ready_i[p]),
        .cpu_cpl_o       (cpu_cpl_o[p]),
        .push_valid_o    (ing_push_valid[p]),
        .push_ready_i    (ing_push_ready[p]),
        .push_full_i     (ing_push_full[p]),
        .push_o          (ing_push[p]),
        .err_o           (err_o[p]),
        .syn_valid_o     (syn_valid_o[p]),
        .syn_ready_i     (syn_ready_i[p]),
        .syn_o           (syn_o[p]),
        .intx_valid_o    (intx_valid_o[p]),
        .intx_o          (intx_o[p]),
        .busy_o          (ing_busy[p]),
        .busy_to_o       (ing_busy_to[p])
    );
  end

  always_comb begin
    ingress_busy_o = ing_busy;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      ingress_busy_o = ingress_busy_o | ing_busy_to[p];
    end
  end

  // EGRESS QUEUES
  cal_order_egress #(
      .Build(Build)
  ) u_egress (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .ctl_i            (ctl_i),
      .ing_push_valid_i (ing_push_valid),
      .ing_push_ready_o (ing_push_ready),
      .ing_push_full_o  (ing_push_full),
      .ing_push_i       (ing_push),
      .ing_cpl_park_i   (ing_cpl_park),
      .peer_rsp_valid_i (peer_rsp_valid_i),
      .peer_rsp_i       (peer_rsp_i),
      .outb_push_valid_i(outb_push_valid_i),
      .outb_push_ready_o(outb_push_ready_o),
      .outb_push_full_o (outb_push_full_o),
      .outb_push_i      (outb_push_i),
      .drd_push_valid_i (drd_push_valid_i),
      .drd_push_ready_o (drd_push_ready_o),
      .drd_push_i       (drd_push_i),
      .err_syn_valid_i  (err_syn_valid_i),
      .err_syn_ready_o  (err_syn_ready_o),
      .err_syn_i        (err_syn_i),
      .ptm_push_valid_i (ptm_push_valid_i),
      .ptm_push_ready_o (ptm_push_ready_o),
      .ptm_push_i       (ptm_push_i),
      .egr_head_valid_o (egr_head_valid_o),
      .egr_head_o       (egr_head_o),
      .egr_pop_i        (egr_pop_i),
      .egr_rd_i         (egr_rd_i),
      .egr_data_o       (egr_data_o),
      .port_busy_o      (egress_busy_o),
      .peer_push_o      (peer_push_o),
      .peer_find_o      (peer_find_o),
      .peer_found_i     (peer_found_i),
      .peer_join_o      (peer_join_o)
  );

  // ASSERTIONS
  for (genvar p = 0; p < NumPorts; p++) begin : gen_assert
    `CAL_ASSERT(order_push_port, ing_push_valid[p] |-> (32'(ing_push[p].dest_port) < NumPorts))
  end

endmodule
