// Proof harness showing that every read slot has one owner and each allocation is freed once.
module slots_harness
  import cal_pkg::*;
  import cal_drd_pkg::*;
#(
    parameter int unsigned NumPorts = 2,
    parameter int unsigned NumChannels = 2,
    parameter int unsigned NumSlots = 4
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          tick_i,
    input logic       [TimeoutWidth-1:0] now_next_i,
    input logic                          record_expiry_i,
    input logic       [TimeoutWidth-1:0] record_now_i,
    input logic       [TimeoutWidth-1:0] deadline_i,
    input logic       [    NumPorts-1:0] flush_i,
    input logic       [    NumPorts-1:0] discard_i,
    input alloc_evt_t [    NumPorts-1:0] alloc_i,
    input issue_evt_t [ NumChannels-1:0] issue_i,
    input land_evt_t  [ NumChannels-1:0] land_i,
    input start_evt_t [ NumChannels-1:0] start_i,
    input slot_ref_t  [ NumChannels-1:0] done_i,
    input peer_evt_t  [    NumPorts-1:0] peer_i,
    input peer_push_t [    NumPorts-1:0] push_i,
    input peer_sent_t [    NumPorts-1:0] sent_i,
    input peer_push_t [    NumPorts-1:0] join_i,
    input np_report_t [    NumPorts-1:0] np_i,
    input slot_ref_t                     syn_load_i,
    input rx_cpl_count_t [NumPorts-1:0] cpl_count_i,
    input rx_cpl_fence_t [NumPorts-1:0] cpl_fence_i,
    input rx_cpl_note_t [NumPorts-1:0] cpl_note_i
);

  slot_t [NumPorts-1:0][NumSlots-1:0] slot;
  quarantine_t [NumPorts-1:0][NumSlots-1:0] quarantine;

  cal_drd_slots #(
      .NumPorts   (NumPorts),
      .NumChannels(NumChannels),
      .NumSlots   (NumSlots)
  ) u_slots (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .tick_i               (tick_i),
      .now_next_i           (now_next_i),
      .record_expiry_i      (record_expiry_i),
      .record_now_i         (record_now_i),
      .deadline_i           (deadline_i),
      .flush_i              (flush_i),
      .discard_i            (discard_i),
      .alloc_i              (alloc_i),
      .issue_i              (issue_i),
      .land_i               (land_i),
      .start_i              (start_i),
      .done_i               (done_i),
      .peer_i               (peer_i),
      .push_i               (push_i),
      .sent_i               (sent_i),
      .join_i               (join_i),
      .np_i                 (np_i),
      .syn_load_i           (syn_load_i),
      .cpl_count_i          (cpl_count_i),
      .cpl_fence_i          (cpl_fence_i),
      .cpl_note_i           (cpl_note_i),
      .slot_o               (slot),
      .quarantine_o         (quarantine)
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

  // EVENT CONTRACT
  // Every event names a slot of the build in the state its producer expects,
  // and a slot belongs to one channel, so two channels never name it at once.
  function automatic logic names(logic valid, logic [PortIdxWidth-1:0] port,
                                 logic [SlotIdxWidth-1:0] index);
    return valid && (32'(port) < NumPorts) && (32'(index) < NumSlots);
  endfunction

  function automatic logic same(logic valid_a, logic [PortIdxWidth-1:0] port_a,
                                logic [SlotIdxWidth-1:0] slot_a, logic valid_b,
                                logic [PortIdxWidth-1:0] port_b, logic [SlotIdxWidth-1:0] slot_b);
    return valid_a && valid_b && (port_a == port_b) && (slot_a == slot_b);
  endfunction

  always_comb begin
    if (rst_ni) begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (alloc_i[p].valid) begin
          assume (32'(alloc_i[p].slot) < NumSlots);
          assume (slot[p][alloc_i[p].slot].state == SlotFree);
          assume ((slot[p][alloc_i[p].slot].inflight == '0) &&
                  (slot[p][alloc_i[p].slot].queued == '0) && !slot[p][alloc_i[p].slot].req_queued);
          assume (!alloc_i[p].init.cancel && (alloc_i[p].init.inflight == '0) &&
                  (alloc_i[p].init.queued == '0) && !alloc_i[p].init.req_joined &&
                  !alloc_i[p].init.req_taken && (alloc_i[p].init.withdraw == '0));
          assume ((alloc_i[p].init.state == SlotWait) || (alloc_i[p].init.state == SlotPeer) ||
                  (alloc_i[p].init.state == SlotSyn));
        end
        if (peer_i[p].valid) begin
          assume (names(1'b1, peer_i[p].port, peer_i[p].slot));
          assume (slot[peer_i[p].port][peer_i[p].slot].state == SlotPeer);
        end
        if (sent_i[p].peer.valid) begin
          assume (32'(sent_i[p].peer.slot) < NumSlots);
          if (slot[p][sent_i[p].peer.slot].gen == sent_i[p].peer.gen) begin
            assume (slot[p][sent_i[p].peer.slot].state != SlotSyn);
          end
        end
        for (int unsigned q = p + 1; q < NumPorts; q++) begin
          assume (!same(
              peer_i[p].valid,
              peer_i[p].port,
              peer_i[p].slot,
              peer_i[q].valid,
              peer_i[q].port,
              peer_i[q].slot
          ));
        end
      end
      for (int unsigned c = 0; c < NumChannels; c++) begin
        if (issue_i[c].valid) begin
          assume (names(1'b1, issue_i[c].port, issue_i[c].slot));
          assume (slot[issue_i[c].port][issue_i[c].slot].state == SlotWait);
        end
        if (land_i[c].valid) begin
          assume (names(1'b1, land_i[c].port, land_i[c].slot));
          assume (slot[land_i[c].port][land_i[c].slot].state == SlotIssued);
        end
        if (start_i[c].valid) begin
          assume (names(1'b1, start_i[c].port, start_i[c].slot));
          assume (slot[start_i[c].port][start_i[c].slot].state == SlotLanded);
        end
        if (done_i[c].valid) begin
          assume (names(1'b1, done_i[c].port, done_i[c].slot));
          assume (slot[done_i[c].port][done_i[c].slot].state == SlotPushing);
        end
        for (int unsigned d = c + 1; d < NumChannels; d++) begin
          assume (!same(
              issue_i[c].valid,
              issue_i[c].port,
              issue_i[c].slot,
              issue_i[d].valid,
              issue_i[d].port,
              issue_i[d].slot
          ));
          assume (!same(
              land_i[c].valid,
              land_i[c].port,
              land_i[c].slot,
              land_i[d].valid,
              land_i[d].port,
              land_i[d].slot
          ));
          assume (!same(
              start_i[c].valid,
              start_i[c].port,
              start_i[c].slot,
              start_i[d].valid,
              start_i[d].port,
              start_i[d].slot
          ));
          assume (!same(
              done_i[c].valid,
              done_i[c].port,
              done_i[c].slot,
              done_i[d].valid,
              done_i[d].port,
              done_i[d].slot
          ));
        end
      end
      if (syn_load_i.valid) begin
        assume (names(1'b1, syn_load_i.port, syn_load_i.slot));
        assume (slot[syn_load_i.port][syn_load_i.slot].state == SlotSyn);
      end
    end
  end

  // OWNERSHIP MONITOR
  // A slot is owned from its allocation until it is first seen free with no
  // completion in transit, and its generation counts allocations. A cancel mark
  // seen in one cycle must still be there in the next unless the slot was taken.
  logic [NumPorts-1:0][NumSlots-1:0] owned_q;
  logic [NumPorts-1:0][NumSlots-1:0] cancel_kept_q;
  logic [NumPorts-1:0][NumSlots-1:0][PeerGenWidth-1:0] allocs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      cancel_kept_q <= '0;
      allocs_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        for (int unsigned s = 0; s < NumSlots; s++) begin
          cancel_kept_q[p][s] <= slot[p][s].cancel;
          if (alloc_i[p].valid && (alloc_i[p].slot == SlotIdxWidth'(s))) begin
            owned_q[p][s] <= 1'b1;
            cancel_kept_q[p][s] <= 1'b0;
            allocs_q[p][s] <= allocs_q[p][s] + 1'b1;
          end else if ((slot[p][s].state == SlotFree) && (slot[p][s].inflight == '0) &&
                       (slot[p][s].queued == '0)) begin
            owned_q[p][s] <= 1'b0;
          end
        end
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni && !first_q) begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        for (int unsigned s = 0; s < NumSlots; s++) begin
          // Busy only while owned, so a slot is never taken twice, and a free
          // slot that closes again does so for the allocation it still counts
          if (slot[p][s].state != SlotFree) begin
            assert (owned_q[p][s]);
          end
          // For the induction step: a slot that is not owned has no accepted
          // completion counted, so it cannot close again
          if (!owned_q[p][s]) begin
            assert (slot[p][s].inflight == '0);
          end
          assert (slot[p][s].gen == allocs_q[p][s]);
          // An open peer read is never cancelled, and a read closed early stays
          // cancelled until the slot is allocated again
          if (slot[p][s].state == SlotPeer) begin
            assert (!slot[p][s].cancel);
          end
          if (cancel_kept_q[p][s]) begin
            assert (slot[p][s].cancel);
          end
        end
      end
    end
  end

endmodule
