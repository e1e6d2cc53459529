// Completion queue of one port, whose completions may pass one parked for a port without room.
`include "cal_assert.svh"

module cal_rx_cplq
  import cal_pkg::*;
#(
    parameter int unsigned Depth = 32,
    localparam int unsigned SlotWidth = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,

    // ARRIVAL
    input  logic                          alloc_i,
    input  tlp_hdr_t                      alloc_hdr_i,
    input  logic     [RxDataPtrWidth-1:0] alloc_data_ptr_i,
    input  logic     [    StampWidth-1:0] alloc_stamp_i,
    input  logic     [              11:0] alloc_credits_i,
    input  logic                          commit_i,
    input  logic                          commit_clear_i,    // no earlier posted entry is left
    input  logic                          cancel_i,
    output logic                          cancel_taken_o,
    output logic     [     SlotWidth-1:0] write_slot_o,

    // ROUTE
    input  logic                   take_i,
    output logic   [SlotWidth-1:0] take_slot_o,
    input  logic                   wb_valid_i,
    input  logic   [SlotWidth-1:0] wb_slot_i,
    input  route_t                 wb_route_i,

    // ISSUE
    output logic head_valid_o,
    output rx_entry_t head_o,
    input logic pop_i,
    input logic hold_i,  // skip peer entries to the parked port
    input logic [PortIdxWidth-1:0] hold_port_i,  // requester port of the parked completion
    input logic head_keep_i,  // the issue logic serves the head
    output logic passable_o,  // a routed entry for another place waits
    output logic [SlotWidth-1:0] head_ahead_o,  // slots from the release pointer to the head
    output logic empty_o,
    output logic [1:0] inuse_o,

    // RELEASE
    output logic        release_o,         // the oldest slot is freed
    output logic [11:0] release_credits_o, // payload credits of the released slot

    // POSTED STAMPS
    input logic                  posted_pop_i,
    input logic [StampWidth-1:0] posted_pops_i,
    input logic [StampWidth-1:0] posted_pops_next_i, // posted_pops_i + 1

    // REQUESTERS THAT LEFT NORMAL
    input  logic [MaxPorts-1:0] port_down_i,
    output logic [MaxPorts-1:0] busy_to_o,
    output logic                live_o
);

  localparam int unsigned SlotCreditWidth = 9;  // 4 KB of payload is 256 credits

  // POINTERS
  logic [SlotWidth:0] write_q;
  logic [SlotWidth:0] release_q;
  logic [SlotWidth:0] route_q;
  logic current_taken_q;

  logic [SlotWidth-1:0] write_slot;
  logic [SlotWidth-1:0] release_slot;
  logic [SlotWidth-1:0] route_slot;
  logic take_current;
  logic release_now;

  assign write_slot = write_q[SlotWidth-1:0];
  assign release_slot = release_q[SlotWidth-1:0];
  assign route_slot = route_q[SlotWidth-1:0];
  assign take_current = take_i && (route_q == write_q);

  assign write_slot_o = write_slot;
  assign take_slot_o = route_slot;
  assign cancel_taken_o = current_taken_q || take_current;
  assign empty_o = (release_q == write_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      release_q <= '0;
      route_q <= '0;
      current_taken_q <= 1'b0;
    end else begin
      if (commit_i) begin
        write_q <= write_q + 1'b1;
      end
      if (release_now) begin
        release_q <= release_q + 1'b1;
      end

      // A cancelled slot is handed to the next TLP, so its route pointer steps back
      if (cancel_i && cancel_taken_o) begin
        route_q <= write_q;
      end else if (take_i) begin
        route_q <= route_q + 1'b1;
      end

      if (commit_i || cancel_i) begin
        current_taken_q <= 1'b0;
      end else if (take_current) begin
        current_taken_q <= 1'b1;
      end
    end
  end

  // SLOT STATE
  logic [Depth-1:0] live_q;  // allocated and not yet released or cancelled
  logic [Depth-1:0] committed_q;
  logic [Depth-1:0] routed_q;
  logic [Depth-1:0] left_q;  // popped, waiting for the release pointer
  logic [Depth-1:0] waiting;
  logic [SlotWidth-1:0] head_slot_q;
  logic head_some_q;

  assign waiting = committed_q & ~left_q;

  // A popped slot is freed at once when it is the oldest
  assign release_now = !empty_o && (left_q[release_slot] ||
      (pop_i && (head_slot_q == release_slot)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      committed_q <= '0;
      routed_q <= '0;
      left_q <= '0;
    end else begin
      if (wb_valid_i) begin
        routed_q[wb_slot_i] <= 1'b1;
      end
      if (alloc_i) begin
        live_q[write_slot] <= 1'b1;
        committed_q[write_slot] <= 1'b0;
        routed_q[write_slot] <= 1'b0;
      end
      if (commit_i) begin
        committed_q[write_slot] <= 1'b1;
      end
      if (cancel_i) begin
        live_q[write_slot]   <= 1'b0;
        routed_q[write_slot] <= 1'b0;
      end
      if (pop_i) begin
        left_q[head_slot_q] <= 1'b1;
      end
      if (release_now) begin
        live_q[release_slot] <= 1'b0;
        committed_q[release_slot] <= 1'b0;
        routed_q[release_slot] <= 1'b0;
        left_q[release_slot] <= 1'b0;
      end
    end
  end

  // Payload credits of every slot, returned at its release
  logic [Depth-1:0][SlotCreditWidth-1:0] credits_q;

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      credits_q[write_slot] <= SlotCreditWidth'(alloc_credits_i);
    end
  end

  assign release_o = release_now;
  assign release_credits_o = 12'(credits_q[release_slot]);

  // PEER BIT AND REQUESTER PORT OF EVERY ROUTED ENTRY
  logic [Depth-1:0] peer_q;
  logic [Depth-1:0][PortIdxWidth-1:0] egress_port_q;
  logic [Depth-1:0] version_q;

  always_ff @(posedge clk_i) begin
    if (wb_valid_i) begin
      peer_q[wb_slot_i] <= (wb_route_i.dest == RoutePeer);
      egress_port_q[wb_slot_i] <= wb_route_i.egress_port;
      version_q[wb_slot_i] <= wb_route_i.cam_version;
    end
  end

  // Entries for the parked completion's requester port, which keep their order behind it
  logic [Depth-1:0] to_hold;

  always_comb begin
    for (int slot = 0; slot < Depth; slot++) begin
      to_hold[slot] = routed_q[slot] && peer_q[slot] && (egress_port_q[slot] == hold_port_i);
    end
  end

  // Registered, because only the push engine's hand-back and the hold read it
  logic passable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passable_q <= 1'b0;
    end else begin
      passable_q <= |(waiting & routed_q & ~to_hold);
    end
  end

  assign passable_o = passable_q;

  // HEAD PICK
  // The head is the first waiting slot from the release pointer, past the
  // routed peer entries for the parked port while they are held. An entry that
  // is not routed stops the pick, because its requester is not known yet.
  function automatic logic [SlotWidth:0] first_from(logic [Depth-1:0] slots,
                                                    logic [SlotWidth-1:0] base);
    logic [  Depth-1:0] upper;
    logic [SlotWidth:0] found;
    upper = slots & ~((Depth'(1) << base) - Depth'(1));
    found = '0;
    for (int slot = Depth - 1; slot >= 0; slot--) begin
      if (slots[slot]) begin
        found = {1'b1, SlotWidth'(slot)};
      end
    end
    for (int slot = Depth - 1; slot >= 0; slot--) begin
      if (upper[slot]) begin
        found = {1'b1, SlotWidth'(slot)};
      end
    end
    return found;
  endfunction

  logic [  Depth-1:0] candidates;
  logic [  Depth-1:0] pickable;
  logic [SlotWidth:0] pick_stay;  // with the head
  logic [SlotWidth:0] pick_pop;  // without the head
  logic [SlotWidth:0] head_d;
  logic               head_passed_d;
  logic               head_passed_q;  // picked past entries for the held port

  always_comb begin
    candidates = waiting | (commit_i ? (Depth'(1) << write_slot) : '0);
    pickable   = candidates;
    if (hold_i) begin
      pickable = pickable & ~to_hold;
    end
  end

  assign pick_stay = first_from(pickable, release_slot);
  assign pick_pop  = first_from(pickable & ~(Depth'(1) << head_slot_q), release_slot);

  // The head slot moves only at a pop or while the head is not valid, so that
  // the fence snapshot and the peer check of the issue logic see one entry
  // A head picked past entries for the held port may turn out, at its
  // write-back, to be for that port too. It is then not offered, even after the
  // hold ends, and the pick starts again from the release pointer, so that the
  // port's completions keep their order. Any waiting entry for the held port
  // counts as passed, which costs a re-pick at most.
  always_comb begin
    if (pop_i) begin
      head_d = pick_pop;
      head_passed_d = hold_i && |(candidates & to_hold & ~(Depth'(1) << head_slot_q));
    end else if (head_valid_o || head_keep_i) begin
      head_d = {head_some_q, head_slot_q};
      head_passed_d = head_passed_q;
    end else begin
      head_d = pick_stay;
      head_passed_d = hold_i && |(candidates & to_hold);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_some_q   <= 1'b0;
      head_slot_q   <= '0;
      head_passed_q <= 1'b0;
    end else begin
      head_some_q   <= head_d[SlotWidth];
      head_slot_q   <= head_d[SlotWidth-1:0];
      head_passed_q <= head_passed_d;
    end
  end

  // ENTRY BODY AND ROUTE
  // Both register files are read at the next head slot in every cycle. A
  // write to that slot in the same cycle is taken from a bypass register,
  // because the read returns the old contents.
  typedef struct packed {
    tlp_hdr_t                  hdr;
    logic [RxDataPtrWidth-1:0] data_ptr;
    logic [StampWidth-1:0]     stamp;
  } body_t;

  body_t  alloc_body;
  body_t  body_rdata;
  body_t  body_bypass_q;
  body_t  head_body;
  route_t route_rdata;
  route_t route_bypass_q;
  route_t head_route;
  logic   body_bypass_sel_q;
  logic   route_bypass_sel_q;

  always_comb begin
    alloc_body.hdr = alloc_hdr_i;
    alloc_body.data_ptr = alloc_data_ptr_i;
    alloc_body.stamp = alloc_stamp_i;
  end

  cal_ram_1r1w #(
      .Width($bits(body_t)),
      .Depth(Depth)
  ) u_body (
      .clk_i  (clk_i),
      .we_i   (alloc_i),
      .waddr_i(write_slot),
      .wdata_i(alloc_body),
      .re_i   (1'b1),
      .raddr_i(head_d[SlotWidth-1:0]),
      .rdata_o(body_rdata)
  );

  cal_ram_1r1w #(
      .Width($bits(route_t)),
      .Depth(Depth)
  ) u_route (
      .clk_i  (clk_i),
      .we_i   (wb_valid_i),
      .waddr_i(wb_slot_i),
      .wdata_i(wb_route_i),
      .re_i   (1'b1),
      .raddr_i(head_d[SlotWidth-1:0]),
      .rdata_o(route_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      body_bypass_sel_q  <= 1'b0;
      route_bypass_sel_q <= 1'b0;
    end else begin
      body_bypass_sel_q  <= alloc_i && (write_slot == head_d[SlotWidth-1:0]);
      route_bypass_sel_q <= wb_valid_i && (wb_slot_i == head_d[SlotWidth-1:0]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      body_bypass_q <= alloc_body;
    end
    if (wb_valid_i) begin
      route_bypass_q <= wb_route_i;
    end
  end

  assign head_body  = body_bypass_sel_q ? body_bypass_q : body_rdata;
  assign head_route = route_bypass_sel_q ? route_bypass_q : route_rdata;

  // POSTED CLEAR
  // Posted pops move by one a cycle, so an entry is clear from the pop that
  // brings the count to its stamp.
  logic [Depth-1:0] clear_q;
  logic [Depth-1:0][StampWidth-1:0] stamp_q;

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      stamp_q[write_slot] <= alloc_stamp_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= '0;
    end else begin
      for (int slot = 0; slot < Depth; slot++) begin
        if (waiting[slot] && posted_pop_i && (stamp_q[slot] == posted_pops_next_i)) begin
          clear_q[slot] <= 1'b1;
        end
      end
      if (commit_i) begin
        clear_q[write_slot] <= commit_clear_i;
      end
    end
  end

  // STALE REQUESTERS
  // A peer completion that was queued here while its requester port was not
  // normal belongs to a read that the requester's flush closed. It is marked
  // stale, so that it is dropped as unexpected and never checked against a
  // read that the requester opened afterwards with the same tag. An entry is
  // marked at its write-back too, so one routed in the requester's last cycle
  // before normal is caught.
  logic [Depth-1:0] stale_q;
  logic wb_stale;
  logic [Depth-1:0] unrouted;

  assign wb_stale = (wb_route_i.dest == RoutePeer) && port_down_i[wb_route_i.egress_port];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '0;
    end else begin
      for (int slot = 0; slot < Depth; slot++) begin
        if (routed_q[slot] && peer_q[slot] && port_down_i[egress_port_q[slot]]) begin
          stale_q[slot] <= 1'b1;
        end
      end
      if (wb_valid_i) begin
        stale_q[wb_slot_i] <= wb_stale;
      end
      if (alloc_i) begin
        stale_q[write_slot] <= 1'b0;
      end
    end
  end

  // Until it is routed, an entry's requester is not known, so an entry waiting
  // for its route keeps every port that left normal from draining
  assign unrouted = live_q & ~routed_q;
  assign busy_to_o = {MaxPorts{|unrouted}};
  assign live_o = |live_q;

  // HEAD
  // A write-back to the head slot is passed straight through to the issue
  // logic. A head for the held port is not offered while the hold lasts, nor
  // when it was picked past others for that port.
  logic head_wb;
  logic head_routed;
  logic head_to_hold;

  assign head_wb = wb_valid_i && (wb_slot_i == head_slot_q);
  assign head_routed = routed_q[head_slot_q] || head_wb;
  assign head_to_hold = routed_q[head_slot_q] ? to_hold[head_slot_q] :
      ((wb_route_i.dest == RoutePeer) && (wb_route_i.egress_port == hold_port_i));
  assign head_valid_o = head_some_q && waiting[head_slot_q] && head_routed &&
      !(head_to_hold && (hold_i || head_passed_q));
  assign head_ahead_o = head_slot_q - release_slot;

  always_comb begin
    head_o = '0;
    head_o.hdr = head_body.hdr;
    head_o.route = routed_q[head_slot_q] ? head_route : wb_route_i;
    head_o.data_ptr = head_body.data_ptr;
    head_o.p_stamp = head_body.stamp;
    head_o.posted_clear = clear_q[head_slot_q];
    head_o.stale = routed_q[head_slot_q] ? stale_q[head_slot_q] : wb_stale;
  end

  // CAM TABLE USE
  always_comb begin
    inuse_o = '0;
    for (int slot = 0; slot < Depth; slot++) begin
      if (live_q[slot] && routed_q[slot]) begin
        inuse_o[version_q[slot]] = 1'b1;
      end
    end
    if (wb_valid_i) begin
      inuse_o[wb_route_i.cam_version] = 1'b1;
    end
  end


  // ASSERTIONS
  // Entries between the release pointer and the head
  logic [Depth-1:0] older;

  always_comb begin
    for (int slot = 0; slot < Depth; slot++) begin
      if (release_slot <= head_slot_q) begin
        older[slot] = (SlotWidth'(slot) >= release_slot) && (SlotWidth'(slot) < head_slot_q);
      end else begin
        older[slot] = (SlotWidth'(slot) >= release_slot) || (SlotWidth'(slot) < head_slot_q);
      end
    end
  end

  // Only entries for the parked port are passed, and those keep their order
  `CAL_ASSERT(cplq_pop_valid, pop_i |-> head_valid_o)
  `CAL_ASSERT(cplq_pass_only_held, pop_i |-> ((waiting & older & ~to_hold) == '0))
  `CAL_ASSERT(cplq_held_in_order, pop_i && head_to_hold |-> ((waiting & older) == '0))
  `CAL_ASSERT(cplq_hold_skips, head_valid_o && hold_i |-> !head_to_hold)
  `CAL_ASSERT(cplq_hold_port_stable, hold_i && $past(hold_i) |-> $stable(hold_port_i))
  `CAL_ASSERT(cplq_keep_valid, head_keep_i && !pop_i |-> head_valid_o)
  `CAL_ASSERT(cplq_release_committed, release_now |-> committed_q[release_slot])
  `CAL_ASSERT(cplq_no_overrun, alloc_i |-> !live_q[write_slot])
  `CAL_ASSERT(cplq_commit_live, commit_i |-> (live_q[write_slot] || alloc_i))
  `CAL_ASSERT(cplq_take_live, take_i |-> (live_q[route_slot] || alloc_i))
  `CAL_ASSERT(cplq_wb_live, wb_valid_i |-> live_q[wb_slot_i] && !routed_q[wb_slot_i])
  `CAL_ASSERT_KNOWN(cplq_head_known, head_o.hdr, head_valid_o)
  `CAL_ASSERT(cplq_not_full, commit_i |-> ((write_q - release_q) < (SlotWidth + 1)'(Depth)))
  `CAL_ASSERT(cplq_credits_fit, alloc_i |-> (alloc_credits_i <= 12'd256))

  // Each waiting entry is at most one posted queue ahead of the pop count
  for (genvar slot = 0; slot < Depth; slot++) begin : gen_slot
    logic [StampWidth-1:0] ahead;
    assign ahead = stamp_q[slot] - posted_pops_i;
    `CAL_ASSERT(cplq_stamp_ahead,
                waiting[slot] && !clear_q[slot] |-> (ahead != '0) && (32'(ahead) <= RxPostedHdrs))
  end

endmodule
