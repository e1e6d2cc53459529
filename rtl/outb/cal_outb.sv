// CPU path: AXI slave for MMIO and ECAM, configuration and memory TLPs, completions and timeouts.
`include "cal_assert.svh"

module cal_outb
  import cal_pkg::*;
  import cal_outb_pkg::*;
#(
    parameter build_e Build = BuildLarge,
    parameter int unsigned CpuIdWidth = 8,
    parameter int unsigned NumPorts = build_ports(Build),
    parameter int unsigned NumSlots = build_tags(Build),
    parameter int unsigned PortTxns = port_rd_txns(NumSlots),
    parameter int unsigned PortWrites = port_cfg_writes(NumSlots)
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  cal_cfg_t                                     cfg_i,
    input  port_ctl_t     [  NumPorts-1:0]               ctl_i,
    input  logic                                         tick_i,
    input  logic                                         cpu_awvalid_i,
    output logic                                         cpu_awready_o,
    input  logic          [CpuIdWidth-1:0]               cpu_awid_i,
    input  axi_ax_t                                      cpu_aw_i,
    input  logic                                         cpu_wvalid_i,
    output logic                                         cpu_wready_o,
    input  axi_w_t                                       cpu_w_i,
    output logic                                         cpu_bvalid_o,
    input  logic                                         cpu_bready_i,
    output logic          [CpuIdWidth-1:0]               cpu_bid_o,
    output axi_resp_e                                    cpu_bresp_o,
    input  logic                                         cpu_arvalid_i,
    output logic                                         cpu_arready_o,
    input  logic          [CpuIdWidth-1:0]               cpu_arid_i,
    input  axi_ax_t                                      cpu_ar_i,
    output logic                                         cpu_rvalid_o,
    input  logic                                         cpu_rready_i,
    output logic          [CpuIdWidth-1:0]               cpu_rid_o,
    output axi_r_t                                       cpu_r_o,
    output logic                                         push_valid_o,
    input  logic                                         push_ready_i,
    input  logic                                         push_full_i,
    output egr_beat_t                                    push_o,
    input  logic          [  NumPorts-1:0]               cpl_valid_i,
    output logic          [  NumPorts-1:0]               cpl_ready_o,
    input  egr_beat_t     [  NumPorts-1:0]               cpl_i,
    input  rx_cpl_fence_t [  NumPorts-1:0]               cpl_fence_i,
    input  rx_cpl_note_t  [  NumPorts-1:0]               cpl_note_i,
    input  np_report_t    [  NumPorts-1:0]               tx_np_i,
    output logic          [  NumPorts-1:0][NumSlots-1:0] tx_live_o,
    output cfgbus_req_t                                  cfgbus_req_o,
    input  cfgbus_rsp_t                                  cfgbus_rsp_i,
    output err_report_t   [  NumPorts-1:0]               err_o,
    output logic          [  NumPorts-1:0]               busy_o
);

  localparam int unsigned PortSelWidth = (NumPorts > 1) ? $clog2(NumPorts) : 1;

  // The small build reads only the low bits of a port number
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PortSelWidth-1:0] psel(logic [PortIdxWidth-1:0] port);
    return PortSelWidth'(port);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned SlotWidth = $clog2(NumSlots);
  localparam int unsigned RamAddrWidth = $clog2(NumSlots * ChunkRows);
  localparam int unsigned RdTxns = rd_txns(NumPorts, PortTxns);
  localparam int unsigned NumSources = NumPorts + 1;
  localparam int unsigned SourceWidth = $clog2(NumSources);
  localparam int unsigned PostedSource = NumPorts;

  // PORT STATE
  logic [NumPorts-1:0] port_normal;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      port_normal[p] = (ctl_i[p].state == PortNormal) && !ctl_i[p].flush;
    end
  end

  // TICK COUNT AND QUARANTINE EPOCHS
  // An epoch lasts one timeout period. A tag value quarantined in one epoch is released
  // when the epoch after next begins, so it stays out of use for one to two periods.
  logic [TickWidth-1:0] tick_count_q;
  logic [TimeoutWidth-1:0] epoch_count_q;
  logic epoch_bank_q;
  logic epoch_flip;

  assign epoch_flip = tick_i && ((epoch_count_q + 1'b1) >= cfg_i.cpl_timeout);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_count_q  <= '0;
      epoch_count_q <= '0;
      epoch_bank_q  <= 1'b0;
    end else if (tick_i) begin
      tick_count_q <= tick_count_q + 1'b1;
      if (epoch_flip) begin
        epoch_count_q <= '0;
        epoch_bank_q  <= !epoch_bank_q;
      end else begin
        epoch_count_q <= epoch_count_q + 1'b1;
      end
    end
  end

  // COMPLETION FENCES
  logic [NumPorts-1:0][CplFenceTicks-1:0] fence_done;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      fence_done[p] = cpl_fence_i[p].done;
    end
  end

  // COMPLETION NOTES
  // A CPU completion is counted from its commit to its first beat here, so the
  // notes of completions leaving the receive queue and the requester IDs,
  // already matched in cpu, are not read.
  logic [NumPorts-1:0] received_q;
  logic [NumPorts-1:0][7:0] received_tag_q;
  /* verilator lint_off UNUSEDSIGNAL */
  rx_cpl_note_t [NumPorts-1:0] cpl_note_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cpl_note_unused = cpl_note_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      received_q <= '0;
      received_tag_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        received_q[p] <= cpl_note_i[p].received.valid && cpl_note_i[p].received.cpu;
        received_tag_q[p] <= cpl_note_i[p].received.tag;
      end
    end
  end

  // PORT SIGNALS
  logic [NumPorts-1:0] rd_push;
  logic [CpuIdWidth-1:0] rd_push_id;
  cpu_rd_t rd_req;
  logic [NumPorts-1:0] rd_room;
  logic [NumPorts-1:0][TxnIdxWidth-1:0] rd_alloc_txn;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RdTxns-1:0] rd_has_pred;  // the immediate answers' part is read inside cal_outb_rd
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumPorts-1:0] offer_valid;
  r_offer_t [NumPorts-1:0] offer;
  logic [NumPorts-1:0][CpuIdWidth-1:0] offer_id;
  logic [NumPorts-1:0] offer_take;
  logic [NumPorts-1:0] inflight;
  logic [LocalIdxWidth-1:0] inflight_idx;
  r_done_t [NumPorts-1:0] r_done;
  logic [NumPorts-1:0] cw_push;
  treq_t cw_req;
  logic [NumPorts-1:0] cw_full;
  logic [NumPorts-1:0] cw_pop;
  logic [NumPorts-1:0] issue_valid;
  tlp_hdr_t [NumPorts-1:0] issue_hdr;
  logic [NumPorts-1:0] issue_write;
  logic [NumPorts-1:0][31:0] issue_wdata;
  logic [NumPorts-1:0][SlotWidth-1:0] issue_slot;
  logic [NumPorts-1:0] issue_grant;
  logic [NumPorts-1:0] ram_re;
  logic [RamAddrWidth-1:0] ram_raddr;
  logic [NumPorts-1:0][DataWidth-1:0] ram_rdata;
  logic [NumPorts-1:0] wdone_valid;
  logic [NumPorts-1:0][TxnIdxWidth-1:0] wdone_txn;
  axi_resp_e [NumPorts-1:0] wdone_resp;
  logic [NumPorts-1:0] wdone_ack;
  logic [AheadWidth-1:0] rd_push_ahead;
  logic [AheadWidth-1:0] cw_ahead;
  logic [NumPorts-1:0] posted_done;
  logic [NumPorts-1:0][AheadWidth-1:0] rd_ahead;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    cal_outb_port #(
        .PortIndex (p),
        .NumSlots  (NumSlots),
        .NumTxns   (PortTxns),
        .TxnBase   (p * PortTxns),
        .CpuIdWidth(CpuIdWidth)
    ) u_port (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .normal_i       (port_normal[p]),
        .pri_bus_i      (cfg_i.port[p].pri_bus),
        .tick_count_i   (tick_count_q),
        .timeout_i      (cfg_i.cpl_timeout),
        .epoch_flip_i   (epoch_flip),
        .epoch_bank_i   (epoch_bank_q),
        .tick_i         (tick_i),
        .fence_done_i   (fence_done[p]),
        .received_i     (received_q[p]),
        .received_tag_i (received_tag_q[p]),
        .rd_push_i      (rd_push[p]),
        .rd_push_id_i   (rd_push_id),
        .rd_req_i       (rd_req),
        .rd_push_ahead_i(rd_push_ahead),
        .rd_room_o      (rd_room[p]),
        .rd_alloc_txn_o (rd_alloc_txn[p]),
        .rd_has_pred_i  (rd_has_pred[p*PortTxns+:PortTxns]),
        .offer_valid_o  (offer_valid[p]),
        .offer_o        (offer[p]),
        .offer_id_o     (offer_id[p]),
        .offer_take_i   (offer_take[p]),
        .inflight_i     (inflight[p]),
        .inflight_idx_i (inflight_idx),
        .r_done_i       (r_done[p]),
        .ram_re_i       (ram_re[p]),
        .ram_raddr_i    (ram_raddr),
        .ram_rdata_o    (ram_rdata[p]),
        .cw_push_i      (cw_push[p]),
        .cw_req_i       (cw_req),
        .cw_ahead_i     (cw_ahead),
        .cw_full_o      (cw_full[p]),
        .cw_pop_o       (cw_pop[p]),
        .wdone_valid_o  (wdone_valid[p]),
        .wdone_txn_o    (wdone_txn[p]),
        .wdone_resp_o   (wdone_resp[p]),
        .wdone_ack_i    (wdone_ack[p]),
        .posted_done_i  (posted_done[p]),
        .issue_valid_o  (issue_valid[p]),
        .issue_hdr_o    (issue_hdr[p]),
        .issue_write_o  (issue_write[p]),
        .issue_wdata_o  (issue_wdata[p]),
        .issue_slot_o   (issue_slot[p]),
        .issue_grant_i  (issue_grant[p]),
        .np_i           (tx_np_i[p]),
        .live_o         (tx_live_o[p]),
        .cpl_valid_i    (cpl_valid_i[p]),
        .cpl_ready_o    (cpl_ready_o[p]),
        .cpl_i          (cpl_i[p]),
        .err_o          (err_o[p]),
        .busy_o         (busy_o[p])
    );
  end

  // READS
  logic rd_cfg_valid;
  cfgbus_req_t rd_cfg_req;
  logic rd_cfg_grant;

  cal_outb_rd #(
      .NumPorts  (NumPorts),
      .NumSlots  (NumSlots),
      .PortTxns  (PortTxns),
      .CpuIdWidth(CpuIdWidth)
  ) u_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .port_normal_i  (port_normal),
      .cpu_arvalid_i  (cpu_arvalid_i),
      .cpu_arready_o  (cpu_arready_o),
      .cpu_arid_i     (cpu_arid_i),
      .cpu_ar_i       (cpu_ar_i),
      .cpu_rvalid_o   (cpu_rvalid_o),
      .cpu_rready_i   (cpu_rready_i),
      .cpu_rid_o      (cpu_rid_o),
      .cpu_r_o        (cpu_r_o),
      .cfg_req_valid_o(rd_cfg_valid),
      .cfg_req_o      (rd_cfg_req),
      .cfg_grant_i    (rd_cfg_grant),
      .cfgbus_rsp_i   (cfgbus_rsp_i),
      .rd_push_o      (rd_push),
      .rd_push_id_o   (rd_push_id),
      .rd_req_o       (rd_req),
      .rd_push_ahead_o(rd_push_ahead),
      .rd_room_i      (rd_room),
      .rd_alloc_txn_i (rd_alloc_txn),
      .has_pred_o     (rd_has_pred),
      .offer_valid_i  (offer_valid),
      .offer_i        (offer),
      .offer_id_i     (offer_id),
      .offer_take_o   (offer_take),
      .inflight_o     (inflight),
      .inflight_idx_o (inflight_idx),
      .r_done_o       (r_done),
      .ram_re_o       (ram_re),
      .ram_raddr_o    (ram_raddr),
      .ram_rdata_i    (ram_rdata),
      .posted_done_i  (posted_done),
      .rd_ahead_i     (rd_ahead)
  );

  // WRITES
  logic wr_cfg_valid;
  cfgbus_req_t wr_cfg_req;
  logic wr_cfg_grant;
  logic wdone_sel_valid;
  logic [TxnIdxWidth-1:0] wdone_sel_txn;
  axi_resp_e wdone_sel_resp;
  logic posted_valid;
  egr_beat_t posted_beat;
  logic posted_grant;
  logic posted_sent;
  logic posted_start_sent;
  logic posted_bounce;
  logic posted_other;

  cal_outb_wr #(
      .NumPorts  (NumPorts),
      .CpuIdWidth(CpuIdWidth),
      .PortWrites(PortWrites)
  ) u_wr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg_i),
      .port_normal_i      (port_normal),
      .cpu_awvalid_i      (cpu_awvalid_i),
      .cpu_awready_o      (cpu_awready_o),
      .cpu_awid_i         (cpu_awid_i),
      .cpu_aw_i           (cpu_aw_i),
      .cpu_wvalid_i       (cpu_wvalid_i),
      .cpu_wready_o       (cpu_wready_o),
      .cpu_w_i            (cpu_w_i),
      .cpu_bvalid_o       (cpu_bvalid_o),
      .cpu_bready_i       (cpu_bready_i),
      .cpu_bid_o          (cpu_bid_o),
      .cpu_bresp_o        (cpu_bresp_o),
      .cfg_req_valid_o    (wr_cfg_valid),
      .cfg_req_o          (wr_cfg_req),
      .cfg_grant_i        (wr_cfg_grant),
      .cw_push_o          (cw_push),
      .cw_req_o           (cw_req),
      .cw_ahead_o         (cw_ahead),
      .cw_full_i          (cw_full),
      .cw_pop_i           (cw_pop),
      .wdone_valid_i      (wdone_sel_valid),
      .wdone_txn_i        (wdone_sel_txn),
      .wdone_resp_i       (wdone_sel_resp),
      .push_valid_o       (posted_valid),
      .push_o             (posted_beat),
      .push_ready_i       (posted_grant),
      .posted_sent_i      (posted_sent),
      .posted_start_sent_i(posted_start_sent),
      .posted_bounce_i    (posted_bounce),
      .posted_other_o     (posted_other),
      .posted_done_o      (posted_done),
      .rd_ahead_o         (rd_ahead)
  );

  // CONFIGURATION WRITE ANSWERS
  always_comb begin
    wdone_sel_valid = 1'b0;
    wdone_sel_txn = '0;
    wdone_sel_resp = AxiRespOkay;
    wdone_ack = '0;
    for (int p = NumPorts - 1; p >= 0; p--) begin
      if (wdone_valid[p]) begin
        wdone_sel_valid = 1'b1;
        wdone_sel_txn = wdone_txn[p];
        wdone_sel_resp = wdone_resp[p];
        wdone_ack = '0;
        wdone_ack[p] = 1'b1;
      end
    end
  end

  // ROOT PORT HEADER BUS
  // The request is registered, so read data returns two cycles after the grant.
  cfgbus_req_t cfgbus_req_q;

  assign wr_cfg_grant = wr_cfg_valid;
  assign rd_cfg_grant = rd_cfg_valid && !wr_cfg_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfgbus_req_q <= '0;
    end else if (wr_cfg_grant) begin
      cfgbus_req_q <= wr_cfg_req;
    end else if (rd_cfg_grant) begin
      cfgbus_req_q <= rd_cfg_req;
    end else begin
      cfgbus_req_q <= '0;
    end
  end

  assign cfgbus_req_o = cfgbus_req_q;

  // EGRESS PUSH
  // A start beat that does not fit its egress port is handed back when other TLPs wait, so
  // that one port's credits hold no other port. A posted one goes back to the write
  // segmenter, and a tagged one is parked beside its port and offered again in its place.
  logic out_valid_q;
  egr_beat_t out_q;
  logic out_tagged_q;
  logic [PortIdxWidth-1:0] out_port_q;
  logic [SlotWidth-1:0] out_slot_q;
  logic locked_q;
  logic [SourceWidth-1:0] push_rr_q;
  logic out_load;
  logic out_start_posted;
  logic out_unfit;
  logic tagged_bounce;
  logic push_bounce;
  logic locked;
  logic [NumPorts-1:0] port_req;
  logic [NumPorts-1:0] out_port_mask;
  logic [NumSources-1:0] push_req;
  logic grant_valid;
  logic [SourceWidth-1:0] grant_idx;
  logic [PortIdxWidth-1:0] grant_port;
  logic [NumPorts-1:0] tagged_grant;

  // PARKED REQUESTS
  logic [NumPorts-1:0] park_valid_q;
  parked_t [NumPorts-1:0] park_q;
  parked_t park_new;

  always_comb begin
    out_port_mask = '0;
    out_port_mask[psel(out_port_q)] = out_valid_q && out_tagged_q;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      port_req[p] = park_valid_q[p] || issue_valid[p];
    end
  end

  assign out_start_posted = out_valid_q && !out_tagged_q && out_q.sop;
  assign out_unfit = out_valid_q && out_q.sop && push_full_i;
  assign posted_bounce = out_unfit && !out_tagged_q && ((port_req != '0) || posted_other);
  assign tagged_bounce = out_unfit && out_tagged_q &&
      (((port_req & ~out_port_mask) != '0) || posted_valid);
  assign push_bounce = posted_bounce || tagged_bounce;
  assign out_load = !out_valid_q || push_ready_i || push_bounce;
  assign locked = locked_q && !push_bounce;

  always_comb begin
    logic [SourceWidth-1:0] src;
    push_req = {posted_valid && !posted_bounce, port_req & ~(tagged_bounce ? out_port_mask : '0)};
    grant_valid = 1'b0;
    grant_idx = '0;
    src = '0;
    if (locked) begin
      grant_valid = posted_valid;
      grant_idx   = SourceWidth'(PostedSource);
    end else begin
      for (int unsigned k = 1; k <= NumSources; k++) begin
        src = SourceWidth'((32'(push_rr_q) + k) % NumSources);
        if (!grant_valid && push_req[src]) begin
          grant_valid = 1'b1;
          grant_idx   = src;
        end
      end
    end
  end

  assign grant_port   = PortIdxWidth'(grant_idx);
  assign posted_grant = out_load && grant_valid && (grant_idx == SourceWidth'(PostedSource));
  always_comb begin
    tagged_grant = '0;
    if (out_load && grant_valid && (grant_idx != SourceWidth'(PostedSource))) begin
      tagged_grant[psel(grant_port)] = 1'b1;
    end
  end
  assign issue_grant = tagged_grant & ~park_valid_q;

  always_comb begin
    park_new = '0;
    park_new.hdr = out_q.hdr;
    park_new.write = out_q.dw_valid[0];
    park_new.wdata = out_q.data[31:0];
    park_new.slot = SlotFieldWidth'(out_slot_q);
  end

  // A parked request of a port that leaves normal is dropped, because the port answers its
  // slot in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_valid_q <= '0;
      park_q <= '0;
    end else begin
      park_valid_q <= park_valid_q & ~tagged_grant & port_normal;
      if (tagged_bounce && port_normal[psel(out_port_q)]) begin
        park_valid_q[psel(out_port_q)] <= 1'b1;
        park_q[psel(out_port_q)] <= park_new;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q <= '0;
      out_tagged_q <= 1'b0;
      out_port_q <= '0;
      out_slot_q <= '0;
      locked_q <= 1'b0;
      push_rr_q <= '0;
    end else begin
      if (out_load) begin
        out_valid_q <= grant_valid;
        locked_q <= 1'b0;
        if (grant_valid) begin
          push_rr_q <= grant_idx;
          if (grant_idx == SourceWidth'(PostedSource)) begin
            out_q <= posted_beat;
            out_tagged_q <= 1'b0;
            locked_q <= !posted_beat.eop;
          end else begin
            out_q <= '0;
            out_q.dest_port <= grant_port;
            out_q.cls <= ClassNonPosted;
            out_q.sop <= 1'b1;
            out_q.eop <= 1'b1;
            out_tagged_q <= 1'b1;
            out_port_q <= grant_port;
            if (park_valid_q[psel(grant_port)]) begin
              out_q.dw_valid <= {7'h00, park_q[psel(grant_port)].write};
              out_q.hdr <= park_q[psel(grant_port)].hdr;
              out_q.data <= DataWidth'(park_q[psel(grant_port)].wdata);
              out_slot_q <= SlotWidth'(park_q[psel(grant_port)].slot);
            end else begin
              out_q.dw_valid <= {7'h00, issue_write[psel(grant_port)]};
              out_q.hdr <= issue_hdr[psel(grant_port)];
              out_q.data <= DataWidth'(issue_wdata[psel(grant_port)]);
              out_slot_q <= issue_slot[psel(grant_port)];
            end
          end
        end
      end
    end
  end

  assign push_valid_o = out_valid_q;
  assign push_o = out_q;

  assign posted_sent = out_valid_q && push_ready_i && !out_tagged_q && out_q.eop;
  assign posted_start_sent = out_start_posted && push_ready_i;

  // ASSERTIONS
  // Only a start beat that does not fit is ever withdrawn
  `CAL_ASSERT(outb_push_handshake,
              push_valid_o && !push_ready_i && !push_bounce |=> push_valid_o && $stable(push_o))
  `CAL_ASSERT(outb_bounce_unfit, push_bounce |-> !push_ready_i)
  `CAL_ASSERT(outb_park_one_place, out_valid_q && out_tagged_q |-> !park_valid_q[psel(out_port_q)])
  `CAL_ASSERT(outb_park_normal, (park_valid_q & ~$past(port_normal)) == '0)
  `CAL_COVER(outb_cover_bounce, posted_bounce)
  `CAL_COVER(outb_cover_park, tagged_bounce)
  `CAL_COVER(outb_cover_park_grant, (tagged_grant & park_valid_q) != '0)
  `CAL_ASSERT(outb_one_grant, $onehot0({posted_grant, issue_grant}))
  `CAL_ASSERT(outb_cfgbus_one_source, !(wr_cfg_grant && rd_cfg_grant))
  `CAL_ASSERT_KNOWN(outb_push_known, push_o, push_valid_o)
  `CAL_ASSERT_KNOWN(outb_r_known, cpu_r_o.resp, cpu_rvalid_o)

endmodule
