// Proof harness showing that a port commits nothing after a containment trigger.
module contain_harness
  import cal_pkg::*;
  import cal_rx_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input tlp_beat_t                   link_rx_i,
    input logic                        link_up_i,
    input cal_cfg_t                    cfg_i,
    input logic                        route_ready_i,
    input logic                        route_wb_valid_i,
    input rx_route_wb_t                route_wb_i,
    input logic         [         2:0] pop_i,
    input logic                        p_release_i,
    input logic                        syn_ready_i,
    input logic         [MaxPorts-1:0] port_down_i,
    input logic                        np_held_i,
    input logic                        tx_stall_i,
    input logic                        release_i,
    input logic                        busy_i,
    input logic         [MaxPorts-1:0] cpl_hold_ports_i,
    input logic         [MaxPorts-1:0] cpl_pass_ports_i,
    input logic                        cpl_head_keep_i
);

  localparam int unsigned PortIndex = 0;

  port_ctl_t ctl;
  err_report_t rx_err;
  // Only the commit inside the receive unit is observed
  /* verilator lint_off UNUSEDSIGNAL */
  logic route_valid;
  rx_route_req_t route_req;
  logic [2:0] head_valid;
  rx_entry_t [2:0] head;
  logic [DataWidth-1:0] p_data;
  logic [DataWidth-1:0] cpl_data;
  fc_return_t fc_return;
  logic [1:0] cam_inuse;
  logic syn_valid;
  syn_cpl_t syn;
  logic np_head_doom;
  logic np_head_skip;
  logic [MaxPorts-1:0] busy_to;
  logic rx_busy;
  logic cpl_passable;
  logic link_disable;
  logic link_down;
  logic egress_stall;
  logic contain;
  logic release_pulse;
  err_type_e cause;
  /* verilator lint_on UNUSEDSIGNAL */

  cal_rx #(
      .Build    (BuildSmall),
      .PortIndex(PortIndex)
  ) u_rx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .link_rx_i       (link_rx_i),
      .link_up_i       (link_up_i),
      .fc_return_o     (fc_return),
      .cfg_i           (cfg_i),
      .ctl_i           (ctl),
      .route_valid_o   (route_valid),
      .route_ready_i   (route_ready_i),
      .route_req_o     (route_req),
      .route_wb_valid_i(route_wb_valid_i),
      .route_wb_i      (route_wb_i),
      .head_valid_o    (head_valid),
      .head_o          (head),
      .pop_i           (pop_i),
      .p_release_i     (p_release_i),
      .p_rd_i          ('0),
      .p_data_o        (p_data),
      .cpl_rd_i        ('0),
      .cpl_data_o      (cpl_data),
      .cam_inuse_o     (cam_inuse),
      .err_o           (rx_err),
      .syn_valid_o     (syn_valid),
      .syn_ready_i     (syn_ready_i),
      .syn_o           (syn),
      .port_down_i     (port_down_i),
      .np_held_i       (np_held_i),
      .np_head_doom_o  (np_head_doom),
      .np_head_skip_o  (np_head_skip),
      .cpl_hold_ports_i(cpl_hold_ports_i),
      .cpl_pass_ports_i(cpl_pass_ports_i),
      .cpl_head_keep_i (cpl_head_keep_i),
      .cpl_passable_o  (cpl_passable),
      .busy_to_o       (busy_to),
      .busy_o          (rx_busy)
  );

  cal_err_contain u_contain (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .contain_en_i  (cfg_i.port[PortIndex].contain_en),
      .link_up_i     (link_up_i),
      .rx_err_i      (rx_err),
      .tx_stall_i    (tx_stall_i),
      .release_i     (release_i),
      .busy_i        (busy_i),
      .ctl_o         (ctl),
      .link_disable_o(link_disable),
      .link_down_o   (link_down),
      .egress_stall_o(egress_stall),
      .contain_o     (contain),
      .release_o     (release_pulse),
      .cause_o       (cause)
  );

  // RESET
  // The proof starts in reset, and only this register has an initial value.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // TRIGGER MONITOR
  // Raised by a TLP trigger of the port's enables while the port is normal,
  // lowered only when the port is normal again after a release.
  contain_en_t enable;
  logic trigger;
  logic closed_q;

  assign enable = cfg_i.port[PortIndex].contain_en;

  always_comb begin
    trigger = 1'b0;
    if (rx_err.valid) begin
      unique case (rx_err.err)
        ErrMalformed: trigger = enable.malformed;
        ErrOverflow: trigger = enable.overflow;
        ErrPoisoned: trigger = enable.poisoned;
        ErrSrcValid: trigger = enable.src_valid;
        ErrMsgNonFatal: trigger = enable.err_nonfatal;
        ErrMsgFatal: trigger = enable.err_fatal;
        default: trigger = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q <= 1'b0;
    end else if (trigger && (ctl.state == PortNormal)) begin
      closed_q <= 1'b1;
    end else if (closed_q && (ctl.state == PortNormal) && !ctl.flush) begin
      closed_q <= 1'b0;
    end
  end

  // PROPERTY
  // A closed gate lets nothing in until the port is normal again, and the
  // trigger TLP itself is never committed.
  always_comb begin
    if (rst_ni && !first_q) begin
      assert (!(u_rx.commit && trigger));
      if (closed_q) begin
        assert (!u_rx.commit);
        assert (!u_rx.sop_alloc);
      end
    end
  end

  // Back to normal only from drained
  port_state_e state_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_past_q <= PortNormal;
    end else begin
      state_past_q <= ctl.state;
    end
  end

  logic release_past_q;
  logic disable_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_past_q <= 1'b0;
      disable_past_q <= 1'b0;
    end else begin
      release_past_q <= release_i;
      disable_past_q <= link_disable;
    end
  end

  always_comb begin
    if (rst_ni && !first_q && (ctl.state == PortNormal)) begin
      assert ((state_past_q == PortNormal) || (state_past_q == PortDrained));
      if (state_past_q == PortDrained) begin
        assert (release_past_q || !disable_past_q);
      end
    end
  end

  // INDUCTION STRENGTHENING
  always_comb begin
    if (rst_ni && !first_q) begin
      if (closed_q) begin
        assert ((ctl.state != PortNormal) || (state_past_q == PortDrained));
      end
      if ((ctl.state == PortNormal) && (state_past_q != PortNormal)) begin
        assert (!u_rx.advertised_q);
      end
      if ((ctl.state != PortNormal) && !ctl.flush) begin
        assert (!u_rx.cur_alloc_q);
      end
      if (u_rx.cur_alloc_q) begin
        assert (u_rx.cur_live_q && !u_rx.cur_overflow_q);
        assert (u_rx.cur_info_q.queued && !u_rx.cur_info_q.malformed);
        assert (!u_rx.cur_info_q.poisoned && !u_rx.cur_info_q.src_invalid);
        assert (!u_rx.cur_info_q.msg_report);
      end
      if (u_rx.beat_valid_q && u_rx.beat_payload_q.sop) begin
        assert (!(u_rx.parse_q.queued && u_rx.parse_q.msg_report));
      end
    end
  end

endmodule
