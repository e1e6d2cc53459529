// Park of peer reads that found no egress room or no read slot, offered again.
`include "cal_assert.svh"

module cal_order_issue_park
  import cal_pkg::*;
#(
    parameter int unsigned NumPorts = 8,
    parameter int unsigned Depth    = 16
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                drop_i,      // the requester port left normal
    input logic [NumPorts-1:0] port_down_i, // targets that are not normal

    // Entry from the non-posted handler
    input  logic                        put_i,
    input  logic                        put_slot_i,  // the read already has its read slot
    input  logic     [PortIdxWidth-1:0] put_dest_i,
    input  tlp_hdr_t                    put_hdr_i,
    output logic                        room_o,
    output logic     [    NumPorts-1:0] dest_held_o, // an entry for the port is parked

    // Push engine
    output logic                        offer_valid_o,
    output logic     [PortIdxWidth-1:0] offer_dest_o,
    output tlp_hdr_t                    offer_hdr_o,
    input  logic                        grant_i,
    input  logic                        taken_i,        // start beat of the granted entry taken
    input  logic                        withdraw_i,     // granted entry handed back
    output logic                        others_wait_o,  // another entry could be offered

    // Read slots, for an entry parked without one
    output logic slot_valid_o,
    input  logic slot_try_i,    // the request is presented to the read slots
    input  logic slot_ready_i,
    input  logic slot_open_i,

    output logic busy_o
);

  localparam int unsigned IdxWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned PortSelWidth = (NumPorts > 1) ? $clog2(NumPorts) : 1;

  // ENTRIES
  logic     [   Depth-1:0]                   valid_q;
  logic     [   Depth-1:0][PortIdxWidth-1:0] dest_q;
  tlp_hdr_t [   Depth-1:0]                   hdr_q;
  logic     [   Depth-1:0][       Depth-1:0] ahead_q;  // ahead_q[i][j]: j is older, same target
  logic     [   Depth-1:0]                   slotted_q;  // holds a read slot
  logic     [NumPorts-1:0]                   held_q;
  logic                                      sent_q;  // an entry is with the engine
  logic     [IdxWidth-1:0]                   sent_idx_q;
  logic     [IdxWidth-1:0]                   ptr_q;
  logic     [IdxWidth-1:0]                   pick_q;  // entry offered next

  logic     [   Depth-1:0]                   down;
  logic     [   Depth-1:0]                   first;  // oldest entry for its target
  logic     [   Depth-1:0]                   sent_one;
  logic     [   Depth-1:0]                   leave;
  logic     [   Depth-1:0]                   valid_d;
  logic     [   Depth-1:0][PortIdxWidth-1:0] dest_d;
  logic     [NumPorts-1:0]                   held_d;
  logic     [IdxWidth-1:0]                   put_idx;
  logic     [IdxWidth-1:0]                   pick_d;
  logic     [   Depth-1:0]                   pick_ready;  // offerable by registered state
  logic     [   Depth-1:0]                   at_ptr;  // at or after the pointer
  logic     [   Depth-1:0]                   pick_late;
  logic                                      slot_taken;
  logic                                      slot_refused;
  logic                                      slot_missed;

  // Index of the lowest set bit, with no chained found flag
  function automatic logic [IdxWidth-1:0] lowest_index(input logic [Depth-1:0] bits);
    logic [Depth-1:0] below;
    lowest_index = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      below = (Depth'(1) << i) - Depth'(1);
      if (bits[i] && ((bits & below) == '0)) begin
        lowest_index = lowest_index | IdxWidth'(i);
      end
    end
  endfunction

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      down[i] = port_down_i[dest_q[i][PortSelWidth-1:0]];
      first[i] = (ahead_q[i] == '0);
      sent_one[i] = sent_q && (sent_idx_q == IdxWidth'(i));
    end
  end

  // Free entry, lowest first
  always_comb begin
    room_o  = 1'b0;
    put_idx = '0;
    for (int unsigned i = Depth; i > 0; i--) begin
      if (!valid_q[i-1]) begin
        room_o  = 1'b1;
        put_idx = IdxWidth'(i - 1);
      end
    end
  end

  // SLOT REQUEST
  // An entry without a read slot asks the read slots before the engine. A read
  // that they refuse (a quarantine record, or a target that left normal) is
  // answered there and leaves. One that finds no slot stays, and the offer
  // moves on as after a hand-back.
  assign slot_valid_o = valid_q[pick_q] && first[pick_q] && !slotted_q[pick_q] && !drop_i;
  assign slot_taken   = slot_valid_o && slot_try_i && slot_ready_i && slot_open_i;
  assign slot_refused = slot_valid_o && slot_try_i && slot_ready_i && !slot_open_i;
  assign slot_missed  = slot_valid_o && slot_try_i && !slot_ready_i;

  // STATE
  // An entry leaves when its start beat is taken, when its target leaves normal
  // (the read slots answer it) or when the requester leaves normal. One that
  // the engine holds waits for the engine's outcome. An entry without a slot
  // stays at its target's flush until the read slots answer it.
  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      leave[i] = valid_q[i] && (drop_i || (taken_i && sent_one[i])
          || (down[i] && slotted_q[i] && !sent_one[i])
          || (slot_refused && (pick_q == IdxWidth'(i))));
    end
  end

  always_comb begin
    valid_d = valid_q & ~leave;
    dest_d  = dest_q;
    if (put_i) begin
      valid_d[put_idx] = 1'b1;
      dest_d[put_idx]  = put_dest_i;
    end
    held_d = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (valid_d[i]) begin
        held_d[dest_d[i][PortSelWidth-1:0]] = 1'b1;
      end
    end
  end

  // Next offer, rotating from the entry after the last one handed back, so
  // that a target without room does not keep the offer from another target.
  // The pick is registered and checked again when it is offered. It looks at
  // registered state only, because the leave terms come late from the engine
  // and the read slots. An entry that leaves in the cycle of its pick costs
  // one cycle without an offer.
  //
  // The rotation is two lowest-index searches, over the entries at or after
  // the pointer and then over all of them, so the pointer only masks the
  // candidates. Keep it off the search itself, because indexing the entries
  // by the pointer plus an offset missed the clock in the large build.
  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      pick_ready[i] = valid_q[i] && first[i] && !sent_one[i];
      at_ptr[i] = (IdxWidth'(i) >= ptr_q);
    end
  end

  assign pick_late = pick_ready & at_ptr;

  always_comb begin
    if (pick_late != '0) begin
      pick_d = lowest_index(pick_late);
    end else if (pick_ready != '0) begin
      pick_d = lowest_index(pick_ready);
    end else begin
      pick_d = ptr_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      dest_q <= '0;
      hdr_q <= '0;
      ahead_q <= '0;
      slotted_q <= '0;
      held_q <= '0;
      sent_q <= 1'b0;
      sent_idx_q <= '0;
      ptr_q <= '0;
      pick_q <= '0;
    end else begin
      valid_q <= valid_d;
      dest_q  <= dest_d;
      held_q  <= held_d;
      pick_q  <= pick_d;
      // A read behind the one the engine holds can leave first at its
      // target's flush, so a leaving entry clears its own row as well
      for (int unsigned i = 0; i < Depth; i++) begin
        for (int unsigned j = 0; j < Depth; j++) begin
          if (leave[i] || leave[j]) begin
            ahead_q[i][j] <= 1'b0;
          end
        end
      end
      if (slot_taken) begin
        slotted_q[pick_q] <= 1'b1;
      end
      if (put_i) begin
        hdr_q[put_idx] <= put_hdr_i;
        slotted_q[put_idx] <= put_slot_i;
        for (int unsigned j = 0; j < Depth; j++) begin
          ahead_q[put_idx][j] <= valid_q[j] && !leave[j] && (dest_q[j] == put_dest_i);
          ahead_q[j][put_idx] <= 1'b0;
        end
      end

      if (drop_i || taken_i || withdraw_i) begin
        sent_q <= 1'b0;
      end else if (grant_i) begin
        sent_q <= 1'b1;
        sent_idx_q <= pick_q;
      end
      if (withdraw_i && sent_q) begin
        ptr_q <= (32'(sent_idx_q) + 1 >= Depth) ? '0 : sent_idx_q + 1'b1;
      end else if (slot_missed) begin
        ptr_q <= (32'(pick_q) + 1 >= Depth) ? '0 : pick_q + 1'b1;
      end
    end
  end

  // OFFER
  assign offer_valid_o = valid_q[pick_q] && first[pick_q] && slotted_q[pick_q] && !down[pick_q]
      && !sent_q && !drop_i;
  assign offer_dest_o = dest_q[pick_q];
  assign offer_hdr_o = hdr_q[pick_q];
  assign dest_held_o = held_q;

  // Any other entry with a slot that is first for its target and whose target is normal
  always_comb begin
    others_wait_o = 1'b0;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (valid_q[i] && first[i] && slotted_q[i] && !down[i] && !sent_one[i]) begin
        others_wait_o = 1'b1;
      end
    end
  end

  assign busy_o = (valid_q != '0);

  // ASSERTIONS
  `CAL_ASSERT(park_put_room, put_i |-> room_o && !drop_i)
  `CAL_ASSERT(park_grant_offered, grant_i |-> offer_valid_o)
  `CAL_ASSERT(park_offer_normal, offer_valid_o |-> !port_down_i[offer_dest_o[PortSelWidth-1:0]])
  `CAL_ASSERT(park_sent_valid, sent_q |-> valid_q[sent_idx_q])
  `CAL_ASSERT(park_one_sent, grant_i |-> !sent_q)
  `CAL_ASSERT(park_return_sent, (taken_i || withdraw_i) |-> sent_q || drop_i)
  `CAL_ASSERT(park_held_exact, (held_q != '0) == (valid_q != '0))
  `CAL_ASSERT(park_sent_slotted, sent_q |-> slotted_q[sent_idx_q])
  `CAL_ASSERT(park_slot_one_offer, !(slot_valid_o && offer_valid_o))
  `CAL_ASSERT(park_slot_tried_offered, slot_try_i |-> slot_valid_o)

`ifndef SYNTHESIS
  // Rotation model of the pick, searched offset by offset from the pointer
  logic [IdxWidth-1:0] pick_model;

  always_comb begin
    logic found;
    found = 1'b0;
    pick_model = ptr_q;
    for (int unsigned offset = 0; offset < Depth; offset++) begin
      int unsigned idx;
      idx = 32'(ptr_q) + offset;
      if (idx >= Depth) begin
        idx = idx - Depth;
      end
      if (!found && pick_ready[idx]) begin
        found = 1'b1;
        pick_model = IdxWidth'(idx);
      end
    end
  end

  `CAL_ASSERT(park_pick_rotation, pick_d == pick_model)
`endif

  // Reads to one target leave in the order they were parked
  `CAL_ASSERT(park_taken_first, taken_i && sent_q |-> first[sent_idx_q])
  for (genvar i = 0; i < Depth; i++) begin : gen_park_checks
    for (genvar j = 0; j < Depth; j++) begin : gen_pair
      `CAL_ASSERT(park_ahead_same,
                  ahead_q[i][j] |-> valid_q[i] && valid_q[j] && (dest_q[i] == dest_q[j]))
    end

    // An entry without a slot leaves only when the read slots answer it or the
    // requester leaves normal, so it is answered exactly once
    `CAL_ASSERT(park_slotless_kept,
                valid_q[i] && !slotted_q[i] && !drop_i && !(slot_refused && (pick_q == IdxWidth'(i)))
                |=> valid_q[i])

    // An entry leaves only by its taken start beat or a flush of either port
    `CAL_ASSERT(park_no_loss,
                valid_q[i] && !leave[i] |=> valid_q[i] && $stable(dest_q[i]) && $stable(hdr_q[i]))
    // An entry whose start beat was taken is never offered again
    `CAL_ASSERT(park_no_duplicate, taken_i && sent_one[i] |=> !valid_q[i])
  end

endmodule
