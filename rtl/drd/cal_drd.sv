// Host and peer read slots, host read data return and synthesized read completions.
`include "cal_assert.svh"

module cal_drd
  import cal_pkg::*;
  import cal_drd_pkg::*;
#(
    parameter build_e Build = BuildLarge,
    parameter int unsigned NumPorts = build_ports(Build),
    parameter int unsigned NumChannels = build_channels(Build),
    parameter int unsigned NumSlots = build_read_slots(Build),
    parameter int unsigned RingBeats = ring_beats(Build)
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  cal_cfg_t                                        cfg_i,
    input  port_ctl_t     [   NumPorts-1:0]                 ctl_i,
    input  logic                                            tick_i,
    input  logic          [   NumPorts-1:0]                 rd_req_valid_i,
    output logic          [   NumPorts-1:0]                 rd_req_ready_o,
    output logic          [   NumPorts-1:0]                 rd_req_open_o,
    input  rd_req_t       [   NumPorts-1:0]                 rd_req_i,
    input  logic          [   NumPorts-1:0]                 peer_chk_valid_i,
    output logic          [   NumPorts-1:0]                 peer_chk_ready_o,
    input  peer_cpl_chk_t [   NumPorts-1:0]                 peer_chk_i,
    output logic          [   NumPorts-1:0]                 peer_rsp_valid_o,
    output peer_cpl_rsp_t [   NumPorts-1:0]                 peer_rsp_o,
    input  peer_push_t    [   NumPorts-1:0]                 peer_push_i,
    input  peer_sent_t    [   NumPorts-1:0]                 peer_sent_i,
    output peer_cancel_t  [   NumPorts-1:0][  NumSlots-1:0] peer_cancel_o,
    input  peer_find_t    [   NumPorts-1:0]                 peer_find_i,       // by requester
    output peer_ref_t     [   NumPorts-1:0]                 peer_found_o,
    input  peer_push_t    [   NumPorts-1:0]                 peer_join_i,       // by target
    input  np_ref_t       [   NumPorts-1:0]                 np_head_i,         // by target
    output logic          [   NumPorts-1:0]                 np_live_o,
    input  np_report_t    [   NumPorts-1:0]                 np_report_i,       // by target
    input  rx_cpl_count_t [   NumPorts-1:0]                 cpl_count_i,
    input  rx_cpl_fence_t [   NumPorts-1:0]                 cpl_fence_i,
    input  rx_cpl_note_t  [   NumPorts-1:0]                 cpl_note_i,
    output logic          [NumChannels-1:0]                 mem_arvalid_o,
    input  logic          [NumChannels-1:0]                 mem_arready_i,
    output logic          [NumChannels-1:0][MemIdWidth-1:0] mem_arid_o,
    output axi_ax_t       [NumChannels-1:0]                 mem_ar_o,
    input  logic          [NumChannels-1:0]                 mem_rvalid_i,
    output logic          [NumChannels-1:0]                 mem_rready_o,
    input  logic          [NumChannels-1:0][MemIdWidth-1:0] mem_rid_i,
    input  axi_r_t        [NumChannels-1:0]                 mem_r_i,
    output logic          [   NumPorts-1:0]                 push_valid_o,
    input  logic          [   NumPorts-1:0]                 push_ready_i,
    output egr_beat_t     [   NumPorts-1:0]                 push_o,
    output logic                                            syn_valid_o,
    input  logic                                            syn_ready_i,
    output syn_cpl_t                                        syn_o,
    output err_report_t                                     err_o,
    output logic          [   NumPorts-1:0]                 port_busy_o
);

  localparam int unsigned PortSelWidth = (NumPorts > 1) ? $clog2(NumPorts) : 1;
  localparam int unsigned SlotSelWidth = (NumSlots > 1) ? $clog2(NumSlots) : 1;

  // RESET RELEASE
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // PORT STATE
  // Only the timeout, the WRR weights and the primary bus numbers are read here.
  logic cfg_unused;
  logic [NumPorts-1:0] flush;
  logic [NumPorts-1:0] discard;
  logic [MaxPorts-1:0] port_down;  // discard, with ports beyond the build always down
  logic [NumPorts-1:0][3:0] weight;
  pcie_id_t [NumPorts-1:0] completer;

  assign cfg_unused = ^cfg_i;
  assign port_down  = {{(MaxPorts - NumPorts) {1'b1}}, discard};

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_state
    assign flush[p] = ctl_i[p].flush;
    assign discard[p] = ctl_i[p].flush || (ctl_i[p].state != PortNormal);
    assign weight[p] = cfg_i.port[p].wrr_weight;
    assign completer[p] = '{bus: cfg_i.port[p].pri_bus, dev: 5'(p), func: 3'd0};
  end

  // TIME BASE
  logic [TimeoutWidth-1:0] now_q;
  logic [TimeoutWidth-1:0] now_next;
  logic [TimeoutWidth-1:0] deadline_new;

  // The extra tick makes a deadline fire no earlier than the programmed time.
  assign now_next = now_q + 1'b1;
  assign deadline_new = now_q + cfg_i.cpl_timeout + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else if (tick_i) begin
      now_q <= now_next;
    end
  end

  // RECORD EXPIRY
  // A quarantine ends at its tick, but the record takes its target's commit count
  // RxCommitLatency cycles later, when the completions whose last beat the port had
  // by the tick are counted. By then now_q holds the now_next of the tick.
  logic [RxCommitLatency-1:0] expiry_pipe_q;
  logic record_expiry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expiry_pipe_q <= '0;
    end else begin
      expiry_pipe_q <= RxCommitLatency'({expiry_pipe_q, tick_i});
    end
  end

  assign record_expiry = expiry_pipe_q[RxCommitLatency-1];

  `CAL_ASSERT(expiry_ticks_apart, tick_i |-> (expiry_pipe_q == '0))

  // COMPLETION NOTES
  rx_cpl_note_t [NumPorts-1:0] cpl_note_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_note_q <= '0;
    end else begin
      cpl_note_q <= cpl_note_i;
    end
  end

  // SLOT TABLE
  slot_t [NumPorts-1:0][NumSlots-1:0] slot;
  quarantine_t [NumPorts-1:0][NumSlots-1:0] quarantine;
  alloc_evt_t [NumPorts-1:0] alloc;
  issue_evt_t [NumChannels-1:0] issue;
  land_evt_t [NumChannels-1:0] land;
  start_evt_t [NumChannels-1:0] start;
  slot_ref_t [NumPorts-1:0] done;
  peer_evt_t [NumPorts-1:0] peer;
  slot_ref_t syn_load;

  cal_drd_slots #(
      .NumPorts   (NumPorts),
      .NumChannels(NumChannels),
      .NumSlots   (NumSlots),
      .NumDone    (NumPorts)
  ) u_slots (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tick_i         (tick_i),
      .now_next_i     (now_next),
      .record_expiry_i(record_expiry),
      .record_now_i   (now_q),
      .deadline_i     (deadline_new),
      .flush_i        (flush),
      .discard_i      (discard),
      .alloc_i        (alloc),
      .issue_i        (issue),
      .land_i         (land),
      .start_i        (start),
      .done_i         (done),
      .peer_i         (peer),
      .push_i         (peer_push_i),
      .sent_i         (peer_sent_i),
      .join_i         (peer_join_i),
      .np_i           (np_report_i),
      .syn_load_i     (syn_load),
      .cpl_count_i    (cpl_count_i),
      .cpl_fence_i    (cpl_fence_i),
      .cpl_note_i     (cpl_note_q),
      .slot_o         (slot),
      .quarantine_o   (quarantine)
  );

  // SLOT ALLOCATION
  // Structs below are read in part: the request's order stamp and the fields of
  // a slot that a stage has no use for.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumPorts-1:0] pend_push;
  pending_t [NumPorts-1:0] pend_entry;
  logic [NumPorts-1:0] pend_valid;
  logic [NumPorts-1:0] pend_full;
  pending_t [NumPorts-1:0] pend_head;
  logic [NumChannels-1:0][NumPorts-1:0] pend_pop_chan;
  logic [NumPorts-1:0] pend_pop;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_alloc
    logic [NumSlots-1:0] free_slots;
    logic [NumSlots-1:0] clean_slots;
    logic [NumSlots-1:0] kept_slots;
    logic [NumSlots-1:0] quarantine_hits;
    logic any_free;
    logic any_clean;
    logic any_kept;
    logic [SlotSelWidth-1:0] first_free;
    logic [SlotSelWidth-1:0] first_clean;
    logic [SlotSelWidth-1:0] first_kept;
    logic [SlotSelWidth-1:0] alloc_slot;
    logic quarantined;
    logic target_down;
    logic opens;
    logic take;
    rd_req_t req;
    slot_t init;
    logic [DwOffsetWidth-1:0] offset;
    logic [LengthWidth:0] span;
    logic pend_empty;
    logic [$clog2(NumSlots + 1)-1:0] pend_count_unused;

    assign req = rd_req_i[p];

    for (genvar s = 0; s < NumSlots; s++) begin : gen_scan
      assign free_slots[s] = (slot[p][s].state == SlotFree) && (slot[p][s].inflight == '0) &&
          (slot[p][s].queued == '0) && !slot[p][s].req_queued;
      assign clean_slots[s] = free_slots[s] && !quarantine[p][s].valid;
      assign kept_slots[s] = free_slots[s] && quarantine[p][s].valid;
      assign quarantine_hits[s] = quarantine[p][s].valid && !quarantine[p][s].held &&
          (quarantine[p][s].requester_id == req.requester_id) &&
          (quarantine[p][s].tag == req.tag) && (quarantine[p][s].target == req.target_port);
    end

    // FREE SLOT SCAN
    always_comb begin
      any_free = 1'b0;
      any_clean = 1'b0;
      any_kept = 1'b0;
      first_free = '0;
      first_clean = '0;
      first_kept = '0;
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (!any_free && free_slots[s]) begin
          any_free   = 1'b1;
          first_free = SlotSelWidth'(s);
        end
        if (!any_clean && clean_slots[s]) begin
          any_clean   = 1'b1;
          first_clean = SlotSelWidth'(s);
        end
        if (!any_kept && kept_slots[s]) begin
          any_kept   = 1'b1;
          first_kept = SlotSelWidth'(s);
        end
      end
    end

    assign quarantined = req.peer && (|quarantine_hits);
    assign target_down = req.peer && port_down[req.target_port];
    assign opens = req.peer && !target_down && !quarantined;

    // Only an opened peer read can close early and write its slot's record, so
    // it takes a slot without a live record and waits while there is none.
    // Every other read prefers a slot whose record is live, to leave the clean
    // ones to peer reads. A record is therefore never replaced before expiry.
    assign alloc_slot = opens ? first_clean : (any_kept ? first_kept : first_free);

    // A requester that is not normal has its reads dropped without a slot.
    assign rd_req_ready_o[p] = active_q && (discard[p] || (opens ? any_clean : any_free));
    assign take = rd_req_valid_i[p] && rd_req_ready_o[p] && !discard[p];

    // A peer read refused here is answered from its slot and never forwarded
    assign rd_req_open_o[p] = opens;

    assign offset = req.chan_addr[4:2];
    assign span = (LengthWidth + 1)'(offset) + (LengthWidth + 1)'(req.length) +
        (LengthWidth + 1)'(BeatDwords - 1);

    always_comb begin
      init = '0;
      init.chan = req.chan;
      init.offset = offset;
      init.beats = BeatCountWidth'(span >> 3);
      init.length = req.length;
      init.requester_id = req.requester_id;
      init.tag = req.tag;
      init.tc = req.tc;
      init.attr = req.attr;
      init.remain = request_bytes(req.length, req.first_be, req.last_be);
      init.lower_addr = {req.addr[6:2], first_enabled(req.first_be)};
      init.unsent = init.remain;
      init.unsent_addr = init.lower_addr;
      init.target = req.target_port;
      init.deadline = deadline_new;
      init.status = CplCa;
      init.err = ErrNone;
      if (!req.peer) begin
        init.state = SlotWait;
      end else if (target_down) begin
        init.state  = SlotSyn;
        init.status = CplUr;
      end else if (quarantined) begin
        init.state = SlotSyn;
      end else begin
        init.state = SlotPeer;
        init.req_queued = 1'b1;
      end
    end

    always_comb begin
      alloc[p] = '0;
      alloc[p].valid = take;
      alloc[p].slot = SlotIdxWidth'(alloc_slot);
      alloc[p].init = init;
    end

    assign pend_push[p] = take && !req.peer;
    always_comb begin
      pend_entry[p] = '0;
      pend_entry[p].slot = SlotIdxWidth'(alloc_slot);
      pend_entry[p].chan = req.chan;
      pend_entry[p].line = req.chan_addr[AddrWidth-1:5];
      pend_entry[p].beats = BeatCountWidth'(span >> 3);
    end

    // Host reads wait in arrival order for their channel
    cal_fifo #(
        .Width($bits(pending_t)),
        .Depth(NumSlots)
    ) u_pending (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush[p]),
        .push_i     (pend_push[p]),
        .push_data_i(pend_entry[p]),
        .full_o     (pend_full[p]),
        .pop_i      (pend_pop[p]),
        .pop_data_o (pend_head[p]),
        .empty_o    (pend_empty),
        .count_o    (pend_count_unused)
    );

    assign pend_valid[p] = !pend_empty;

    always_comb begin
      pend_pop[p] = 1'b0;
      for (int unsigned c = 0; c < NumChannels; c++) begin
        pend_pop[p] = pend_pop[p] || pend_pop_chan[c][p];
      end
    end

    `CAL_ASSERT(pending_no_overflow, !(pend_push[p] && pend_full[p]))
    `CAL_ASSERT(host_read_size,
                pend_push[p] |-> (req.length != '0) && (32'(req.length) <= MaxReadDwords))
    `CAL_ASSERT(host_read_channel, pend_push[p] |-> 32'(req.chan) < NumChannels)
    `CAL_ASSERT(req_port_matches, take |-> 32'(req.port) == p)
    `CAL_ASSERT(open_takes_clean, take && opens |-> !quarantine[p][alloc_slot].valid)
    `CAL_ASSERT(quarantined_not_open, take && (|quarantine_hits) |-> !rd_req_open_o[p])
    `CAL_ASSERT(open_is_peer_slot, take && rd_req_open_o[p] |-> (alloc[p].init.state == SlotPeer))
  end

  // CHANNELS
  logic [NumChannels-1:0] want_valid;
  logic [NumChannels-1:0][PortIdxWidth-1:0] want_port;
  logic [NumChannels-1:0][BeatCountWidth-1:0] want_beats;
  logic [NumChannels-1:0][NumPorts-1:0] bindable;
  logic [NumPorts-1:0][StageCountWidth-1:0] stage_free;
  logic [NumPorts-1:0] stage_hdr_room;
  logic [NumChannels-1:0] grant;
  logic [NumChannels-1:0] out_valid;
  out_beat_t [NumChannels-1:0] out_beat;
  logic [NumChannels-1:0] out_pop;

  for (genvar c = 0; c < NumChannels; c++) begin : gen_chan
    cal_drd_chan #(
        .Chan     (c),
        .NumPorts (NumPorts),
        .NumSlots (NumSlots),
        .RingBeats(RingBeats)
    ) u_chan (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .active_i        (active_q),
        .weight_i        (weight),
        .discard_i       (discard),
        .completer_i     (completer),
        .slot_i          (slot),
        .pend_valid_i    (pend_valid),
        .pend_i          (pend_head),
        .pend_pop_o      (pend_pop_chan[c]),
        .arvalid_o       (mem_arvalid_o[c]),
        .arready_i       (mem_arready_i[c]),
        .arid_o          (mem_arid_o[c]),
        .ar_o            (mem_ar_o[c]),
        .rvalid_i        (mem_rvalid_i[c]),
        .rready_o        (mem_rready_o[c]),
        .rid_i           (mem_rid_i[c]),
        .r_i             (mem_r_i[c]),
        .issue_o         (issue[c]),
        .land_o          (land[c]),
        .start_o         (start[c]),
        .want_valid_o    (want_valid[c]),
        .want_port_o     (want_port[c]),
        .want_beats_o    (want_beats[c]),
        .bindable_i      (bindable[c]),
        .stage_free_i    (stage_free),
        .stage_hdr_room_i(stage_hdr_room),
        .grant_i         (grant[c]),
        .out_valid_o     (out_valid[c]),
        .out_o           (out_beat[c]),
        .out_pop_i       (out_pop[c])
    );
  end

  // CHANNEL TO PORT CROSSBAR
  cal_drd_xbar #(
      .NumPorts   (NumPorts),
      .NumChannels(NumChannels)
  ) u_xbar (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .discard_i       (discard),
      .want_valid_i    (want_valid),
      .want_port_i     (want_port),
      .want_beats_i    (want_beats),
      .bindable_o      (bindable),
      .stage_free_o    (stage_free),
      .stage_hdr_room_o(stage_hdr_room),
      .grant_o         (grant),
      .out_valid_i     (out_valid),
      .out_i           (out_beat),
      .out_pop_o       (out_pop),
      .done_o          (done),
      .push_valid_o    (push_valid_o),
      .push_ready_i    (push_ready_i),
      .push_o          (push_o)
  );

  // PEER READ LOOKUP
  // A peer read offered to its target's egress queue is found among its
  // requester's read slots by target, requester ID and tag, among those whose
  // request has not joined a queue. The key is registered, and so is the answer.
  peer_find_t [NumPorts-1:0] find_q;
  peer_ref_t  [NumPorts-1:0] found_q;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_find
    logic [NumSlots-1:0] find_match;
    logic find_any;
    logic [SlotSelWidth-1:0] find_slot;

    for (genvar s = 0; s < NumSlots; s++) begin : gen_match
      assign find_match[s] = find_q[p].valid && slot[p][s].req_queued && !slot[p][s].req_joined &&
          (slot[p][s].target == find_q[p].target) &&
          (slot[p][s].requester_id == find_q[p].requester_id) && (slot[p][s].tag == find_q[p].tag);
    end

    always_comb begin
      find_any  = 1'b0;
      find_slot = '0;
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (!find_any && find_match[s]) begin
          find_any  = 1'b1;
          find_slot = SlotSelWidth'(s);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        find_q[p]  <= '0;
        found_q[p] <= '0;
      end else begin
        find_q[p] <= peer_find_i[p];
        found_q[p].valid <= find_any;
        found_q[p].slot <= SlotIdxWidth'(find_slot);
        found_q[p].gen <= slot[p][find_slot].gen;
      end
    end

    `CAL_ASSERT(find_unique, $onehot0(find_match))
    `CAL_ASSERT(find_open_hits,
                find_q[p].valid && !discard[p] && !port_down[find_q[p].target] |-> find_any)
  end

  assign peer_found_o = found_q;

  // PEER READS AT THE TARGETS
  // The transmit unit of each target shows the peer read at its non-posted head
  // and learns one cycle later whether it may still be sent.
  logic [NumPorts-1:0] np_live_q;

  for (genvar q = 0; q < NumPorts; q++) begin : gen_live
    logic [PortSelWidth-1:0] head_port;
    logic [SlotSelWidth-1:0] head_slot;
    logic [PeerGenWidth-1:0] head_gen;
    slot_t head_entry;

    assign head_port  = PortSelWidth'(np_head_i[q].port);
    assign head_slot  = SlotSelWidth'(np_head_i[q].tag[SlotIdxWidth-1:0]);
    assign head_gen   = np_head_i[q].tag[7:SlotIdxWidth];
    assign head_entry = slot[head_port][head_slot];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        np_live_q[q] <= 1'b0;
      end else begin
        np_live_q[q] <= np_head_i[q].valid && np_head_i[q].peer &&
            (32'(np_head_i[q].port) < NumPorts) && (head_entry.state == SlotPeer) &&
            head_entry.req_queued && (head_entry.withdraw == '0) && (head_entry.gen == head_gen);
      end
    end
  end

  assign np_live_o = np_live_q;

  // PEER COMPLETION CHECK
  // A completion is registered, matched among its requester's slots in the next
  // cycle, applied to the slot table in the cycle after, and answered one cycle
  // later, in order. The match is applied only if the slot still holds the same
  // open read and neither port is being flushed, because the read can close
  // between the two cycles. A second completion of the same read from the same
  // target may be matched while the first waits to be applied, so it takes the
  // first one's byte count and address.
  logic [NumPorts-1:0] chk_valid_q;
  peer_cpl_chk_t [NumPorts-1:0] chk_q;
  logic [NumPorts-1:0] apply_valid_q;  // a check whose answer is made in this cycle
  peer_evt_t [NumPorts-1:0] apply_q;
  peer_evt_t [NumPorts-1:0] apply_d;
  logic [NumPorts-1:0] rsp_valid_q;
  peer_cpl_rsp_t [NumPorts-1:0] rsp_q;
  peer_cpl_rsp_t [NumPorts-1:0] rsp_d;

  assign peer_chk_ready_o = {NumPorts{active_q}};

  for (genvar q = 0; q < NumPorts; q++) begin : gen_peer
    logic [PortIdxWidth-1:0] req_port;
    logic req_port_ok;
    logic [NumSlots-1:0] match;
    logic any_match;
    logic [SlotSelWidth-1:0] match_slot;
    slot_t entry;
    logic forward;
    logic [RemainWidth-1:0] entry_remain;
    logic [6:0] entry_lower_addr;
    logic [RemainWidth-1:0] carried;
    logic accept;
    logic last;

    assign req_port = chk_q[q].requester_port;
    assign req_port_ok = (32'(req_port) < NumPorts);

    // MATCH
    for (genvar s = 0; s < NumSlots; s++) begin : gen_match
      assign match[s] = req_port_ok && (slot[PortSelWidth'(req_port)][s].state == SlotPeer) &&
          (slot[PortSelWidth'(req_port)][s].target == PortIdxWidth'(q)) &&
          (slot[PortSelWidth'(req_port)][s].requester_id == chk_q[q].requester_id) &&
          (slot[PortSelWidth'(req_port)][s].tag == chk_q[q].tag);
    end

    always_comb begin
      any_match  = 1'b0;
      match_slot = '0;
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (!any_match && match[s]) begin
          any_match  = 1'b1;
          match_slot = SlotSelWidth'(s);
        end
      end
    end

    assign entry = req_port_ok ? slot[PortSelWidth'(req_port)][match_slot] : '0;

    // The completion being applied from this target names the same read. A last
    // one frees the slot, so nothing more matches it.
    assign forward = apply_q[q].valid && (apply_q[q].port == req_port) && match[SlotSelWidth'(apply_q[q].slot)];
    assign entry_remain = forward ? apply_q[q].remain : entry.remain;
    assign entry_lower_addr = forward ? apply_q[q].lower_addr : entry.lower_addr;

    assign carried = carried_bytes(chk_q[q].length, entry_lower_addr[1:0]);

    // A record refuses matching completions while it is live, and while it is held
    // for as long as the completion checked was committed before its expiry. A
    // new read of the same triple may be open by then. Completions may leave the
    // queue out of order, so the check compares the completion's own commit
    // index with the mark, both taken from the queue's release count.
    logic [NumSlots-1:0] record_hits;
    logic [RxCplCountWidth-1:0] chk_ahead;

    assign chk_ahead = chk_q[q].seq - cpl_count_i[q].oldest;

    for (genvar s = 0; s < NumSlots; s++) begin : gen_record
      quarantine_t record;
      logic [RxCplCountWidth-1:0] mark_ahead;

      assign record = quarantine[PortSelWidth'(req_port)][s];
      assign mark_ahead = record.mark - cpl_count_i[q].oldest;
      assign record_hits[s] = req_port_ok && record.valid &&
          (!record.held || (chk_ahead < mark_ahead)) &&
          (record.requester_id == chk_q[q].requester_id) && (record.tag == chk_q[q].tag) &&
          (record.target == PortIdxWidth'(q));
    end

    assign accept = chk_valid_q[q] && any_match && !(forward && apply_q[q].last) &&
        (record_hits == '0) && !discard[q] && !port_down[req_port];
    assign last = (chk_q[q].status != CplSc) || (carried >= entry_remain);

    always_comb begin
      apply_d[q] = '0;
      apply_d[q].valid = accept;
      apply_d[q].port = req_port;
      apply_d[q].slot = SlotIdxWidth'(match_slot);
      apply_d[q].gen = entry.gen;
      apply_d[q].last = last;
      apply_d[q].remain = entry_remain - carried;
      apply_d[q].lower_addr = entry_lower_addr + 7'(carried);
    end

    // APPLY
    // The slot table checks the state and generation of the named slot itself.
    // The same check is made here for the answer only.
    slot_state_e applied_state;
    logic [PeerGenWidth-1:0] applied_gen;
    logic live;

    assign applied_state = slot[PortSelWidth'(apply_q[q].port)][apply_q[q].slot].state;
    assign applied_gen = slot[PortSelWidth'(apply_q[q].port)][apply_q[q].slot].gen;
    assign live = apply_q[q].valid && !discard[q] && !port_down[apply_q[q].port] &&
        (applied_state == SlotPeer) && (applied_gen == apply_q[q].gen);

    always_comb begin
      peer[q] = apply_q[q];
      peer[q].valid = apply_q[q].valid && !discard[q] && !port_down[apply_q[q].port];
      rsp_d[q] = '0;
      rsp_d[q].accept = live;
      rsp_d[q].last = live && apply_q[q].last;
      rsp_d[q].peer.valid = live;
      rsp_d[q].peer.slot = apply_q[q].slot;
      rsp_d[q].peer.gen = apply_q[q].gen;
    end

    `CAL_ASSERT(peer_match_unique, chk_valid_q[q] |-> $onehot0(match))
    `CAL_ASSERT(apply_after_check, apply_q[q].valid |-> apply_valid_q[q])
    // A read closed since its match refuses the completion
    `CAL_ASSERT(apply_closed_refused,
                apply_q[q].valid && (applied_state != SlotPeer) |-> !rsp_d[q].accept)
`ifndef SYNTHESIS
    // A completion matched with the byte count of the one before it is applied
    // only after that one was applied
    logic forward_q;
    logic live_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        forward_q <= 1'b0;
        live_q <= 1'b0;
      end else begin
        forward_q <= forward && accept;
        live_q <= live;
      end
    end

    `CAL_ASSERT(forward_after_apply, forward_q && live |-> live_q)

    // A live record's triple has no open read, so only a held record refuses a match
    logic [NumSlots-1:0] live_hits;

    for (genvar s = 0; s < NumSlots; s++) begin : gen_live
      assign live_hits[s] = record_hits[s] && !quarantine[PortSelWidth'(req_port)][s].held;
    end

    `CAL_ASSERT(live_record_no_match, chk_valid_q[q] && (live_hits != '0) |-> !any_match)

    // The pending counts of the read slots rely on one requester port's
    // completions being accepted in the order this port received them. Commit
    // indices are compared here without wrap.
    longint unsigned order_base_q;  // oldest index of the last cycle
    logic [RxCplCountWidth-1:0] order_oldest_q;
    longint unsigned order_last_q[NumPorts];  // newest accepted, by requester port
    longint unsigned order_chk;

    assign order_chk = order_base_q +
        64'(RxCplCountWidth'(cpl_count_i[q].oldest - order_oldest_q)) + 64'(chk_ahead);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        order_base_q   <= 0;
        order_oldest_q <= '0;
        for (int unsigned p = 0; p < NumPorts; p++) begin
          order_last_q[p] <= 0;
        end
      end else begin
        order_base_q <= order_base_q +
            64'(RxCplCountWidth'(cpl_count_i[q].oldest - order_oldest_q));
        order_oldest_q <= cpl_count_i[q].oldest;
        if (accept) begin
          order_last_q[PortSelWidth'(req_port)] <= order_chk;
        end
        for (int unsigned p = 0; p < NumPorts; p++) begin
          if (discard[q] || discard[p]) begin
            order_last_q[p] <= 0;
          end
        end
      end
    end

    `CAL_ASSERT(accept_in_receipt_order,
                accept |-> (order_chk >= order_last_q[PortSelWidth'(req_port)]))
`endif
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_valid_q <= '0;
      chk_q <= '0;
      apply_valid_q <= '0;
      apply_q <= '0;
      rsp_valid_q <= '0;
      rsp_q <= '0;
    end else begin
      chk_valid_q <= peer_chk_valid_i & peer_chk_ready_o;
      chk_q <= peer_chk_i;
      apply_valid_q <= chk_valid_q;
      apply_q <= apply_d;
      rsp_valid_q <= apply_valid_q;
      rsp_q <= rsp_d;
    end
  end

  assign peer_rsp_valid_o = rsp_valid_q;
  assign peer_rsp_o = rsp_q;

  // CANCELLED READS
  // A slot closed early is not reused while any of its completions is still in
  // transit, so its mark holds until the last of them has been dropped.
  for (genvar p = 0; p < NumPorts; p++) begin : gen_cancel
    for (genvar s = 0; s < NumSlots; s++) begin : gen_slot
      assign peer_cancel_o[p][s].valid = slot[p][s].cancel;
      assign peer_cancel_o[p][s].gen   = slot[p][s].gen;
    end
  end

  // SYNTHESIZED COMPLETIONS
  // Closures wait in their slots, and one at a time is offered on syn_o. The
  // slot is freed only when cal_err takes the offer. A closure whose requester
  // was flushed (drop set) is loaded the same way but not offered, and is taken
  // at once, so that its error (R error or timeout) is still reported. An offer refused for
  // SynOfferCycles cycles makes way for another waiting closure, because the
  // requester's queue in cal_err may stay full while its link grants no
  // completion credits, and it must not hold the closures of other ports.
  localparam int unsigned SynOfferCycles = 4;
  localparam int unsigned SynWaitWidth = $clog2(SynOfferCycles);

  logic [NumPorts-1:0][NumSlots-1:0] syn_wait;
  logic [NumPorts-1:0] syn_any;
  logic [NumPorts-1:0][SlotSelWidth-1:0] syn_first;
  logic [PortSelWidth-1:0] syn_ptr_q;
  logic syn_pick_valid;
  logic [PortSelWidth-1:0] syn_pick_port;
  logic syn_valid_q;
  logic syn_quiet_q;  // loaded closure only reports its error
  syn_cpl_t syn_q;
  logic [SlotIdxWidth-1:0] syn_slot_q;
  err_type_e syn_err_q;
  logic [SynWaitWidth-1:0] syn_refused_q;
  err_report_t err_q;
  logic syn_accept;
  logic syn_flushed;
  logic syn_swap;
  logic syn_load_new;
  slot_t syn_entry;

  assign syn_accept  = syn_valid_q && (syn_quiet_q || syn_ready_i);
  assign syn_flushed = syn_valid_q && flush[PortSelWidth'(syn_q.port)];

  // The closure on offer is not picked again
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        syn_wait[p][s] = (slot[p][s].state == SlotSyn) && !flush[p] &&
            !(syn_valid_q && (syn_q.port == PortIdxWidth'(p)) &&
              (syn_slot_q == SlotIdxWidth'(s)));
      end
    end
  end

  always_comb begin
    syn_any   = '0;
    syn_first = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (!syn_any[p] && syn_wait[p][s]) begin
          syn_any[p]   = 1'b1;
          syn_first[p] = SlotSelWidth'(s);
        end
      end
    end
  end

  always_comb begin
    syn_pick_valid = 1'b0;
    syn_pick_port  = syn_ptr_q;
    for (int unsigned offset = 0; offset < NumPorts; offset++) begin
      int unsigned p;
      p = int'(syn_ptr_q) + offset;
      if (p >= NumPorts) begin
        p = p - NumPorts;
      end
      if (!syn_pick_valid && syn_any[p]) begin
        syn_pick_valid = 1'b1;
        syn_pick_port  = PortSelWidth'(p);
      end
    end
  end

  assign syn_swap = syn_valid_o && !syn_ready_i && (32'(syn_refused_q) == SynOfferCycles - 1);
  assign syn_load_new = syn_pick_valid && (!syn_valid_q || syn_accept || syn_flushed || syn_swap);
  assign syn_entry = slot[syn_pick_port][syn_first[syn_pick_port]];

  // A taken closure frees its slot, also in the cycle of its requester's flush
  always_comb begin
    syn_load = '0;
    syn_load.valid = syn_accept;
    syn_load.port = syn_q.port;
    syn_load.slot = syn_slot_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syn_valid_q <= 1'b0;
      syn_quiet_q <= 1'b0;
      syn_q <= '0;
      syn_slot_q <= '0;
      syn_err_q <= ErrNone;
      syn_refused_q <= '0;
      syn_ptr_q <= '0;
      err_q <= '0;
    end else begin
      err_q.valid <= syn_accept && (syn_err_q != ErrNone);
      err_q.port <= syn_q.port;
      err_q.err <= syn_err_q;
      err_q.has_hdr <= 1'b0;
      err_q.hdr <= '0;
      if (syn_load_new) begin
        syn_valid_q <= 1'b1;
        syn_quiet_q <= syn_entry.drop;
        syn_q.port <= PortIdxWidth'(syn_pick_port);
        syn_q.requester_id <= syn_entry.requester_id;
        syn_q.tag <= syn_entry.tag;
        syn_q.tc <= syn_entry.tc;
        syn_q.attr <= syn_entry.attr;
        syn_q.status <= syn_entry.status;
        syn_q.byte_count <= syn_entry.unsent[ByteCountWidth-1:0];
        syn_q.lower_addr <= syn_entry.unsent_addr;
        syn_slot_q <= SlotIdxWidth'(syn_first[syn_pick_port]);
        syn_err_q <= syn_entry.err;
        syn_refused_q <= '0;
        syn_ptr_q <= (32'(syn_pick_port) == NumPorts - 1) ? '0 : syn_pick_port + 1'b1;
      end else if (syn_accept || syn_flushed) begin
        syn_valid_q <= 1'b0;
      end else if (syn_valid_q && (32'(syn_refused_q) != SynOfferCycles - 1)) begin
        syn_refused_q <= syn_refused_q + 1'b1;
      end
    end
  end

  assign syn_valid_o = syn_valid_q && !syn_quiet_q;
  assign syn_o = syn_q;
  assign err_o = err_q;

  /* verilator lint_on UNUSEDSIGNAL */

  // OPEN SLOTS PER PORT
  // A port is busy while a slot it opened is not free, or while a peer read of
  // another port that targets it is open or still owes its UR completion.
  logic [NumPorts-1:0] busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      for (int unsigned q = 0; q < NumPorts; q++) begin
        busy_q[q] <= 1'b0;
        for (int unsigned p = 0; p < NumPorts; p++) begin
          for (int unsigned s = 0; s < NumSlots; s++) begin
            if ((p == q) && (slot[p][s].state != SlotFree)) begin
              busy_q[q] <= 1'b1;
            end
            if ((slot[p][s].target == PortIdxWidth'(q)) && ((slot[p][s].state == SlotPeer) ||
                (((slot[p][s].state == SlotSyn) || (slot[p][s].state == SlotClosing)) &&
                 (slot[p][s].status == CplUr)))) begin
              busy_q[q] <= 1'b1;
            end
          end
        end
      end
    end
  end

  assign port_busy_o = busy_q;

  // ASSERTIONS
  // An offer is held until it is taken, unless it makes way for another
  // closure or its requester is flushed.
  `CAL_ASSERT(syn_stable,
              syn_valid_o && !syn_ready_i && !syn_swap && !syn_flushed |=> syn_valid_o && $stable
              (syn_o))
  `CAL_ASSERT(syn_offer_waits,
              syn_valid_q |-> slot[PortSelWidth'(syn_o.port)][syn_slot_q].state == SlotSyn)
  `CAL_ASSERT(syn_quiet_error, syn_valid_q && syn_quiet_q |-> (syn_err_q != ErrNone))
  `CAL_ASSERT(rready_never_drops, active_q |=> &mem_rready_o)
  `CAL_ASSERT_KNOWN(push_valid_known, push_valid_o)
  `CAL_ASSERT_KNOWN(syn_valid_known, syn_valid_o)



endmodule
