// Calamine-RC root complex top level.
`include "cal_assert.svh"

module cal_top
  import cal_pkg::*;
#(
    parameter build_e Build = DefaultBuild,
    parameter int unsigned CpuIdWidth = 8,
    localparam int unsigned NumPorts = build_ports(Build),
    localparam int unsigned NumChannels = build_channels(Build)
) (
    input logic clk_i,
    input logic rst_ni,

    // ROOT PORT LINKS
    input  tlp_beat_t  [NumPorts-1:0] link_rx_i,
    output tlp_beat_t  [NumPorts-1:0] link_tx_o,
    input  logic       [NumPorts-1:0] link_tx_ready_i,
    input  fc_limit_t  [NumPorts-1:0] link_fc_limit_i,
    output fc_return_t [NumPorts-1:0] link_fc_return_o,
    input  logic       [NumPorts-1:0] link_up_i,
    output logic       [NumPorts-1:0] link_disable_o,

    // HOST MEMORY MASTERS
    output logic      [NumChannels-1:0]                 mem_awvalid_o,
    input  logic      [NumChannels-1:0]                 mem_awready_i,
    output logic      [NumChannels-1:0][MemIdWidth-1:0] mem_awid_o,
    output axi_ax_t   [NumChannels-1:0]                 mem_aw_o,
    output logic      [NumChannels-1:0]                 mem_wvalid_o,
    input  logic      [NumChannels-1:0]                 mem_wready_i,
    output axi_w_t    [NumChannels-1:0]                 mem_w_o,
    input  logic      [NumChannels-1:0]                 mem_bvalid_i,
    output logic      [NumChannels-1:0]                 mem_bready_o,
    input  logic      [NumChannels-1:0][MemIdWidth-1:0] mem_bid_i,
    input  axi_resp_e [NumChannels-1:0]                 mem_bresp_i,
    output logic      [NumChannels-1:0]                 mem_arvalid_o,
    input  logic      [NumChannels-1:0]                 mem_arready_i,
    output logic      [NumChannels-1:0][MemIdWidth-1:0] mem_arid_o,
    output axi_ax_t   [NumChannels-1:0]                 mem_ar_o,
    input  logic      [NumChannels-1:0]                 mem_rvalid_i,
    output logic      [NumChannels-1:0]                 mem_rready_o,
    input  logic      [NumChannels-1:0][MemIdWidth-1:0] mem_rid_i,
    input  axi_r_t    [NumChannels-1:0]                 mem_r_i,

    // CPU SLAVE
    input  logic                       cpu_awvalid_i,
    output logic                       cpu_awready_o,
    input  logic      [CpuIdWidth-1:0] cpu_awid_i,
    input  axi_ax_t                    cpu_aw_i,
    input  logic                       cpu_wvalid_i,
    output logic                       cpu_wready_o,
    input  axi_w_t                     cpu_w_i,
    output logic                       cpu_bvalid_o,
    input  logic                       cpu_bready_i,
    output logic      [CpuIdWidth-1:0] cpu_bid_o,
    output axi_resp_e                  cpu_bresp_o,
    input  logic                       cpu_arvalid_i,
    output logic                       cpu_arready_o,
    input  logic      [CpuIdWidth-1:0] cpu_arid_i,
    input  axi_ax_t                    cpu_ar_i,
    output logic                       cpu_rvalid_o,
    input  logic                       cpu_rready_i,
    output logic      [CpuIdWidth-1:0] cpu_rid_o,
    output axi_r_t                     cpu_r_o,

    // MSI DOORBELL MASTER
    output logic      dbl_awvalid_o,
    input  logic      dbl_awready_i,
    output axi_ax_t   dbl_aw_o,
    output pcie_id_t  dbl_awuser_o,
    output logic      dbl_wvalid_o,
    input  logic      dbl_wready_i,
    output axi_w32_t  dbl_w_o,
    input  logic      dbl_bvalid_i,
    output logic      dbl_bready_o,
    input  axi_resp_e dbl_bresp_i,

    // REGISTERS AND INTERRUPTS
    input  apb_req_t       apb_i,
    output apb_rsp_t       apb_o,
    output logic           irq_error_o,
    output logic           irq_contain_o,
    output logic           irq_event_o,
    output logic     [3:0] intx_o
);

  // RESET
  logic rst_n;

  cal_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // CONFIGURATION AND PORT STATE
  cal_cfg_t                                                  cfg;
  port_ctl_t     [NumPorts-1:0]                              port_ctl;
  regbus_req_t                                               regbus_req;
  regbus_rsp_t                                               cam_regbus_rsp;
  regbus_rsp_t                                               err_regbus_rsp;
  regbus_rsp_t                                               time_regbus_rsp;
  regbus_rsp_t                                               ptm_regbus_rsp;
  cfgbus_req_t                                               cfgbus_req;
  cfgbus_rsp_t                                               cfgbus_rsp;
  logic                                                      tick_250ns;

  // RECEIVE, ROUTE AND ISSUE
  logic          [NumPorts-1:0]                              rx_route_valid;
  logic          [NumPorts-1:0]                              rx_route_ready;
  rx_route_req_t [NumPorts-1:0]                              rx_route_req;
  logic          [NumPorts-1:0]                              route_wb_valid;
  rx_route_wb_t  [NumPorts-1:0]                              route_wb;
  logic          [NumPorts-1:0][                        2:0] rx_head_valid;
  rx_entry_t     [NumPorts-1:0][                        2:0] rx_head;
  logic          [NumPorts-1:0][                        2:0] rx_pop;
  logic          [NumPorts-1:0]                              rx_p_release;
  rx_data_rd_t   [NumPorts-1:0]                              rx_p_rd;
  logic          [NumPorts-1:0][              DataWidth-1:0] rx_p_data;
  rx_cpl_rd_t    [NumPorts-1:0]                              rx_cpl_rd;
  logic          [NumPorts-1:0]                              rx_cpl_pass;
  logic          [NumPorts-1:0][               MaxPorts-1:0] rx_cpl_hold_ports;
  logic          [NumPorts-1:0][               MaxPorts-1:0] rx_cpl_pass_ports;
  logic          [NumPorts-1:0]                              rx_cpl_keep;
  logic          [NumPorts-1:0][              DataWidth-1:0] rx_cpl_data;
  logic          [NumPorts-1:0][                        1:0] rx_cam_inuse;
  err_report_t   [NumPorts-1:0]                              rx_err;
  logic          [NumPorts-1:0]                              rx_syn_valid;
  logic          [NumPorts-1:0]                              rx_syn_ready;
  syn_cpl_t      [NumPorts-1:0]                              rx_syn;

  // DIVIDERS
  logic          [NumPorts-1:0]                              div_valid;
  logic          [NumPorts-1:0][              PageWidth-1:0] div_page;
  logic          [NumPorts-1:0]                              div_chan_valid;
  logic          [NumPorts-1:0][                        2:0] div_chan;
  logic          [NumPorts-1:0]                              div_quot_valid;
  logic          [NumPorts-1:0][              PageWidth-1:0] div_quot;
  logic                                                      ns_div_valid;
  logic          [        63:0]                              ns_div_cycles;
  logic                                                      ns_div_out_valid;
  logic          [        66:0]                              ns_div_ns;

  // PEER CAM
  cam_req_t      [NumPorts-1:0]                              cam_req;
  logic          [NumPorts-1:0]                              cam_gnt;
  cam_rsp_t      [NumPorts-1:0]                              cam_rsp;
  logic                                                      cam_version;

  // HOST WRITES AND MSI
  logic          [NumPorts-1:0]                              host_wr_valid;
  logic          [NumPorts-1:0]                              host_wr_ready;
  host_wr_t      [NumPorts-1:0]                              host_wr;
  rx_data_rd_t   [NumPorts-1:0]                              dwr_data_rd;
  logic          [NumPorts-1:0][              DataWidth-1:0] dwr_data;
  logic          [NumPorts-1:0]                              msi_valid;
  logic          [NumPorts-1:0]                              msi_ready;
  msi_req_t      [NumPorts-1:0]                              msi;
  logic          [NumPorts-1:0][           NumWriteDest-1:0] wr_done;
  err_report_t                                               dwr_err;
  event_t                                                    msi_event;

  // HOST AND PEER READS
  logic          [NumPorts-1:0]                              rd_req_valid;
  logic          [NumPorts-1:0]                              rd_req_ready;
  logic          [NumPorts-1:0]                              rd_req_open;
  rd_req_t       [NumPorts-1:0]                              rd_req;
  logic          [NumPorts-1:0]                              peer_chk_valid;
  logic          [NumPorts-1:0]                              peer_chk_ready;
  peer_cpl_chk_t [NumPorts-1:0]                              peer_chk;
  logic          [NumPorts-1:0]                              peer_rsp_valid;
  peer_cpl_rsp_t [NumPorts-1:0]                              peer_rsp;
  peer_sent_t    [NumPorts-1:0]                              peer_sent;
  peer_push_t    [NumPorts-1:0]                              peer_push;
  peer_cancel_t  [NumPorts-1:0][build_read_slots(Build)-1:0] peer_cancel;
  logic          [NumPorts-1:0]                              drd_push_valid;
  logic          [NumPorts-1:0]                              drd_push_ready;
  egr_beat_t     [NumPorts-1:0]                              drd_push;
  logic                                                      drd_syn_valid;
  logic                                                      drd_syn_ready;
  syn_cpl_t                                                  drd_syn;
  err_report_t                                               drd_err;
  peer_find_t    [NumPorts-1:0]                              peer_find;
  peer_ref_t     [NumPorts-1:0]                              peer_found;
  peer_push_t    [NumPorts-1:0]                              peer_join;

  // CPU PATH
  logic          [NumPorts-1:0]                              cpu_cpl_valid;
  logic          [NumPorts-1:0]                              cpu_cpl_ready;
  egr_beat_t     [NumPorts-1:0]                              cpu_cpl;
  logic                                                      outb_push_valid;
  logic                                                      outb_push_ready;
  logic                                                      outb_push_full;
  egr_beat_t                                                 outb_push;
  err_report_t   [NumPorts-1:0]                              outb_err;
  logic          [NumPorts-1:0][      build_tags(Build)-1:0] outb_live;

  // ORDER, ERRORS AND EGRESS
  err_report_t   [NumPorts-1:0]                              order_err;
  logic          [NumPorts-1:0]                              order_syn_valid;
  logic          [NumPorts-1:0]                              order_syn_ready;
  syn_cpl_t      [NumPorts-1:0]                              order_syn;
  logic          [NumPorts-1:0]                              intx_valid;
  intx_update_t  [NumPorts-1:0]                              intx_update;
  logic          [NumPorts-1:0]                              err_syn_valid;
  logic          [NumPorts-1:0]                              err_syn_ready;
  syn_cpl_t      [NumPorts-1:0]                              err_syn;
  port_event_t   [NumPorts-1:0]                              err_event;
  logic          [NumPorts-1:0][                        2:0] egr_head_valid;
  egr_entry_t    [NumPorts-1:0][                        2:0] egr_head;
  logic          [NumPorts-1:0][                        2:0] egr_pop;
  egr_data_rd_t  [NumPorts-1:0]                              egr_rd;
  logic          [NumPorts-1:0][              DataWidth-1:0] egr_data;
  logic          [NumPorts-1:0]                              tx_stall;
  np_ref_t       [NumPorts-1:0]                              tx_np_head;
  logic          [NumPorts-1:0]                              tx_np_live;
  np_report_t    [NumPorts-1:0]                              tx_np;

  // CONTAINMENT TRACKING
  logic          [MaxPorts-1:0]                              port_down;
  logic          [NumPorts-1:0]                              rx_np_doom;
  logic          [NumPorts-1:0]                              rx_np_skip;
  logic          [NumPorts-1:0]                              rx_np_held;
  logic          [NumPorts-1:0][               MaxPorts-1:0] rx_busy_to;
  logic          [NumPorts-1:0]                              rx_busy;
  rx_cpl_count_t [NumPorts-1:0]                              rx_cpl_count;
  rx_cpl_fence_t [NumPorts-1:0]                              rx_cpl_fence;
  rx_cpl_note_t  [NumPorts-1:0]                              rx_cpl_note;
  logic          [NumPorts-1:0][               MaxPorts-1:0] route_busy_to;
  logic          [NumPorts-1:0][               MaxPorts-1:0] route_take_to;
  logic          [NumPorts-1:0]                              route_take;
  logic          [NumPorts-1:0]                              order_ingress_busy;
  logic          [NumPorts-1:0]                              ingress_busy;
  logic          [NumPorts-1:0]                              egress_busy;
  logic          [NumPorts-1:0]                              tx_busy;
  logic          [NumPorts-1:0]                              drd_busy;
  logic          [NumPorts-1:0]                              outb_busy;

  always_comb begin
    port_down = '0;
    ingress_busy = order_ingress_busy | rx_busy;
    route_take = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      port_down[port] = (port_ctl[port].state != PortNormal);
      ingress_busy = ingress_busy | rx_busy_to[port][NumPorts-1:0] |
          route_busy_to[port][NumPorts-1:0];
      route_take = route_take | route_take_to[port][NumPorts-1:0];
    end
  end

  // PRECISION TIME MEASUREMENT
  logic [63:0] time_cycles;
  logic [TimeEpochWidth-1:0] time_epoch;
  ptm_rx_t [NumPorts-1:0] ptm_rx;
  ptm_tx_t [NumPorts-1:0] ptm_tx;
  logic [NumPorts-1:0] ptm_enable;
  logic ptm_conv_valid;
  logic ptm_conv_ready;
  ptm_conv_req_t ptm_conv;
  ptm_conv_rsp_t ptm_conv_rsp;
  logic [NumPorts-1:0] ptm_push_valid;
  logic [NumPorts-1:0] ptm_push_ready;
  egr_beat_t [NumPorts-1:0] ptm_push;

  // PER-PORT RECEIVE, ROUTE AND TRANSMIT
  for (genvar port = 0; port < NumPorts; port++) begin : gen_port
    cal_rx #(
        .Build    (Build),
        .PortIndex(port)
    ) u_rx (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .link_rx_i       (link_rx_i[port]),
        .link_up_i       (link_up_i[port]),
        .fc_return_o     (link_fc_return_o[port]),
        .cfg_i           (cfg),
        .ctl_i           (port_ctl[port]),
        .route_valid_o   (rx_route_valid[port]),
        .route_ready_i   (rx_route_ready[port]),
        .route_req_o     (rx_route_req[port]),
        .route_wb_valid_i(route_wb_valid[port]),
        .route_wb_i      (route_wb[port]),
        .head_valid_o    (rx_head_valid[port]),
        .head_o          (rx_head[port]),
        .pop_i           (rx_pop[port]),
        .p_release_i     (rx_p_release[port]),
        .p_rd_i          (rx_p_rd[port]),
        .p_data_o        (rx_p_data[port]),
        .cpl_rd_i        (rx_cpl_rd[port]),
        .cpl_data_o      (rx_cpl_data[port]),
        .cam_inuse_o     (rx_cam_inuse[port]),
        .err_o           (rx_err[port]),
        .syn_valid_o     (rx_syn_valid[port]),
        .syn_ready_i     (rx_syn_ready[port]),
        .syn_o           (rx_syn[port]),
        .port_down_i     (port_down),
        .np_held_i       (rx_np_held[port]),
        .np_head_doom_o  (rx_np_doom[port]),
        .np_head_skip_o  (rx_np_skip[port]),
        .busy_to_o       (rx_busy_to[port]),
        .busy_o          (rx_busy[port]),
        .cpl_count_o     (rx_cpl_count[port]),
        .tick_i          (tick_250ns),
        .cpl_fence_o     (rx_cpl_fence[port]),
        .cpl_note_o      (rx_cpl_note[port]),
        .cpl_hold_ports_i(rx_cpl_hold_ports[port]),
        .cpl_pass_ports_i(rx_cpl_pass_ports[port]),
        .cpl_head_keep_i (rx_cpl_keep[port]),
        .cpl_passable_o  (rx_cpl_pass[port]),
        .cycles_i        (time_cycles),
        .epoch_i         (time_epoch),
        .ptm_enable_i    (ptm_enable[port]),
        .ptm_rx_o        (ptm_rx[port])
    );

    cal_route #(
        .Build    (Build),
        .PortIndex(port)
    ) u_route (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .cfg_i           (cfg),
        .ctl_i           (port_ctl[port]),
        .req_valid_i     (rx_route_valid[port]),
        .req_ready_o     (rx_route_ready[port]),
        .req_i           (rx_route_req[port]),
        .wb_valid_o      (route_wb_valid[port]),
        .wb_o            (route_wb[port]),
        .div_valid_o     (div_valid[port]),
        .div_page_o      (div_page[port]),
        .div_chan_valid_i(div_chan_valid[port]),
        .div_chan_i      (div_chan[port]),
        .div_quot_valid_i(div_quot_valid[port]),
        .div_quot_i      (div_quot[port]),
        .cam_req_o       (cam_req[port]),
        .cam_gnt_i       (cam_gnt[port]),
        .cam_rsp_i       (cam_rsp[port]),
        .cam_version_i   (cam_version),
        .port_down_i     (port_down),
        .busy_to_o       (route_busy_to[port]),
        .take_to_o       (route_take_to[port])
    );

    cal_cdiv_chan #(
        .NumChannels(NumChannels)
    ) u_cdiv_chan (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .valid_i     (div_valid[port]),
        .page_i      (div_page[port]),
        .chan_valid_o(div_chan_valid[port]),
        .chan_o      (div_chan[port]),
        .quot_valid_o(div_quot_valid[port]),
        .quot_o      (div_quot[port])
    );

    cal_tx #(
        .Build    (Build),
        .PortIndex(port)
    ) u_tx (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .cfg_i          (cfg),
        .ctl_i          (port_ctl[port]),
        .link_up_i      (link_up_i[port]),
        .fc_limit_i     (link_fc_limit_i[port]),
        .head_valid_i   (egr_head_valid[port]),
        .head_i         (egr_head[port]),
        .pop_o          (egr_pop[port]),
        .peer_cancel_i  (peer_cancel[port]),
        .peer_sent_o    (peer_sent[port]),
        .cpu_live_i     (outb_live[port]),
        .np_head_o      (tx_np_head[port]),
        .np_live_i      (tx_np_live[port]),
        .np_report_o    (tx_np[port]),
        .data_rd_o      (egr_rd[port]),
        .data_i         (egr_data[port]),
        .link_tx_o      (link_tx_o[port]),
        .link_tx_ready_i(link_tx_ready_i[port]),
        .cycles_i       (time_cycles),
        .epoch_i        (time_epoch),
        .ptm_tx_o       (ptm_tx[port]),
        .stall_o        (tx_stall[port]),
        .busy_o         (tx_busy[port])
    );
  end

  // PEER CAM
  cal_p2pcam #(
      .Build(Build)
  ) u_p2pcam (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .req_i    (cam_req),
      .gnt_o    (cam_gnt),
      .rsp_o    (cam_rsp),
      .version_o(cam_version),
      .inuse_i  (rx_cam_inuse),
      .reg_req_i(regbus_req),
      .reg_rsp_o(cam_regbus_rsp)
  );

  // ORDERING AND EGRESS QUEUES
  cal_order #(
      .Build(Build)
  ) u_order (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .ctl_i              (port_ctl),
      .rx_head_valid_i    (rx_head_valid),
      .rx_head_i          (rx_head),
      .rx_pop_o           (rx_pop),
      .rx_p_release_o     (rx_p_release),
      .rx_p_rd_o          (rx_p_rd),
      .rx_p_data_i        (rx_p_data),
      .rx_cpl_rd_o        (rx_cpl_rd),
      .rx_cpl_data_i      (rx_cpl_data),
      .rx_cpl_pass_i      (rx_cpl_pass),
      .rx_cpl_hold_ports_o(rx_cpl_hold_ports),
      .rx_cpl_pass_ports_o(rx_cpl_pass_ports),
      .rx_cpl_keep_o      (rx_cpl_keep),
      .host_wr_valid_o    (host_wr_valid),
      .host_wr_ready_i    (host_wr_ready),
      .host_wr_o          (host_wr),
      .dwr_data_rd_i      (dwr_data_rd),
      .dwr_data_o         (dwr_data),
      .msi_valid_o        (msi_valid),
      .msi_ready_i        (msi_ready),
      .msi_o              (msi),
      .wr_done_i          (wr_done),
      .rd_req_valid_o     (rd_req_valid),
      .rd_req_ready_i     (rd_req_ready),
      .rd_req_open_i      (rd_req_open),
      .rd_req_o           (rd_req),
      .peer_chk_valid_o   (peer_chk_valid),
      .peer_chk_ready_i   (peer_chk_ready),
      .peer_chk_o         (peer_chk),
      .peer_rsp_valid_i   (peer_rsp_valid),
      .peer_rsp_i         (peer_rsp),
      .cpu_cpl_valid_o    (cpu_cpl_valid),
      .cpu_cpl_ready_i    (cpu_cpl_ready),
      .cpu_cpl_o          (cpu_cpl),
      .err_o              (order_err),
      .syn_valid_o        (order_syn_valid),
      .syn_ready_i        (order_syn_ready),
      .syn_o              (order_syn),
      .intx_valid_o       (intx_valid),
      .intx_o             (intx_update),
      .outb_push_valid_i  (outb_push_valid),
      .outb_push_ready_o  (outb_push_ready),
      .outb_push_full_o   (outb_push_full),
      .outb_push_i        (outb_push),
      .drd_push_valid_i   (drd_push_valid),
      .drd_push_ready_o   (drd_push_ready),
      .drd_push_i         (drd_push),
      .err_syn_valid_i    (err_syn_valid),
      .err_syn_ready_o    (err_syn_ready),
      .err_syn_i          (err_syn),
      .egr_head_valid_o   (egr_head_valid),
      .egr_head_o         (egr_head),
      .egr_pop_i          (egr_pop),
      .egr_rd_i           (egr_rd),
      .egr_data_o         (egr_data),
      .rx_np_doom_i       (rx_np_doom),
      .rx_np_skip_i       (rx_np_skip),
      .rx_np_held_o       (rx_np_held),
      .ingress_busy_o     (order_ingress_busy),
      .egress_busy_o      (egress_busy),
      .peer_push_o        (peer_push),
      .peer_find_o        (peer_find),
      .peer_found_i       (peer_found),
      .peer_join_o        (peer_join),
      .ptm_push_valid_i   (ptm_push_valid),
      .ptm_push_ready_o   (ptm_push_ready),
      .ptm_push_i         (ptm_push)
  );

  // HOST WRITES
  cal_dwr #(
      .Build(Build)
  ) u_dwr (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .ctl_i          (port_ctl),
      .host_wr_valid_i(host_wr_valid),
      .host_wr_ready_o(host_wr_ready),
      .host_wr_i      (host_wr),
      .data_rd_o      (dwr_data_rd),
      .data_i         (dwr_data),
      .msi_valid_i    (msi_valid),
      .msi_ready_o    (msi_ready),
      .msi_i          (msi),
      .wr_done_o      (wr_done),
      .mem_awvalid_o  (mem_awvalid_o),
      .mem_awready_i  (mem_awready_i),
      .mem_awid_o     (mem_awid_o),
      .mem_aw_o       (mem_aw_o),
      .mem_wvalid_o   (mem_wvalid_o),
      .mem_wready_i   (mem_wready_i),
      .mem_w_o        (mem_w_o),
      .mem_bvalid_i   (mem_bvalid_i),
      .mem_bready_o   (mem_bready_o),
      .mem_bid_i      (mem_bid_i),
      .mem_bresp_i    (mem_bresp_i),
      .dbl_awvalid_o  (dbl_awvalid_o),
      .dbl_awready_i  (dbl_awready_i),
      .dbl_aw_o       (dbl_aw_o),
      .dbl_awuser_o   (dbl_awuser_o),
      .dbl_wvalid_o   (dbl_wvalid_o),
      .dbl_wready_i   (dbl_wready_i),
      .dbl_w_o        (dbl_w_o),
      .dbl_bvalid_i   (dbl_bvalid_i),
      .dbl_bready_o   (dbl_bready_o),
      .dbl_bresp_i    (dbl_bresp_i),
      .err_o          (dwr_err),
      .msi_event_o    (msi_event)
  );

  // HOST READS
  cal_drd #(
      .Build(Build)
  ) u_drd (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .ctl_i           (port_ctl),
      .tick_i          (tick_250ns),
      .rd_req_valid_i  (rd_req_valid),
      .rd_req_ready_o  (rd_req_ready),
      .rd_req_open_o   (rd_req_open),
      .rd_req_i        (rd_req),
      .peer_chk_valid_i(peer_chk_valid),
      .peer_chk_ready_o(peer_chk_ready),
      .peer_chk_i      (peer_chk),
      .peer_rsp_valid_o(peer_rsp_valid),
      .peer_rsp_o      (peer_rsp),
      .peer_push_i     (peer_push),
      .peer_sent_i     (peer_sent),
      .peer_cancel_o   (peer_cancel),
      .peer_find_i     (peer_find),
      .peer_found_o    (peer_found),
      .peer_join_i     (peer_join),
      .np_head_i       (tx_np_head),
      .np_live_o       (tx_np_live),
      .np_report_i     (tx_np),
      .cpl_count_i     (rx_cpl_count),
      .cpl_fence_i     (rx_cpl_fence),
      .cpl_note_i      (rx_cpl_note),
      .mem_arvalid_o   (mem_arvalid_o),
      .mem_arready_i   (mem_arready_i),
      .mem_arid_o      (mem_arid_o),
      .mem_ar_o        (mem_ar_o),
      .mem_rvalid_i    (mem_rvalid_i),
      .mem_rready_o    (mem_rready_o),
      .mem_rid_i       (mem_rid_i),
      .mem_r_i         (mem_r_i),
      .push_valid_o    (drd_push_valid),
      .push_ready_i    (drd_push_ready),
      .push_o          (drd_push),
      .syn_valid_o     (drd_syn_valid),
      .syn_ready_i     (drd_syn_ready),
      .syn_o           (drd_syn),
      .err_o           (drd_err),
      .port_busy_o     (drd_busy)
  );

  // CPU PATH
  cal_outb #(
      .Build     (Build),
      .CpuIdWidth(CpuIdWidth)
  ) u_outb (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .ctl_i        (port_ctl),
      .tick_i       (tick_250ns),
      .cpu_awvalid_i(cpu_awvalid_i),
      .cpu_awready_o(cpu_awready_o),
      .cpu_awid_i   (cpu_awid_i),
      .cpu_aw_i     (cpu_aw_i),
      .cpu_wvalid_i (cpu_wvalid_i),
      .cpu_wready_o (cpu_wready_o),
      .cpu_w_i      (cpu_w_i),
      .cpu_bvalid_o (cpu_bvalid_o),
      .cpu_bready_i (cpu_bready_i),
      .cpu_bid_o    (cpu_bid_o),
      .cpu_bresp_o  (cpu_bresp_o),
      .cpu_arvalid_i(cpu_arvalid_i),
      .cpu_arready_o(cpu_arready_o),
      .cpu_arid_i   (cpu_arid_i),
      .cpu_ar_i     (cpu_ar_i),
      .cpu_rvalid_o (cpu_rvalid_o),
      .cpu_rready_i (cpu_rready_i),
      .cpu_rid_o    (cpu_rid_o),
      .cpu_r_o      (cpu_r_o),
      .push_valid_o (outb_push_valid),
      .push_ready_i (outb_push_ready),
      .push_full_i  (outb_push_full),
      .push_o       (outb_push),
      .cpl_valid_i  (cpu_cpl_valid),
      .cpl_ready_o  (cpu_cpl_ready),
      .cpl_i        (cpu_cpl),
      .cpl_fence_i  (rx_cpl_fence),
      .cpl_note_i   (rx_cpl_note),
      .tx_np_i      (tx_np),
      .tx_live_o    (outb_live),
      .cfgbus_req_o (cfgbus_req),
      .cfgbus_rsp_i (cfgbus_rsp),
      .err_o        (outb_err),
      .busy_o       (outb_busy)
  );

  // ERRORS AND CONTAINMENT
  cal_err #(
      .Build(Build)
  ) u_err (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .link_up_i        (link_up_i),
      .link_disable_o   (link_disable_o),
      .ctl_o            (port_ctl),
      .rx_err_i         (rx_err),
      .order_err_i      (order_err),
      .dwr_err_i        (dwr_err),
      .drd_err_i        (drd_err),
      .outb_err_i       (outb_err),
      .rx_syn_valid_i   (rx_syn_valid),
      .rx_syn_ready_o   (rx_syn_ready),
      .rx_syn_i         (rx_syn),
      .order_syn_valid_i(order_syn_valid),
      .order_syn_ready_o(order_syn_ready),
      .order_syn_i      (order_syn),
      .drd_syn_valid_i  (drd_syn_valid),
      .drd_syn_ready_o  (drd_syn_ready),
      .drd_syn_i        (drd_syn),
      .syn_valid_o      (err_syn_valid),
      .syn_ready_i      (err_syn_ready),
      .syn_o            (err_syn),
      .intx_valid_i     (intx_valid),
      .intx_i           (intx_update),
      .intx_o           (intx_o),
      .tx_stall_i       (tx_stall),
      .event_o          (err_event),
      .reg_req_i        (regbus_req),
      .reg_rsp_o        (err_regbus_rsp),
      .irq_error_o      (irq_error_o),
      .irq_contain_o    (irq_contain_o),
      .outb_busy_i      (outb_busy),
      .drd_busy_i       (drd_busy),
      .ingress_busy_i   (ingress_busy),
      .egress_busy_i    (egress_busy | tx_busy),
      .route_take_i     (route_take)
  );

  // TIME AND EVENT LOG
  cal_time #(
      .Build(Build)
  ) u_time (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .port_event_i    (err_event),
      .msi_event_i     (msi_event),
      .div_valid_o     (ns_div_valid),
      .div_cycles_o    (ns_div_cycles),
      .div_valid_i     (ns_div_out_valid),
      .div_ns_i        (ns_div_ns),
      .tick_250ns_o    (tick_250ns),
      .cycles_o        (time_cycles),
      .epoch_o         (time_epoch),
      .ptm_conv_valid_i(ptm_conv_valid),
      .ptm_conv_ready_o(ptm_conv_ready),
      .ptm_conv_i      (ptm_conv),
      .ptm_conv_rsp_o  (ptm_conv_rsp),
      .reg_req_i       (regbus_req),
      .reg_rsp_o       (time_regbus_rsp),
      .irq_event_o     (irq_event_o)
  );

  cal_cdiv_ns u_cdiv_ns (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .valid_i (ns_div_valid),
      .cycles_i(ns_div_cycles),
      .valid_o (ns_div_out_valid),
      .ns_o    (ns_div_ns)
  );

  // PTM ROOT
  cal_ptm #(
      .Build(Build)
  ) u_ptm (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .cfg_i(cfg),
      .ctl_i(port_ctl),
      .ptm_rx_i(ptm_rx),
      .ptm_tx_i(ptm_tx),
      .epoch_i(time_epoch),
      .conv_valid_o(ptm_conv_valid),
      .conv_ready_i(ptm_conv_ready),
      .conv_o(ptm_conv),
      .conv_rsp_i(ptm_conv_rsp),
      .push_valid_o(ptm_push_valid),
      .push_ready_i(ptm_push_ready),
      .push_o(ptm_push),
      .enable_o(ptm_enable),
      .reg_req_i(regbus_req),
      .reg_rsp_o(ptm_regbus_rsp)
  );

  // REGISTERS
  cal_regs #(
      .Build(Build)
  ) u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .apb_i       (apb_i),
      .apb_o       (apb_o),
      .cfg_o       (cfg),
      .reg_req_o   (regbus_req),
      .cam_rsp_i   (cam_regbus_rsp),
      .err_rsp_i   (err_regbus_rsp),
      .time_rsp_i  (time_regbus_rsp),
      .ptm_rsp_i   (ptm_regbus_rsp),
      .cfgbus_req_i(cfgbus_req),
      .cfgbus_rsp_o(cfgbus_rsp)
  );

endmodule
