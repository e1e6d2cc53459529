// Issue logic of one ingress port: fences and route outcomes for the P, NP and Cpl heads.
`include "cal_assert.svh"

module cal_order_ingress
  import cal_pkg::*;
#(
    parameter int unsigned NumPorts  = 8,
    parameter int unsigned PortIndex = 0
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic      [AddrWidth-1:PageShift] msi_base_i,
    input port_ctl_t                         ctl_i,
    input logic      [         NumPorts-1:0] port_down_i, // ports that are not normal

    // Receive queue heads
    input  logic        [          2:0] head_valid_i,
    input  rx_entry_t   [          2:0] head_i,
    input  logic                        np_doom_i,     // NP head waits for its UR completion
    input  logic                        np_skip_i,     // NP head was answered, pop it unserved
    output logic                        np_held_o,
    output logic        [          2:0] pop_o,
    output rx_data_rd_t                 p_rd_o,
    // Only the enable of the host write reads is needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  rx_data_rd_t                 dwr_rd_i,      // host write reads, served first
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [DataWidth-1:0] p_data_i,
    output logic                        p_release_o,   // oldest popped posted data may be freed
    output rx_cpl_rd_t                  cpl_rd_o,
    input  logic        [DataWidth-1:0] cpl_data_i,

    // Completions that may pass a parked one
    input  logic                cpl_pass_i,
    output logic [MaxPorts-1:0] cpl_hold_ports_o,
    output logic [MaxPorts-1:0] cpl_pass_ports_o,
    output logic                cpl_keep_o,
    output logic                cpl_park_o,

    // Host writes and doorbell
    output logic                        host_wr_valid_o,
    input  logic                        host_wr_ready_i,
    output host_wr_t                    host_wr_o,
    output logic                        msi_valid_o,
    input  logic                        msi_ready_i,
    output msi_req_t                    msi_o,
    input  logic     [NumWriteDest-1:0] wr_done_i,

    // Reads and peer completions
    output logic          rd_req_valid_o,
    input  logic          rd_req_ready_i,
    input  logic          rd_req_open_i,
    output rd_req_t       rd_req_o,
    output logic          peer_chk_valid_o,
    input  logic          peer_chk_ready_i,
    output peer_cpl_chk_t peer_chk_o,
    input  logic          peer_rsp_valid_i,
    // Slot closure is cal_drd's own; only accept is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  peer_cpl_rsp_t peer_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Streams
    output logic      cpu_cpl_valid_o,
    input  logic      cpu_cpl_ready_i,
    output egr_beat_t cpu_cpl_o,
    output logic      push_valid_o,
    input  logic      push_ready_i,
    input  logic      push_full_i,      // the offered start beat does not fit its queue
    output egr_beat_t push_o,

    // Errors, synthesized completions, INTx
    output err_report_t  err_o,
    output logic         syn_valid_o,
    input  logic         syn_ready_i,
    output syn_cpl_t     syn_o,
    output logic         intx_valid_o,
    output intx_update_t intx_o,

    // Containment
    output logic                busy_o,    // an entry of the port is being issued
    output logic [NumPorts-1:0] busy_to_o  // a read to the port is being issued
);

  localparam int unsigned NumDest = NumWriteDest + NumPorts;
  localparam int unsigned PortSelWidth = (NumPorts > 1) ? $clog2(NumPorts) : 1;
  localparam int unsigned DestWidth = $clog2(NumDest);
  localparam int unsigned ClsP = 0;
  localparam int unsigned ClsNp = 1;
  localparam int unsigned ClsCpl = 2;
  localparam int unsigned SnapNp = 0;
  localparam int unsigned SnapCpl = 1;
  localparam int unsigned RoBit = 13;
  localparam int unsigned IdoBit = 18;
  localparam int unsigned NsBit = 12;
  localparam int unsigned EndDepth = 8;

  typedef enum logic [1:0] {
    NpIdle = 2'd0,
    NpRead = 2'd1,
    NpPush = 2'd2,
    NpSyn  = 2'd3
  } np_state_e;

  typedef enum logic [1:0] {
    OwnerP   = 2'd0,
    OwnerNp  = 2'd1,
    OwnerCpl = 2'd2
  } owner_e;

  // HEADER FIELDS
  // Posted entries carry no stamp of their own that the issue logic needs
  /* verilator lint_off UNUSEDSIGNAL */
  rx_entry_t p_head;
  /* verilator lint_on UNUSEDSIGNAL */
  // A request is never stale
  /* verilator lint_off UNUSEDSIGNAL */
  rx_entry_t np_head;
  /* verilator lint_on UNUSEDSIGNAL */
  // A completion's stamp is not passed on
  /* verilator lint_off UNUSEDSIGNAL */
  rx_entry_t cpl_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic drop_mode;

  assign p_head = head_i[ClsP];
  assign np_head = head_i[ClsNp];
  assign cpl_head = head_i[ClsCpl];

  // A port that leaves normal drains its posted entries and drops the others
  assign drop_mode = ctl_i.flush || (ctl_i.state != PortNormal);

  // The helpers take whole headers and routes and read a few fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [AddrWidth-1:0] hdr_addr(tlp_hdr_t hdr);
    logic [63:0] addr;
    addr = hdr_is_4dw(hdr) ? {hdr[2], hdr[3]} : {32'h0, hdr[2]};
    return {addr[AddrWidth-1:2], 2'b00};
  endfunction

  function automatic logic [LengthWidth:0] hdr_dwords(tlp_hdr_t hdr);
    return (hdr[0][LengthWidth-1:0] == '0) ? (LengthWidth + 1)'(1024)
                                           : (LengthWidth + 1)'(hdr[0][LengthWidth-1:0]);
  endfunction

  function automatic logic [1:0] first_byte(logic [3:0] be);
    casez (be)
      4'b??10: return 2'd1;
      4'b?100: return 2'd2;
      4'b1000: return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  function automatic err_type_e route_err(route_t route);
    return (route.err == ErrNone) ? ErrUnsupported : route.err;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // COMPLETION TRACKING
  logic fence_issue;
  logic [DestWidth-1:0] fence_dest;
  logic [NumDest-1:0] fence_done;
  logic [NumDest-1:0] dest_clear;
  logic [NumDest-1:0] dest_room;
  logic [1:0] snap_take;
  logic [1:0] snap_done;
  logic [1:0] snap_met;
  logic [NumPorts-1:0] peer_done;

  assign fence_done = {peer_done, wr_done_i};

  cal_order_fence #(
      .NumDest(NumDest),
      .NumSnap(2)
  ) u_fence (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .issue_i     (fence_issue),
      .issue_dest_i(fence_dest),
      .done_i      (fence_done),
      .clear_o     (dest_clear),
      .room_o      (dest_room),
      .snap_take_i (snap_take),
      .snap_done_i (snap_done),
      .snap_met_o  (snap_met)
  );

  function automatic logic clear_except(logic [NumDest-1:0] clear, logic [DestWidth-1:0] dest);
    logic [NumDest-1:0] mask;
    mask = clear;
    mask[dest] = 1'b1;
    return &mask;
  endfunction

  // PUSH ENGINE
  logic engine_ready;
  logic engine_read_done;
  owner_e owner_q;
  logic p_engine_req;
  logic np_engine_req;
  logic cpl_engine_req;
  logic [2:0] engine_req;
  logic [2:0] engine_grant;
  logic [1:0] engine_rr_q;
  logic engine_cmd_valid;
  logic engine_cpu;
  tlp_class_e engine_cls;
  logic [PortIdxWidth-1:0] engine_dest;
  tlp_hdr_t engine_hdr;
  logic engine_cpl_ram;
  logic [RxDataPtrWidth-1:0] engine_ptr;
  rx_data_rd_t engine_p_rd;
  logic engine_p_grant;
  owner_e engine_owner;
  logic host_reads_idle;
  logic posted_stream;
  logic engine_others_wait;
  logic engine_withdraw;
  logic cpl_others_parked;
  logic np_use_park;
  logic np_others_wait;
  logic park_offer_valid;
  logic [PortIdxWidth-1:0] park_offer_dest;
  tlp_hdr_t park_offer_hdr;

  assign engine_req = {cpl_engine_req, np_engine_req, p_engine_req};

  // Rotating priority among the three class handlers
  always_comb begin
    engine_grant = '0;
    for (int unsigned offset = 0; offset < 3; offset++) begin
      int unsigned cls;
      cls = 32'(engine_rr_q) + offset;
      if (cls >= 3) begin
        cls = cls - 3;
      end
      if (engine_grant == '0 && engine_req[cls] && engine_ready) begin
        engine_grant[cls] = 1'b1;
      end
    end
  end

  always_comb begin
    engine_cmd_valid = |engine_grant;
    engine_cpu = 1'b0;
    engine_cls = ClassPosted;
    engine_dest = p_head.route.egress_port;
    engine_hdr = p_head.hdr;
    engine_cpl_ram = 1'b0;
    engine_ptr = p_head.data_ptr;
    if (engine_grant[ClsNp]) begin
      engine_cls  = ClassNonPosted;
      engine_dest = np_use_park ? park_offer_dest : np_head.route.egress_port;
      engine_hdr  = np_use_park ? park_offer_hdr : np_head.hdr;
      engine_ptr  = np_head.data_ptr;
    end else if (engine_grant[ClsCpl]) begin
      engine_cpu = (cpl_head.route.dest == RouteCpu);
      engine_cls = ClassCpl;
      engine_dest = cpl_head.route.egress_port;
      engine_hdr = cpl_head.hdr;
      engine_cpl_ram = 1'b1;
      engine_ptr = cpl_head.data_ptr;
    end
  end

  // A loaded command may finish its reads in the load cycle
  always_comb begin
    engine_owner = owner_q;
    if (engine_cmd_valid) begin
      engine_owner = engine_grant[ClsNp] ? OwnerNp : engine_grant[ClsCpl] ? OwnerCpl : OwnerP;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= OwnerP;
      engine_rr_q <= '0;
    end else if (engine_cmd_valid) begin
      owner_q <= engine_owner;
      engine_rr_q <= engine_grant[ClsP] ? 2'd1 : engine_grant[ClsNp] ? 2'd2 : 2'd0;
    end
  end

  cal_order_issue_push #(
      .PortIndex(PortIndex)
  ) u_push (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_valid_i  (engine_cmd_valid),
      .cmd_ready_o  (engine_ready),
      .cmd_cpu_i    (engine_cpu),
      .cmd_cls_i    (engine_cls),
      .cmd_dest_i   (engine_dest),
      .cmd_hdr_i    (engine_hdr),
      .cmd_cpl_ram_i(engine_cpl_ram),
      .cmd_ptr_i    (engine_ptr),
      .read_done_o  (engine_read_done),
      .others_wait_i(engine_others_wait),
      .withdraw_o   (engine_withdraw),
      .p_rd_o       (engine_p_rd),
      .p_rd_grant_i (engine_p_grant),
      .p_data_i     (p_data_i),
      .cpl_rd_o     (cpl_rd_o),
      .cpl_data_i   (cpl_data_i),
      .push_valid_o (push_valid_o),
      .push_ready_i (push_ready_i),
      .push_full_i  (push_full_i),
      .push_o       (push_o),
      .cpu_valid_o  (cpu_cpl_valid_o),
      .cpu_ready_i  (cpu_cpl_ready_i),
      .cpu_o        (cpu_cpl_o)
  );

  // A peer completion whose queue has no room is handed back while a posted or
  // non-posted TLP waits for the engine, a completion for another place waits
  // in the queue, or one for another requester port is parked, because each may
  // pass it. A port that left normal hands it back at once, so that it is
  // dropped. Peer reads follow the rule of the non-posted handler below.
  assign engine_others_wait = (owner_q == OwnerNp) ? np_others_wait
      : (p_engine_req || np_engine_req || drop_mode || cpl_pass_i || cpl_others_parked);

  // A peer write has completed for the fences once its last beat is queued
  always_comb begin
    peer_done = '0;
    for (int unsigned q = 0; q < NumPorts; q++) begin
      peer_done[q] = push_valid_o && push_ready_i && push_o.eop && (push_o.cls == ClassPosted)
                   && (push_o.dest_port == PortIdxWidth'(q));
    end
  end

  // ERROR REPORT ARBITRATION
  logic p_err_req;
  logic np_err_req;
  logic cpl_err_req;
  logic p_err_grant;
  logic np_err_grant;
  logic cpl_err_grant;
  err_type_e cpl_err_type;

  assign p_err_grant   = p_err_req;
  assign np_err_grant  = np_err_req && !p_err_req;
  assign cpl_err_grant = cpl_err_req && !p_err_req && !np_err_req;

  // POSTED HEAD
  logic p_busy_q;
  logic msi_read_q;
  logic p_ready;
  logic p_ro;
  logic [DestWidth-1:0] p_dest;
  logic p_fence_ok;
  logic p_all_clear;
  logic host_free;
  logic [$clog2(EndDepth+1)-1:0] end_count;
  logic msi_free;
  logic p_pop;
  logic p_pop_head;
  logic p_rd_grant;
  logic host_load;
  logic msi_start;
  logic msi_load;
  logic intx_fire;
  logic [7:0] p_msg;
  host_wr_t host_wr_q;
  logic host_wr_valid_q;
  msi_req_t msi_q;
  logic msi_valid_q;

  assign p_ready = head_valid_i[ClsP] && !p_busy_q && !msi_read_q;
  assign p_ro = p_head.hdr[0][RoBit];
  assign p_msg = p_head.hdr[1][7:0];
  assign p_all_clear = &dest_clear;
  // The release tracking holds a bounded number of granted, unread host writes
  assign host_free = (!host_wr_valid_q || host_wr_ready_i)
      && (32'(end_count) + 32'(host_wr_valid_q) < EndDepth);
  assign msi_free = !msi_valid_q || msi_ready_i;

  always_comb begin
    p_dest = DestWidth'(p_head.route.chan);
    if (p_head.route.dest == RouteMsi) begin
      p_dest = DestWidth'(DoorbellDest);
    end else if (p_head.route.dest == RoutePeer) begin
      p_dest = DestWidth'(NumWriteDest) + DestWidth'(p_head.route.egress_port);
    end
  end

  // Strict writes wait for every other destination; RO writes only for counter room
  assign p_fence_ok = dest_room[p_dest] && (p_ro || clear_except(dest_clear, p_dest));

  always_comb begin
    p_pop_head = 1'b0;
    host_load = 1'b0;
    msi_start = 1'b0;
    intx_fire = 1'b0;
    p_engine_req = 1'b0;
    p_err_req = 1'b0;
    if (p_ready) begin
      case (p_head.route.dest)
        RouteHost: begin
          host_load  = p_fence_ok && host_free && !posted_stream;
          p_pop_head = host_load;
        end
        RouteMsi: begin
          msi_start = p_all_clear && dest_room[p_dest] && msi_free && p_rd_grant && !posted_stream;
        end
        RoutePeer: begin
          p_engine_req = p_fence_ok && host_reads_idle;
        end
        RouteLocal: begin
          intx_fire  = p_all_clear;
          p_pop_head = p_all_clear;
        end
        RouteDiscard: begin
          p_pop_head = 1'b1;
        end
        default: begin
          p_err_req  = 1'b1;
          p_pop_head = 1'b1;
        end
      endcase
    end
    if (msi_read_q) begin
      p_pop_head = 1'b1;
    end
  end

  assign p_pop = p_pop_head || (engine_read_done && (engine_owner == OwnerP));
  assign msi_load = msi_read_q;

  always_comb begin
    fence_issue = 1'b0;
    fence_dest  = p_dest;
    if (host_load || msi_load) begin
      fence_issue = 1'b1;
    end else if (engine_grant[ClsP]) begin
      fence_issue = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_busy_q <= 1'b0;
      msi_read_q <= 1'b0;
      host_wr_valid_q <= 1'b0;
      host_wr_q <= '0;
      msi_valid_q <= 1'b0;
      msi_q <= '0;
      intx_valid_o <= 1'b0;
      intx_o <= '0;
    end else begin
      if (p_pop) begin
        p_busy_q <= 1'b0;
      end else if (engine_grant[ClsP]) begin
        p_busy_q <= 1'b1;
      end
      msi_read_q <= msi_start;

      // Host write offer
      if (host_load) begin
        host_wr_valid_q <= 1'b1;
        host_wr_q.port <= PortIdxWidth'(PortIndex);
        host_wr_q.chan <= p_head.route.chan;
        host_wr_q.chan_addr <= {p_head.route.chan_addr[AddrWidth-1:2], 2'b00};
        host_wr_q.length <= p_head.hdr[0][LengthWidth-1:0];
        host_wr_q.first_be <= p_head.hdr[1][3:0];
        host_wr_q.last_be <= p_head.hdr[1][7:4];
        host_wr_q.ro <= p_ro;
        host_wr_q.data_ptr <= p_head.data_ptr;
      end else if (host_wr_ready_i) begin
        host_wr_valid_q <= 1'b0;
      end

      // MSI offer, data dword read one cycle earlier
      if (msi_load) begin
        msi_valid_q <= 1'b1;
        msi_q.port <= PortIdxWidth'(PortIndex);
        msi_q.requester_id <= p_head.hdr[1][31:16];
        msi_q.offset <= hdr_addr(p_head.hdr) - {msi_base_i, {PageShift{1'b0}}};
        msi_q.data <= p_data_i[31:0];
      end else if (msi_ready_i) begin
        msi_valid_q <= 1'b0;
      end

      // INTx messages
      intx_valid_o <= 1'b0;
      if (intx_fire && (p_msg >= MsgAssertIntA) && (p_msg <= MsgDeassertIntD)) begin
        intx_valid_o <= 1'b1;
        intx_o.assert_level <= (p_msg <= MsgAssertIntD);
        intx_o.pin <= p_msg[1:0];
      end
    end
  end

  assign host_wr_valid_o = host_wr_valid_q;
  assign host_wr_o = host_wr_q;

  // POSTED DATA RELEASE
  // A host write leaves the posted queue when it is offered, but cal_dwr reads
  // its payload only after the grant.
  cal_order_issue_release #(
      .EndDepth(EndDepth)
  ) u_release (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pop_i          (p_pop),
      .pop_host_i     (host_load),
      .accept_i       (host_wr_valid_q && host_wr_ready_i),
      .accept_length_i(host_wr_q.length),
      .read_i         (dwr_rd_i.en),
      .release_o      (p_release_o),
      .pending_o      (end_count)
  );
  assign msi_valid_o = msi_valid_q;
  assign msi_o = msi_q;

  // Posted RAM reads: the MSI dword or a peer write's beats
  assign p_rd_grant = !dwr_rd_i.en;

  // An egress port lets cal_tx read a request while it is still being pushed,
  // so a push that reads the posted RAM must not pause once started. It starts
  // only when no host write is offered or waiting for its reads, and no host
  // write or MSI is started while it runs.
  assign host_reads_idle = !host_wr_valid_q && (end_count == '0);

  assign engine_p_grant = p_rd_grant;
  always_comb begin
    p_rd_o = engine_p_rd;
    if (msi_start) begin
      p_rd_o.en   = 1'b1;
      p_rd_o.addr = p_head.data_ptr;
    end
  end

  // NON-POSTED HEAD
  np_state_e np_state_q;
  logic np_stamp_ok;
  logic np_fence_ok;
  logic np_pop;
  logic np_routed;
  logic np_has_data;
  logic np_target_down;
  logic np_wait;
  logic np_skip;
  logic np_refused_q;
  logic np_head_engine_req;
  logic np_head_granted;
  logic np_head_taken;
  logic np_head_withdrawn;
  logic np_sent_q;  // the head's request is held by the engine
  logic np_data_cmd_q;  // the engine streams a request with data
  logic np_park_cmd_q;  // the engine's request came from the park
  logic np_turn_q;  // the park goes first when both ask
  logic np_dest_parked;
  logic np_park_put;
  logic np_slot_put;
  logic np_rd_want;
  logic np_rd_go;
  logic rd_turn_q;  // the park goes first to the read slots when both ask
  logic park_slot_valid;
  logic park_rd_use;
  logic park_room;
  logic park_busy;
  logic park_others_wait;
  logic park_grant;
  logic park_taken;
  logic park_withdraw;
  logic [NumPorts-1:0] park_dest_held;

  assign np_stamp_ok = np_head.posted_clear;
  assign np_fence_ok = np_stamp_ok && snap_met[SnapNp];
  assign np_routed = (np_head.route.dest == RouteHost) || (np_head.route.dest == RoutePeer);

  // A read for a port that left normal is answered by the receive queue and skipped here
  assign np_target_down = (np_head.route.dest == RoutePeer) &&
      port_down_i[np_head.route.egress_port[PortSelWidth-1:0]];
  assign np_skip = head_valid_i[ClsNp] && (np_state_q == NpIdle) && np_skip_i;
  assign np_wait = !np_skip_i && (np_doom_i || np_target_down);
  assign np_held_o = (np_state_q != NpIdle);

  assign snap_take[SnapNp] = head_valid_i[ClsNp] && (np_state_q == NpIdle) && np_stamp_ok
                           && np_routed && !drop_mode && !np_wait && !np_skip_i;
  assign snap_done[SnapNp] = np_pop;
  assign np_err_req = head_valid_i[ClsNp] && (np_state_q == NpIdle) && !drop_mode && !np_routed;
  assign np_has_data = hdr_has_data(np_head.hdr);
  assign np_dest_parked = park_dest_held[np_head.route.egress_port[PortSelWidth-1:0]];
  assign np_head_engine_req = (np_state_q == NpPush) && !np_refused_q && !drop_mode && !np_sent_q
      && !np_dest_parked && (host_reads_idle || !np_has_data);
  assign np_engine_req = np_head_engine_req || park_offer_valid;
  assign np_use_park = park_offer_valid && (!np_head_engine_req || np_turn_q);
  assign posted_stream = (!engine_ready && ((owner_q == OwnerP) || ((owner_q == OwnerNp) && np_data_cmd_q)))
      || ((np_state_q == NpPush) && np_has_data);

  // The head and the park share the read request, in turns when both ask
  assign np_rd_want = (np_state_q == NpRead) && !drop_mode;
  assign park_rd_use = park_slot_valid && (!np_rd_want || rd_turn_q);
  assign np_rd_go = np_rd_want && !park_rd_use;
  assign rd_req_valid_o = np_rd_want || park_slot_valid;
  assign syn_valid_o = (np_state_q == NpSyn);

  always_comb begin
    np_pop = 1'b0;
    case (np_state_q)
      NpRead:
      np_pop = np_rd_go && ((rd_req_ready_i && (np_head.route.dest == RouteHost)) || np_slot_put);
      NpPush:
      np_pop = drop_mode || np_refused_q || (np_head_granted && np_has_data) || np_head_taken
          || np_park_put;
      NpSyn: np_pop = syn_ready_i;
      default: np_pop = np_skip;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      np_state_q <= NpIdle;
    end else begin
      case (np_state_q)
        NpIdle: begin
          if (head_valid_i[ClsNp] && !np_skip_i && !np_wait) begin
            if (drop_mode) begin
              np_state_q <= NpSyn;
            end else if (!np_routed) begin
              np_state_q <= np_err_grant ? NpSyn : NpIdle;
            end else if (np_fence_ok) begin
              np_state_q <= NpRead;
            end
          end
        end
        NpRead: begin
          if (drop_mode) begin
            np_state_q <= NpSyn;
          end else if (np_rd_go && rd_req_ready_i) begin
            np_state_q <= (np_head.route.dest == RoutePeer) ? NpPush : NpIdle;
          end else if (np_slot_put) begin
            np_state_q <= NpIdle;
          end
        end
        NpPush: begin
          if (np_pop) begin
            np_state_q <= NpIdle;
          end
        end
        default: begin
          if (syn_ready_i) begin
            np_state_q <= NpIdle;
          end
        end
      endcase
    end
  end

  // Refused peer reads
  // A peer read that the read slots answer themselves (a quarantined triple or
  // a target that left normal) passes through the push state without a push.
  // The refusal is registered to keep it off the pop path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      np_refused_q <= 1'b0;
    end else if (np_rd_go && rd_req_ready_i) begin
      np_refused_q <= !rd_req_open_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_turn_q <= 1'b0;
    end else if (np_rd_want && park_slot_valid) begin
      rd_turn_q <= !park_rd_use;
    end
  end

  // PARKED PEER REQUESTS
  // A peer read is held by the push engine until its start beat is taken. If
  // it does not fit, the engine hands it back and it moves to the park, so the
  // port's later requests and host reads pass it. A read whose target already
  // has a parked entry follows it there, to keep the order per target. With the
  // park full the head waits in the push state until the target takes a read
  // or leaves normal. A peer read that would open but finds no read slot goes
  // to the park at once without one, so the port's later host reads are not
  // held behind it. It asks the read slots again from there.
  assign np_head_granted = engine_grant[ClsNp] && !np_use_park;
  assign np_head_taken = engine_read_done && (engine_owner == OwnerNp) && np_sent_q && !np_park_cmd_q;
  assign np_head_withdrawn = engine_withdraw && (owner_q == OwnerNp) && !np_park_cmd_q;
  assign park_grant = engine_grant[ClsNp] && np_use_park;
  assign park_taken = engine_read_done && (engine_owner == OwnerNp) && np_park_cmd_q;
  assign park_withdraw = engine_withdraw && (owner_q == OwnerNp) && np_park_cmd_q;
  assign np_park_put = (np_state_q == NpPush) && !drop_mode && !np_refused_q && !np_target_down
      && park_room && (np_head_withdrawn || (!np_sent_q && !np_has_data && np_dest_parked));
  assign np_slot_put = np_rd_go && (np_head.route.dest == RoutePeer) && rd_req_open_i
      && !rd_req_ready_i && park_room;

  // A held request is handed back while a posted TLP or a completion waits for
  // the engine, or the port left normal. One from the head is also handed back
  // while the park has room, one from the park while another request could go.
  assign np_others_wait = p_engine_req || cpl_engine_req || drop_mode
      || (np_park_cmd_q ? (np_head_engine_req || park_others_wait) : park_room);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      np_sent_q <= 1'b0;
      np_data_cmd_q <= 1'b0;
      np_park_cmd_q <= 1'b0;
      np_turn_q <= 1'b0;
    end else begin
      if (np_pop || np_head_withdrawn) begin
        np_sent_q <= 1'b0;
      end else if (np_head_granted && !np_has_data) begin
        np_sent_q <= 1'b1;
      end
      if (engine_grant[ClsNp]) begin
        np_data_cmd_q <= !np_use_park && np_has_data;
        np_park_cmd_q <= np_use_park;
        np_turn_q <= !np_use_park;
      end
    end
  end

  cal_order_issue_park #(
      .NumPorts(NumPorts)
  ) u_park (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .drop_i       (drop_mode),
      .port_down_i  (port_down_i),
      .put_i        (np_park_put || np_slot_put),
      .put_slot_i   (!np_slot_put),
      .put_dest_i   (np_head.route.egress_port),
      .put_hdr_i    (np_head.hdr),
      .room_o       (park_room),
      .dest_held_o  (park_dest_held),
      .offer_valid_o(park_offer_valid),
      .offer_dest_o (park_offer_dest),
      .offer_hdr_o  (park_offer_hdr),
      .grant_i      (park_grant),
      .taken_i      (park_taken),
      .withdraw_i   (park_withdraw),
      .others_wait_o(park_others_wait),
      .slot_valid_o (park_slot_valid),
      .slot_try_i   (park_rd_use),
      .slot_ready_i (rd_req_ready_i),
      .slot_open_i  (rd_req_open_i),
      .busy_o       (park_busy)
  );

  // Read request and UR completion, both from the held head
  logic [6:2] np_addr;
  logic np_is_mem;
  logic [ByteCountWidth-1:0] np_ur_bytes;

  assign np_addr = hdr_is_4dw(np_head.hdr) ? np_head.hdr[3][6:2] : np_head.hdr[2][6:2];
  assign np_is_mem = (np_head.hdr[0][28:25] == 4'b0000);

  // UR byte count, as in the receive unit's URs
  assign np_ur_bytes = cal_rx_pkg::ur_byte_count(np_head.hdr);

  // A parked read is a peer read, so it needs no channel or stamp
  tlp_hdr_t rd_hdr;

  assign rd_hdr = park_rd_use ? park_offer_hdr : np_head.hdr;

  always_comb begin
    rd_req_o.port = PortIdxWidth'(PortIndex);
    rd_req_o.requester_id = rd_hdr[1][31:16];
    rd_req_o.tag = rd_hdr[1][15:8];
    rd_req_o.tc = rd_hdr[0][22:20];
    rd_req_o.attr = {rd_hdr[0][IdoBit], rd_hdr[0][RoBit], rd_hdr[0][NsBit]};
    rd_req_o.peer = park_rd_use || (np_head.route.dest == RoutePeer);
    rd_req_o.target_port = park_rd_use ? park_offer_dest : np_head.route.egress_port;
    rd_req_o.chan = park_rd_use ? '0 : np_head.route.chan;
    rd_req_o.chan_addr = park_rd_use ? '0 : np_head.route.chan_addr;
    rd_req_o.addr = hdr_addr(rd_hdr);
    rd_req_o.length = rd_hdr[0][LengthWidth-1:0];
    rd_req_o.first_be = rd_hdr[1][3:0];
    rd_req_o.last_be = rd_hdr[1][7:4];
    rd_req_o.p_stamp = np_head.p_stamp;

    syn_o.port = PortIdxWidth'(PortIndex);
    syn_o.requester_id = np_head.hdr[1][31:16];
    syn_o.tag = np_head.hdr[1][15:8];
    syn_o.tc = np_head.hdr[0][22:20];
    syn_o.attr = {np_head.hdr[0][IdoBit], np_head.hdr[0][RoBit], np_head.hdr[0][NsBit]};
    syn_o.status = CplUr;
    syn_o.byte_count = np_ur_bytes;
    syn_o.lower_addr = np_is_mem ? {np_addr[6:2], first_byte(np_head.hdr[1][3:0])} : '0;
  end

  // COMPLETION HEAD
  logic cpl_pop;
  logic cpl_busy;

  cal_order_issue_cpl #(
      .PortIndex(PortIndex),
      .NumPorts (NumPorts)
  ) u_cpl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .drop_i            (drop_mode),
      .head_valid_i      (head_valid_i[ClsCpl]),
      .head_i            (cpl_head),
      .snap_met_i        (snap_met[SnapCpl]),
      .snap_take_o       (snap_take[SnapCpl]),
      .err_req_o         (cpl_err_req),
      .err_type_o        (cpl_err_type),
      .err_grant_i       (cpl_err_grant),
      .engine_req_o      (cpl_engine_req),
      .engine_grant_i    (engine_grant[ClsCpl]),
      .engine_read_done_i(engine_read_done),
      .engine_owned_i    (owner_q == OwnerCpl),
      .engine_withdraw_i (engine_withdraw && (owner_q == OwnerCpl)),
      .peer_chk_valid_o  (peer_chk_valid_o),
      .peer_chk_ready_i  (peer_chk_ready_i),
      .peer_chk_o        (peer_chk_o),
      .peer_rsp_valid_i  (peer_rsp_valid_i),
      .peer_rsp_i        (peer_rsp_i),
      .pop_o             (cpl_pop),
      .busy_o            (cpl_busy),
      .passable_i        (cpl_pass_i),
      .hold_ports_o      (cpl_hold_ports_o),
      .pass_ports_o      (cpl_pass_ports_o),
      .others_parked_o   (cpl_others_parked),
      .park_o            (cpl_park_o)
  );

  assign cpl_keep_o = cpl_busy;

  assign snap_done[SnapCpl] = cpl_pop;

  // POPS AND ERROR REPORT
  assign pop_o[ClsP] = p_pop;
  assign pop_o[ClsNp] = np_pop;
  assign pop_o[ClsCpl] = cpl_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o <= '0;
      if (p_err_grant) begin
        err_o.valid <= 1'b1;
        err_o.err   <= route_err(p_head.route);
        err_o.hdr   <= p_head.hdr;
      end else if (np_err_grant) begin
        err_o.valid <= 1'b1;
        err_o.err   <= route_err(np_head.route);
        err_o.hdr   <= np_head.hdr;
      end else if (cpl_err_grant) begin
        err_o.valid <= 1'b1;
        err_o.err   <= cpl_err_type;
        err_o.hdr   <= cpl_head.hdr;
      end
      err_o.port <= PortIdxWidth'(PortIndex);
      err_o.has_hdr <= p_err_grant || np_err_grant || cpl_err_grant;
    end
  end

  // OPEN ISSUES
  assign busy_o = (head_valid_i != '0) || host_wr_valid_q || msi_read_q || msi_valid_q ||
                  (end_count != '0) || !engine_ready || push_valid_o || cpu_cpl_valid_o ||
                  (np_state_q != NpIdle) || cpl_busy || park_busy;

  always_comb begin
    busy_to_o = park_dest_held;
    if (((np_state_q == NpRead) || (np_state_q == NpPush)) && (np_head.route.dest == RoutePeer)) begin
      busy_to_o[np_head.route.egress_port[PortSelWidth-1:0]] = 1'b1;
    end
    if (push_valid_o) begin
      busy_to_o[push_o.dest_port[PortSelWidth-1:0]] = 1'b1;
    end
  end

  // ASSERTIONS
  `CAL_ASSERT(ingress_pop_valid, (pop_o & ~head_valid_i) == '0)
  `CAL_ASSERT(ingress_one_issue, $onehot0({host_load, msi_load, engine_grant[ClsP]}))
  `CAL_ASSERT(ingress_engine_onehot, $onehot0(engine_grant))
  `CAL_ASSERT(ingress_np_clear_held, head_valid_i[ClsNp] && np_stamp_ok && !np_pop |=> np_stamp_ok)

  // A peer write routed while its target was not normal leaves at once, unlogged
  // and outside the fences
  `CAL_ASSERT(
      ingress_discard_pops,
      p_ready && (p_head.route.dest == RouteDiscard) |-> p_pop && !p_err_req && !fence_issue && !p_engine_req)

  `CAL_ASSERT(ingress_refused_not_pushed,
              (np_state_q == NpPush) && np_refused_q |-> !np_head_granted && !np_park_put)
  `CAL_ASSERT(ingress_park_order, np_head_granted |-> !np_dest_parked)

  // A request that the engine holds leaves the head only when its start beat
  // is taken or it moves to the park, and one handed back unparked is offered
  // again from the push state
  `CAL_ASSERT(ingress_np_sent_pop,
              np_sent_q && np_pop |-> np_head_taken || np_park_put || drop_mode)
  `CAL_ASSERT(
      ingress_np_withdraw_kept,
      np_head_withdrawn && !np_park_put && !drop_mode |=> (np_state_q == NpPush) && !np_sent_q)
  `CAL_ASSERT(ingress_np_withdraw_waits, engine_withdraw && (owner_q == OwnerNp) |-> np_others_wait)
  `CAL_ASSERT(ingress_skip_only_idle, np_skip_i && head_valid_i[ClsNp] |-> (np_state_q == NpIdle))

  // Read and check offers are withdrawn only when the port leaves normal
  logic host_wr_held;
  logic msi_held;
  logic rd_req_held;
  logic peer_chk_held;

  assign host_wr_held = host_wr_valid_o && !host_wr_ready_i;
  assign msi_held = msi_valid_o && !msi_ready_i;
  // A peer read that finds no slot leaves for the park, and the park's
  // request takes turns with the head's, so only the head's other requests are held.
  assign rd_req_held = np_rd_go && !rd_req_ready_i && !np_slot_put;
  assign peer_chk_held = peer_chk_valid_o && !peer_chk_ready_i;

  `CAL_ASSERT(ingress_host_wr_hold, host_wr_held |=> host_wr_valid_o && $stable(host_wr_o))
  `CAL_ASSERT(ingress_msi_hold, msi_held |=> msi_valid_o && $stable(msi_o))
  `CAL_ASSERT(ingress_rd_req_hold, rd_req_held |=> ((np_state_q == NpRead) && $stable(np_head.hdr)
                                   ) || drop_mode)
  `CAL_ASSERT(ingress_rd_req_one, !(np_rd_go && park_rd_use))
  `CAL_ASSERT(ingress_slot_put_open, np_slot_put |-> !np_park_put && !drop_mode)
  `CAL_ASSERT(ingress_peer_chk_hold, peer_chk_held |=> (peer_chk_valid_o && $stable(peer_chk_o)
                                     ) || drop_mode)
  `CAL_ASSERT_HANDSHAKE(ingress_syn, syn_valid_o, syn_ready_i, syn_o)

  // A strictly ordered posted write leaves only when every other destination
  // has its B, and an MSI only when every destination has
  `CAL_ASSERT(ingress_strict_fenced, (host_load || engine_grant[ClsP]) && !p_ro |-> clear_except(
                                     dest_clear, p_dest))
  `CAL_ASSERT(ingress_msi_fenced, msi_start |-> p_all_clear)

endmodule
