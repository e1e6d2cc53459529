// Read slot table and peer quarantine records.
`include "cal_assert.svh"

module cal_drd_slots
  import cal_pkg::*;
  import cal_drd_pkg::*;
#(
    parameter int unsigned NumPorts = 8,
    parameter int unsigned NumChannels = 6,
    parameter int unsigned NumSlots = 32,
    parameter int unsigned NumDone = NumChannels  // read-outs that can end in one cycle
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           tick_i,
    input  logic          [TimeoutWidth-1:0]               now_next_i,
    input  logic                                           record_expiry_i,
    input  logic          [TimeoutWidth-1:0]               record_now_i,
    input  logic          [TimeoutWidth-1:0]               deadline_i,
    input  logic          [    NumPorts-1:0]               flush_i,
    input  logic          [    NumPorts-1:0]               discard_i,
    input  alloc_evt_t    [    NumPorts-1:0]               alloc_i,
    input  issue_evt_t    [ NumChannels-1:0]               issue_i,
    input  land_evt_t     [ NumChannels-1:0]               land_i,
    input  start_evt_t    [ NumChannels-1:0]               start_i,
    input  slot_ref_t     [     NumDone-1:0]               done_i,
    input  peer_evt_t     [    NumPorts-1:0]               peer_i,
    input  peer_push_t    [    NumPorts-1:0]               push_i,
    input  peer_sent_t    [    NumPorts-1:0]               sent_i,
    input  peer_push_t    [    NumPorts-1:0]               join_i,           // by target
    input  np_report_t    [    NumPorts-1:0]               np_i,             // by target
    input  slot_ref_t                                      syn_load_i,
    input  rx_cpl_count_t [    NumPorts-1:0]               cpl_count_i,
    input  rx_cpl_fence_t [    NumPorts-1:0]               cpl_fence_i,      // by target
    input  rx_cpl_note_t  [    NumPorts-1:0]               cpl_note_i,       // by target
    output slot_t         [    NumPorts-1:0][NumSlots-1:0] slot_o,
    output quarantine_t   [    NumPorts-1:0][NumSlots-1:0] quarantine_o
);

  localparam int unsigned PortSelWidth = (NumPorts > 1) ? $clog2(NumPorts) : 1;

  slot_t [NumPorts-1:0][NumSlots-1:0] slot_q;
  slot_t [NumPorts-1:0][NumSlots-1:0] slot_d;
  quarantine_t [NumPorts-1:0][NumSlots-1:0] quarantine_q;
  quarantine_t [NumPorts-1:0][NumSlots-1:0] quarantine_d;

  // REQUESTER FLUSH
  // A requester's flush drops its peer reads still in its ingress port, which
  // may have been offered to a target in the flush cycle. Two cycles later every
  // read that has not joined its target's queue is taken as gone.
  logic [NumPorts-1:0] flush_d1_q;
  logic [NumPorts-1:0] flush_d2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_d1_q <= '0;
      flush_d2_q <= '0;
    end else begin
      flush_d1_q <= flush_i;
      flush_d2_q <= flush_d1_q;
    end
  end

  function automatic logic hits(logic valid, logic [PortIdxWidth-1:0] port,
                                logic [SlotIdxWidth-1:0] slot, logic [PortIdxWidth-1:0] p,
                                logic [SlotIdxWidth-1:0] s);
    return valid && (port == p) && (slot == s);
  endfunction

  // COMPLETION NOTES
  // Each slot compares only the notes of its own target, outside the update
  // loop. A peer read's requester ID is never a port's own, so the cpu mark is
  // not needed.
  logic [NumPorts-1:0][NumSlots-1:0] note_received;
  logic [NumPorts-1:0][NumSlots-1:0] note_left;
  logic [NumPorts-1:0][1:0] note_cpu_unused;

  for (genvar q = 0; q < NumPorts; q++) begin : gen_note_cpu
    assign note_cpu_unused[q] = {cpl_note_i[q].received.cpu, cpl_note_i[q].left.cpu};
  end

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        rx_cpl_note_t note;
        logic open;
        note = '0;
        for (int unsigned q = 0; q < NumPorts; q++) begin
          if (slot_q[p][s].target == PortIdxWidth'(q)) begin
            note = cpl_note_i[q];
          end
        end
        open = (slot_q[p][s].state == SlotPeer);
        note_received[p][s] = open && note.received.valid &&
            (note.received.requester_id == slot_q[p][s].requester_id) &&
            (note.received.tag == slot_q[p][s].tag);
        note_left[p][s] = open && note.left.valid &&
            (note.left.requester_id == slot_q[p][s].requester_id) &&
            (note.left.tag == slot_q[p][s].tag);
      end
    end
  end

  // SLOT UPDATE
  // Each event selects one slot, so only a few fields of each selected event are read.
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    slot_d = slot_q;
    quarantine_d = quarantine_q;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        slot_t cur;
        slot_t nxt;
        logic alloc_hit;
        logic issue_hit;
        logic land_hit;
        logic start_hit;
        logic done_hit;
        logic peer_hit;
        logic syn_hit;
        logic tick_hit;
        logic sent_hit;
        logic push_hit;
        logic pop_hit;
        logic target_flush;
        logic close;
        rx_cpl_fence_t fence_sel;
        logic fence_done;
        logic fence_ok;
        np_report_t np_sel;
        peer_push_t join_sel;
        logic [7:0] own_tag;
        logic left_hit;
        logic moved_hit;
        logic join_hit;
        logic held;
        logic count_up;
        logic count_down;
        rx_cpl_count_t record_count;
        issue_evt_t issue_sel;
        land_evt_t land_sel;
        start_evt_t start_sel;
        peer_evt_t peer_sel;

        cur = slot_q[p][s];
        nxt = cur;
        alloc_hit = alloc_i[p].valid && (alloc_i[p].slot == SlotIdxWidth'(s));
        issue_hit = 1'b0;
        land_hit = 1'b0;
        start_hit = 1'b0;
        done_hit = 1'b0;
        peer_hit = 1'b0;
        issue_sel = '0;
        land_sel = '0;
        start_sel = '0;
        peer_sel = '0;

        // Event decode
        for (int unsigned c = 0; c < NumChannels; c++) begin
          if (hits(
                  issue_i[c].valid,
                  issue_i[c].port,
                  issue_i[c].slot,
                  PortIdxWidth'(p),
                  SlotIdxWidth'(s)
              )) begin
            issue_hit = 1'b1;
            issue_sel = issue_i[c];
          end
          if (hits(
                  land_i[c].valid,
                  land_i[c].port,
                  land_i[c].slot,
                  PortIdxWidth'(p),
                  SlotIdxWidth'(s)
              )) begin
            land_hit = 1'b1;
            land_sel = land_i[c];
          end
          if (hits(
                  start_i[c].valid,
                  start_i[c].port,
                  start_i[c].slot,
                  PortIdxWidth'(p),
                  SlotIdxWidth'(s)
              )) begin
            start_hit = 1'b1;
            start_sel = start_i[c];
          end
        end
        for (int unsigned d = 0; d < NumDone; d++) begin
          if (hits(
                  done_i[d].valid,
                  done_i[d].port,
                  done_i[d].slot,
                  PortIdxWidth'(p),
                  SlotIdxWidth'(s)
              )) begin
            done_hit = 1'b1;
          end
        end
        for (int unsigned q = 0; q < NumPorts; q++) begin
          if (hits(
                  peer_i[q].valid,
                  peer_i[q].port,
                  peer_i[q].slot,
                  PortIdxWidth'(p),
                  SlotIdxWidth'(s)
              )) begin
            peer_hit = 1'b1;
            peer_sel = peer_i[q];
          end
        end
        // The match was made a cycle earlier, so it applies only to the same open read
        peer_hit = peer_hit && (cur.state == SlotPeer) && (cur.gen == peer_sel.gen);
        syn_hit = hits(syn_load_i.valid, syn_load_i.port, syn_load_i.slot, PortIdxWidth'(p),
                       SlotIdxWidth'(s));
        tick_hit = tick_i && (cur.deadline == now_next_i);
        sent_hit = sent_i[p].peer.valid && (sent_i[p].peer.slot == SlotIdxWidth'(s)) &&
            (sent_i[p].peer.gen == cur.gen);
        target_flush = 1'b0;
        push_hit = 1'b0;
        for (int unsigned q = 0; q < NumPorts; q++) begin
          if (flush_i[q] && (cur.target == PortIdxWidth'(q))) begin
            target_flush = 1'b1;
          end
          if (push_i[q].peer.valid && (push_i[q].port == PortIdxWidth'(p)) &&
              (push_i[q].peer.slot == SlotIdxWidth'(s))) begin
            push_hit = 1'b1;
          end
        end
        pop_hit  = sent_i[p].popped.valid && (sent_i[p].popped.slot == SlotIdxWidth'(s));
        np_sel    = '0;
        join_sel  = '0;
        fence_sel = '0;
        for (int unsigned q = 0; q < NumPorts; q++) begin
          if (cur.target == PortIdxWidth'(q)) begin
            np_sel    = np_i[q];
            join_sel  = join_i[q];
            fence_sel = cpl_fence_i[q];
          end
        end
        own_tag = {cur.gen, SlotIdxWidth'(s)};
        left_hit = np_sel.left.valid && np_sel.left.peer && (np_sel.left.port == PortIdxWidth'(p)) &&
            (np_sel.left.tag == own_tag);
        moved_hit = np_sel.moved.valid && np_sel.moved.peer &&
            (np_sel.moved.port == PortIdxWidth'(p)) && (np_sel.moved.tag == own_tag);
        join_hit = join_sel.peer.valid && (join_sel.port == PortIdxWidth'(p)) &&
            (join_sel.peer.slot == SlotIdxWidth'(s)) && (join_sel.peer.gen == cur.gen);
        held = cur.req_taken || (left_hit && np_sel.taken);
        record_count = '0;
        for (int unsigned q = 0; q < NumPorts; q++) begin
          if (quarantine_q[p][s].target == PortIdxWidth'(q)) begin
            record_count = cpl_count_i[q];
          end
        end
        close = 1'b0;

        // Completion fence of an expired read
        // done[0] stands for the expiry tick until the next tick, done[1] until the
        // one after, and from that second tick on the fence counts as done.
        fence_done = 1'b0;
        for (int unsigned j = 0; j < CplFenceTicks; j++) begin
          if (cur.fence_ticks == FenceTickWidth'(j)) begin
            fence_done = fence_sel.done[j];
          end
        end
        fence_ok = cur.expired && (fence_done ||
            (cur.fence_ticks == FenceTickWidth'(CplFenceTicks)) ||
            (tick_i && (cur.fence_ticks == FenceTickWidth'(CplFenceTicks - 1))));
        if ((cur.state == SlotPeer) && cur.expired && tick_i &&
            (cur.fence_ticks != FenceTickWidth'(CplFenceTicks))) begin
          nxt.fence_ticks = cur.fence_ticks + 1'b1;
        end

        // Quarantine expiry
        // A record outlives its deadline while the target's completion queue still
        // holds completions committed before it, so that the check refuses them
        // whenever they reach the head.
        // It also outlives it while the read's request still waits at its target,
        // so that no read of the same triple opens before that request is gone.
        if ((quarantine_q[p][s].valid && !quarantine_q[p][s].held && record_expiry_i &&
             (quarantine_q[p][s].deadline == record_now_i)) ||
            (quarantine_q[p][s].deferred && !cur.req_queued)) begin
          quarantine_d[p][s].deferred = cur.req_queued;
          if (!cur.req_queued) begin
            if (record_count.committed == record_count.oldest) begin
              quarantine_d[p][s].valid = 1'b0;
            end else begin
              quarantine_d[p][s].held = 1'b1;
              quarantine_d[p][s].mark = record_count.committed;
            end
          end
        end
        if (quarantine_q[p][s].held && (record_count.oldest == quarantine_q[p][s].mark)) begin
          quarantine_d[p][s].valid = 1'b0;
          quarantine_d[p][s].held  = 1'b0;
        end

        // Sent report of a peer read. A completion started in the cycle before a
        // closure reports one cycle later, so it is also taken by a slot that is
        // closing, and by one already free after a target flush.
        if (sent_hit && (cur.state inside {SlotFree, SlotPeer, SlotClosing})) begin
          nxt.unsent = sent_i[p].byte_count -
              carried_bytes(sent_i[p].length, sent_i[p].lower_addr[1:0]);
          nxt.unsent_addr = sent_i[p].lower_addr +
              7'(carried_bytes(sent_i[p].length, sent_i[p].lower_addr[1:0]));
        end

        // Read request at its target
        if (left_hit) begin
          nxt.req_queued = 1'b0;
          nxt.req_joined = 1'b0;
          nxt.req_taken  = np_sel.taken;
          nxt.withdraw   = '0;
        end
        if (join_hit && cur.req_queued) begin
          nxt.req_joined = 1'b1;
        end
        if (moved_hit || np_sel.lost) begin
          nxt.req_taken = 1'b0;
        end
        if (moved_hit) begin
          nxt.req_sent = 1'b1;
        end
        if (flush_d2_q[p] && !cur.req_joined && !join_hit) begin
          nxt.req_queued = 1'b0;
        end
        if (target_flush) begin
          nxt.req_queued = 1'b0;
          nxt.req_joined = 1'b0;
          nxt.req_taken  = 1'b0;
        end

        unique case (cur.state)
          SlotFree: begin
            if (alloc_hit) begin
              nxt = alloc_i[p].init;
              nxt.gen = cur.gen + 1'b1;
            end else if (!cur.cancel && (cur.inflight != '0) && target_flush && !flush_i[p]) begin
              // A read whose last completion was accepted but is dropped by the
              // target's flush before it reached the egress queue
              close = 1'b1;
              nxt.state = SlotClosing;
              nxt.status = CplUr;
              nxt.err = ErrNone;
            end else if (flush_i[p] && (cur.inflight != '0)) begin
              // The last completion is still held at the target and may be pushed
              // after the requester is normal again, so it is cancelled there.
              nxt.cancel = 1'b1;
            end
          end

          SlotWait: begin
            if (issue_hit) begin
              nxt.state = SlotIssued;
              nxt.base  = issue_sel.base;
              nxt.block = issue_sel.block;
              nxt.count = '0;
              nxt.drop  = flush_i[p];
            end else if (flush_i[p]) begin
              nxt.state = SlotFree;
            end
          end

          SlotIssued: begin
            if (flush_i[p]) begin
              nxt.drop = 1'b1;
            end
            if (land_hit) begin
              nxt.count = cur.count + 1'b1;
              nxt.rerr  = cur.rerr || land_sel.err;
              unique case (land_sel.outcome)
                LandReady: nxt.state = SlotLanded;
                LandAbort: begin
                  nxt.state = SlotSyn;
                  nxt.status = CplCa;
                  nxt.err = ErrAxiR;
                end
                // A read of a flushed requester gets no completion, but its R
                // error waits in the slot to be reported
                LandDiscard: begin
                  if (nxt.rerr) begin
                    nxt.state = SlotSyn;
                    nxt.drop  = 1'b1;
                    nxt.err   = ErrAxiR;
                  end else begin
                    nxt.state = SlotFree;
                  end
                end
                default:   ;
              endcase
            end
          end

          SlotLanded: begin
            if (flush_i[p]) begin
              nxt.drop = 1'b1;
            end
            if (start_hit) begin
              nxt.state = start_sel.drop ? SlotFree : SlotPushing;
            end
          end

          SlotPushing: begin
            if (done_hit) begin
              nxt.state = SlotFree;
            end
          end

          SlotPeer: begin
            // A completion taken in the cycle of expiry wins; the expiry is kept and
            // closes the slot in a later cycle if bytes are still owed. The deadline
            // first bounds the request's wait at its target and restarts when its
            // first beat moves. A request not yet taken at the wait bound is
            // withdrawn, and the closure is held two cycles for a start that the
            // target reported before it saw the withdrawal. A request taken and not
            // yet moved is closed only after it moved or was dropped. A sent request
            // stays open after expiry until its target's completion fence is done,
            // and then until every completion counted in pending has been checked.
            if (peer_hit) begin
              if (peer_sel.last) begin
                nxt.state = SlotFree;
              end else begin
                nxt.remain = peer_sel.remain;
                nxt.lower_addr = peer_sel.lower_addr;
                nxt.expired = cur.expired || tick_hit;
              end
            end else if (flush_i[p] || target_flush) begin
              close = 1'b1;
              if (flush_i[p]) begin
                nxt.state = SlotFree;
              end else begin
                nxt.state = SlotClosing;
                nxt.status = CplUr;
                nxt.err = ErrNone;
              end
            end else if (moved_hit) begin
              nxt.deadline = deadline_i;
              nxt.expired = 1'b0;
              nxt.fence_ticks = '0;
            end else if (cur.expired || tick_hit) begin
              nxt.expired = 1'b1;
              if (!held && cur.req_queued && !left_hit && (cur.withdraw != 2'd2)) begin
                nxt.withdraw = cur.withdraw + 1'b1;
              end else if (!held && (!cur.req_sent || fence_ok) && (cur.pending == '0)) begin
                close = 1'b1;
                nxt.state = SlotClosing;
                nxt.status = CplCa;
                nxt.err = ErrCplTimeout;
              end
            end
          end

          // The transmit unit may have started a completion of the read in the
          // cycle of closure. Its sent report lands in this state, one cycle later,
          // so the synthesized completion starts at the first byte really unsent.
          SlotClosing: begin
            if (!flush_i[p]) begin
              nxt.state = SlotSyn;
            end else if (cur.err != ErrNone) begin
              nxt.state = SlotSyn;
              nxt.drop  = 1'b1;
            end else begin
              nxt.state = SlotFree;
            end
          end

          // A closure with an error (R error or timeout) stays to be reported
          // when its requester is flushed, and is no longer offered
          SlotSyn: begin
            if (syn_hit) begin
              nxt.state = SlotFree;
            end else if (flush_i[p]) begin
              if (cur.err != ErrNone) begin
                nxt.drop = 1'b1;
              end else begin
                nxt.state = SlotFree;
              end
            end
          end

          default: nxt.state = SlotFree;
        endcase

        // Completions received and not yet checked
        // Counting stops once the read is expired and its fence is done, so that a
        // completion received later cannot hold the timeout. Decrements go on. This
        // relies on one requester port's completions leaving a receive queue in the
        // order they were received: every counted completion leaves before any
        // completion that was not counted.
        count_up   = note_received[p][s] && !fence_ok;
        count_down = note_left[p][s];
        if (count_up && !count_down && (cur.pending != '1)) begin
          nxt.pending = cur.pending + 1'b1;
        end else if (count_down && !count_up && (cur.pending != '0)) begin
          nxt.pending = cur.pending - 1'b1;
        end

        // Early closure: quarantine and cancel
        if (close) begin
          nxt.cancel = 1'b1;
          quarantine_d[p][s].valid = 1'b1;
          quarantine_d[p][s].held = 1'b0;
          quarantine_d[p][s].mark = '0;
          quarantine_d[p][s].requester_id = cur.requester_id;
          quarantine_d[p][s].tag = cur.tag;
          quarantine_d[p][s].target = cur.target;
          quarantine_d[p][s].deadline = deadline_i;
          quarantine_d[p][s].deferred = 1'b0;
        end

        // Completions in transit
        // A slot is reused only when none of its completions is left between the
        // check and the requester's link, so a cancellation holds however long
        // they wait. The target's flush drops those not yet in the egress queue,
        // and the requester's flush those in its egress queue. Those still held
        // at a target are counted through the requester's flush, because the
        // target can push them after the requester is normal again.
        if (!alloc_hit) begin
          nxt.inflight = cur.inflight + InflightWidth'(peer_hit);
          if (push_hit && (cur.inflight != '0)) begin
            nxt.inflight = nxt.inflight - 1'b1;
          end
          if (target_flush) begin
            nxt.inflight = '0;
          end
          nxt.queued = cur.queued + QueuedWidth'(push_hit);
          if (pop_hit && (nxt.queued != '0)) begin
            nxt.queued = nxt.queued - 1'b1;
          end
          if (discard_i[p]) begin
            nxt.queued = '0;
          end
        end

        slot_d[p][s] = nxt;
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        slot_q[p] <= '0;
        quarantine_q[p] <= '0;
      end
    end else begin
      slot_q <= slot_d;
      quarantine_q <= quarantine_d;
    end
  end

  assign slot_o = slot_q;
  assign quarantine_o = quarantine_q;

  // ASSERTIONS
  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_checks
    `CAL_ASSERT(alloc_to_free, alloc_i[p].valid |-> slot_q[p][alloc_i[p].slot].state == SlotFree)
  end

  // A completion is matched one cycle before it is applied. In that cycle its
  // read can only have been closed (a flush or a timeout), never closed and
  // given out again, and the completion is then refused. Neither port of the
  // read is being flushed while it is applied.
  for (genvar q = 0; q < NumPorts; q++) begin : gen_peer_checks
    slot_state_e peer_state;
    logic [PeerGenWidth-1:0] peer_gen;

    assign peer_state = slot_q[PortSelWidth'(peer_i[q].port)][peer_i[q].slot].state;
    assign peer_gen   = slot_q[PortSelWidth'(peer_i[q].port)][peer_i[q].slot].gen;

    `CAL_ASSERT(peer_to_matched_read,
                peer_i[q].valid |-> (peer_state inside {SlotPeer, SlotClosing, SlotFree}) &&
                (peer_gen == peer_i[q].gen))
    `CAL_ASSERT(peer_not_at_flush,
                peer_i[q].valid |-> !flush_i[q] && !flush_i[PortSelWidth'(peer_i[q].port)])
    for (genvar r = q + 1; r < NumPorts; r++) begin : gen_pair
      `CAL_ASSERT(peer_one_per_slot,
                  peer_i[q].valid && peer_i[r].valid |->
                  (peer_i[q].port != peer_i[r].port) || (peer_i[q].slot != peer_i[r].slot))
    end
  end

  for (genvar c = 0; c < NumChannels; c++) begin : gen_chan_checks
    `CAL_ASSERT(issue_to_wait,
                issue_i[c].valid |-> slot_q[issue_i[c].port][issue_i[c].slot].state == SlotWait)
    `CAL_ASSERT(land_to_issued,
                land_i[c].valid |-> slot_q[land_i[c].port][land_i[c].slot].state == SlotIssued)
    `CAL_ASSERT(start_to_landed,
                start_i[c].valid |-> slot_q[start_i[c].port][start_i[c].slot].state == SlotLanded)
  end

  for (genvar d = 0; d < NumDone; d++) begin : gen_done_checks
    `CAL_ASSERT(done_to_pushing,
                done_i[d].valid |-> slot_q[done_i[d].port][done_i[d].slot].state == SlotPushing)
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_sent_checks
    // A sent report never names a read that was closed before the cycle before
    `CAL_ASSERT(sent_to_live,
                sent_i[p].peer.valid && (slot_q[p][sent_i[p].peer.slot].gen == sent_i[p].peer.gen)
                |-> slot_q[p][sent_i[p].peer.slot].state != SlotSyn)
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_transit_checks
    for (genvar s = 0; s < NumSlots; s++) begin : gen_slot
      `CAL_ASSERT(inflight_no_wrap, !(&slot_q[p][s].inflight))
      `CAL_ASSERT(queued_no_wrap, !(&slot_q[p][s].queued))
      `CAL_ASSERT(
          syn_drop_error,
          (slot_q[p][s].state == SlotSyn) && slot_q[p][s].drop |-> slot_q[p][s].err != ErrNone)
      `CAL_ASSERT(fence_tick_bound, slot_q[p][s].fence_ticks <= FenceTickWidth'(CplFenceTicks))
      // A target's queue holds fewer completions than the count can reach
      `CAL_ASSERT(pending_no_wrap, !(&slot_q[p][s].pending))
      // An expired read never closes by its timeout with a completion still counted
      `CAL_ASSERT(pending_holds_timeout,
                  (slot_q[p][s].state == SlotPeer) && (slot_q[p][s].pending != '0) |=>
                  (slot_q[p][s].state != SlotClosing) || (slot_q[p][s].err != ErrCplTimeout))
      `CAL_ASSERT(alloc_pending_clear,
                  alloc_i[p].valid && (alloc_i[p].slot == SlotIdxWidth'(s)) |->
                  (alloc_i[p].init.pending == '0))
      `CAL_ASSERT(alloc_idle,
                  alloc_i[p].valid && (alloc_i[p].slot == SlotIdxWidth'(s)) |->
                  (slot_q[p][s].inflight == '0) && (slot_q[p][s].queued == '0))
    end
  end

  for (genvar q = 0; q < NumPorts; q++) begin : gen_push_checks
    // Only the state, count and allocation of the named slot are checked
    /* verilator lint_off UNUSEDSIGNAL */
    slot_t pushed;
    /* verilator lint_on UNUSEDSIGNAL */

    assign pushed = slot_q[PortSelWidth'(push_i[q].port)][push_i[q].peer.slot];

    // A completion joining an egress queue was counted at its check, and its
    // slot has not been allocated again since, also across a flush of the
    // requester. So no completion is ever counted for a later read.
    `CAL_ASSERT(push_counted,
                push_i[q].peer.valid && (32'(push_i[q].port) < NumPorts) |->
                (pushed.inflight != '0) && (pushed.gen == push_i[q].peer.gen))
  end

  // A read request keeps its slot until it has left its target's queue
  for (genvar p = 0; p < NumPorts; p++) begin : gen_request_checks
    `CAL_ASSERT(alloc_request_gone, alloc_i[p].valid |-> !slot_q[p][alloc_i[p].slot].req_queued)
    for (genvar s = 0; s < NumSlots; s++) begin : gen_slot
      `CAL_ASSERT(request_taken_left, slot_q[p][s].req_taken |-> !slot_q[p][s].req_queued)
      `CAL_ASSERT(request_withdraw_bound, slot_q[p][s].withdraw != 2'd3)
    end
  end

  `CAL_ASSERT(syn_to_pending,
              syn_load_i.valid |-> slot_q[syn_load_i.port][syn_load_i.slot].state == SlotSyn)

  // A slot is owned from its allocation until it is free with no completion in
  // transit, and it leaves free only while owned, so a later close of a free slot
  // still belongs to the allocation whose completions it counts. Each allocation
  // adds one to the generation. An open peer read never carries the cancel mark,
  // and the mark of a read closed early falls only at the next allocation.
`ifndef SYNTHESIS
  logic [NumPorts-1:0][NumSlots-1:0] check_free;
  logic [NumPorts-1:0][NumSlots-1:0] check_idle;
  logic [NumPorts-1:0][NumSlots-1:0] check_taken;
  logic [NumPorts-1:0][NumSlots-1:0] check_cancel;
  logic [NumPorts-1:0][NumSlots-1:0] check_peer_cancelled;
  logic [NumPorts-1:0][NumSlots-1:0] check_gen_ok;
  logic [NumPorts-1:0][NumSlots-1:0] check_owned_q;
  logic [NumPorts-1:0][NumSlots-1:0] check_cancel_kept_q;
  logic [NumPorts-1:0][NumSlots-1:0][PeerGenWidth-1:0] check_gen_q;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        check_free[p][s] = (slot_q[p][s].state == SlotFree);
        check_idle[p][s] = check_free[p][s] && (slot_q[p][s].inflight == '0) &&
            (slot_q[p][s].queued == '0);
        check_taken[p][s] = alloc_i[p].valid && (alloc_i[p].slot == SlotIdxWidth'(s));
        check_cancel[p][s] = slot_q[p][s].cancel;
        check_peer_cancelled[p][s] = (slot_q[p][s].state == SlotPeer) && slot_q[p][s].cancel;
        check_gen_ok[p][s] = (slot_q[p][s].gen == check_gen_q[p][s]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_owned_q <= '0;
      check_cancel_kept_q <= '0;
      check_gen_q <= '0;
    end else begin
      check_owned_q <= check_taken | (check_owned_q & ~check_idle);
      check_cancel_kept_q <= check_cancel & ~check_taken;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        for (int unsigned s = 0; s < NumSlots; s++) begin
          check_gen_q[p][s] <= slot_q[p][s].gen + PeerGenWidth'(check_taken[p][s]);
        end
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_owner_checks
    `CAL_ASSERT(slot_busy_by_alloc, (~check_owned_q[p] & ~check_free[p]) == '0)
    `CAL_ASSERT(slot_gen_per_alloc, &check_gen_ok[p])
    `CAL_ASSERT(slot_peer_not_cancelled, check_peer_cancelled[p] == '0)
    `CAL_ASSERT(slot_cancel_until_alloc, (check_cancel_kept_q[p] & ~check_cancel[p]) == '0)
  end
`endif

endmodule
