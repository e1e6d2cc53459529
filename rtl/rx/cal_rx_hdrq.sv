// Header queue of one receive class, with register files for its entries.
`include "cal_assert.svh"

module cal_rx_hdrq
  import cal_pkg::*;
#(
    parameter int unsigned Depth = 64,
    parameter bit HoldUntilRelease = 1'b0,  // posted: a popped slot is kept until its data is freed
    parameter bit TrackPosted = 1'b0,  // NP: keep a posted clear bit per entry
    parameter bit TrackTarget = 1'b0,  // NP: answer entries whose peer target left normal
    localparam int unsigned SlotWidth = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,

    // ARRIVAL
    input  logic                          alloc_i,
    input  tlp_hdr_t                      alloc_hdr_i,
    input  logic     [RxDataPtrWidth-1:0] alloc_data_ptr_i,
    input  logic     [    StampWidth-1:0] alloc_stamp_i,
    // Payload credits, kept only where popped slots wait for their release
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [              11:0] alloc_credits_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          commit_i,
    // No earlier posted entry is left. The posted queue ignores it.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                          commit_clear_i,
    /* verilator lint_on UNUSEDSIGNAL */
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
    output logic            head_valid_o,
    output rx_entry_t       head_o,
    input  logic            pop_i,
    output logic            empty_o,
    output logic      [1:0] inuse_o,

    // POSTED RELEASE AND ORDER STAMPS
    // Only the instances that hold slots or track stamps read these
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  release_i,
    input  logic                  posted_pop_i,
    input  logic [StampWidth-1:0] posted_pops_i,
    input  logic [StampWidth-1:0] posted_pops_next_i,  // posted_pops_i + 1
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [          11:0] release_credits_o,   // payload credits of the released slot
    output logic                  released_o,          // every popped slot has been released

    // PEER TARGETS AND REQUESTERS THAT LEFT NORMAL
    // Only the non-posted instance reads these
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [MaxPorts-1:0] port_down_i,
    input  logic                    head_held_i,   // the issue logic is serving the head
    input  logic                    doom_ack_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    doom_valid_o,
    output tlp_hdr_t                doom_hdr_o,
    output logic                    head_doom_o,   // head waits for its UR completion
    output logic                    head_skip_o,   // head was answered, pop it unserved
    output logic     [MaxPorts-1:0] busy_to_o,     // an open request targets the port
    output logic                    live_o
);

  // POINTERS
  logic [SlotWidth:0] write_q;
  logic [SlotWidth:0] read_q;
  logic [SlotWidth:0] route_q;
  logic current_taken_q;

  logic [SlotWidth-1:0] write_slot;
  logic [SlotWidth-1:0] read_slot;
  logic [SlotWidth-1:0] route_slot;
  logic take_current;

  assign write_slot = write_q[SlotWidth-1:0];
  assign read_slot = read_q[SlotWidth-1:0];
  assign route_slot = route_q[SlotWidth-1:0];
  assign take_current = take_i && (route_q == write_q);

  assign write_slot_o = write_slot;
  assign take_slot_o = route_slot;
  assign cancel_taken_o = current_taken_q || take_current;
  assign empty_o = (read_q == write_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q <= '0;
      route_q <= '0;
      current_taken_q <= 1'b0;
    end else begin
      if (commit_i) begin
        write_q <= write_q + 1'b1;
      end
      if (pop_i) begin
        read_q <= read_q + 1'b1;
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

  // ENTRY BODY
  typedef struct packed {
    tlp_hdr_t                  hdr;
    logic [RxDataPtrWidth-1:0] data_ptr;
    logic [StampWidth-1:0]     stamp;
  } body_t;

  // Dwords 0 and 1 and address bits 6:2, all that a UR completion needs
  typedef struct packed {
    logic [31:0] dw0;
    logic [31:0] dw1;
    logic [6:2]  low_address;
  } answer_t;

  body_t  alloc_body;
  body_t  head_body;
  route_t head_route;

  always_comb begin
    alloc_body.hdr = alloc_hdr_i;
    alloc_body.data_ptr = alloc_data_ptr_i;
    alloc_body.stamp = alloc_stamp_i;
  end

  cal_ram_1r1w_stream #(
      .Width($bits(body_t)),
      .Depth(Depth)
  ) u_body (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (alloc_i),
      .waddr_i(write_slot),
      .wdata_i(alloc_body),
      .slot_i (read_slot),
      .step_i (pop_i),
      .rdata_o(head_body)
  );

  // ROUTE WRITE-BACK
  cal_ram_1r1w_stream #(
      .Width($bits(route_t)),
      .Depth(Depth)
  ) u_route (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wb_valid_i),
      .waddr_i(wb_slot_i),
      .wdata_i(wb_route_i),
      .slot_i (read_slot),
      .step_i (pop_i),
      .rdata_o(head_route)
  );

  // CAM version of every routed entry
  logic [Depth-1:0] version_q;

  always_ff @(posedge clk_i) begin
    if (wb_valid_i) begin
      version_q[wb_slot_i] <= wb_route_i.cam_version;
    end
  end

  // RELEASE POINTER
  logic free_valid;
  logic [SlotWidth-1:0] free_slot;
  logic [SlotWidth:0] release_ptr;

  if (HoldUntilRelease) begin : gen_release
    logic [SlotWidth:0] release_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        release_q <= '0;
      end else if (release_i) begin
        release_q <= release_q + 1'b1;
      end
    end

    assign release_ptr = release_q;
    assign free_valid  = release_i;
    assign free_slot   = release_q[SlotWidth-1:0];
  end else begin : gen_no_release
    assign release_ptr = read_q;
    assign free_valid  = pop_i;
    assign free_slot   = read_slot;
  end

  assign released_o = (release_ptr == read_q);

  // Payload credits of every slot, so that a release needs no read of the header
  if (HoldUntilRelease) begin : gen_credits
    localparam int unsigned SlotCreditWidth = 9;  // 4 KB of payload is 256 credits

    logic [Depth-1:0][SlotCreditWidth-1:0] credits_q;

    always_ff @(posedge clk_i) begin
      if (alloc_i) begin
        credits_q[write_slot] <= SlotCreditWidth'(alloc_credits_i);
      end
    end

    assign release_credits_o = 12'(credits_q[free_slot]);

    `CAL_ASSERT(hdrq_credits_fit, alloc_i |-> (alloc_credits_i <= 12'd256))
  end else begin : gen_no_credits
    assign release_credits_o = '0;
  end

  // SLOT STATE
  logic [Depth-1:0] live_q;  // allocated and not yet freed or cancelled
  logic [Depth-1:0] committed_q;
  logic [Depth-1:0] routed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      committed_q <= '0;
      routed_q <= '0;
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
        committed_q[read_slot] <= 1'b0;
        routed_q[read_slot] <= 1'b0;
      end
      if (free_valid) begin
        live_q[free_slot] <= 1'b0;
      end
    end
  end

  // POSTED CLEAR
  // Posted pops move by one a cycle, so an entry is clear from the pop that
  // brings the count to its stamp, and the bit stays set however far later
  // posted pops run past the stamp.
  logic [Depth-1:0] clear_q;

  if (TrackPosted) begin : gen_clear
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
          if (committed_q[slot] && posted_pop_i && (stamp_q[slot] == posted_pops_next_i)) begin
            clear_q[slot] <= 1'b1;
          end
        end
        if (commit_i) begin
          clear_q[write_slot] <= commit_clear_i;
        end
      end
    end
  end else begin : gen_no_clear
    assign clear_q = '0;
  end

  // HEAD
  // A write-back to the head slot is passed straight through to the issue logic.
  logic head_wb;

  assign head_wb = wb_valid_i && (wb_slot_i == read_slot);
  assign head_valid_o = !empty_o && committed_q[read_slot] && (routed_q[read_slot] || head_wb);

  always_comb begin
    head_o = '0;
    head_o.hdr = head_body.hdr;
    head_o.route = routed_q[read_slot] ? head_route : wb_route_i;
    head_o.data_ptr = head_body.data_ptr;
    head_o.p_stamp = head_body.stamp;
    head_o.posted_clear = clear_q[read_slot];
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

  assign live_o = |live_q;

  // PEER TARGET OR REQUESTER OF EVERY ROUTED ENTRY
  logic [Depth-1:0] peer_q;
  logic [Depth-1:0][PortIdxWidth-1:0] egress_port_q;

  always_ff @(posedge clk_i) begin
    if (wb_valid_i) begin
      peer_q[wb_slot_i] <= (wb_route_i.dest == RoutePeer);
      egress_port_q[wb_slot_i] <= wb_route_i.egress_port;
    end
  end

  // PEER TARGET TRACKING
  // Every committed entry compares its route with the ports that are not
  // normal, so a request queued behind fenced writes is answered at once. The
  // head is left alone while the issue logic serves it, because its read slot
  // answers it then.
  //
  // A read is decided in the cycle of its write-back, so one routed while its
  // target is not normal is answered even when the target is normal again in
  // the next cycle. The head is held from the cycle its mark is seen, before
  // the mark is registered.
  if (TrackTarget) begin : gen_target
    logic [Depth-1:0] wb_down_q;  // target not normal at the write-back
    logic [Depth-1:0] doom_q;  // routed to a peer port that left normal
    logic [Depth-1:0] answered_q;  // its UR completion has been taken
    logic [Depth-1:0] doom_hit;
    logic [Depth-1:0] doom_wait;
    logic doom_offer_q;
    logic [SlotWidth-1:0] doom_slot_q;
    logic doom_pick_valid;
    logic [SlotWidth-1:0] doom_pick;

    // Header fields of the UR completion of every entry. The answer reads them
    // by slot at any time, which a register file port shared with the head
    // could not serve.
    answer_t [Depth-1:0] answer_q;
    answer_t alloc_answer;
    answer_t doom_answer;

    always_comb begin
      alloc_answer.dw0 = alloc_hdr_i[0];
      alloc_answer.dw1 = alloc_hdr_i[1];
      alloc_answer.low_address = hdr_is_4dw(alloc_hdr_i) ? alloc_hdr_i[3][6:2] :
          alloc_hdr_i[2][6:2];
    end

    always_ff @(posedge clk_i) begin
      if (alloc_i) begin
        answer_q[write_slot] <= alloc_answer;
      end
    end

    always_comb begin
      busy_to_o = '0;
      for (int slot = 0; slot < Depth; slot++) begin
        logic peer;
        peer = committed_q[slot] && routed_q[slot] && peer_q[slot];
        doom_hit[slot] = peer && (port_down_i[egress_port_q[slot]] || wb_down_q[slot]) &&
            !(head_held_i && (SlotWidth'(slot) == read_slot));
        if (peer && !answered_q[slot]) begin
          busy_to_o[egress_port_q[slot]] = 1'b1;
        end
      end
    end

    // The offered slot is left out of the pick whether or not it is taken in
    // this cycle, because the pick is loaded only at the ack. This keeps the
    // late ack off the priority pick.
    assign doom_wait = doom_q & ~answered_q & ~(doom_offer_q ? (Depth'(1) << doom_slot_q) : '0);

    always_comb begin
      doom_pick_valid = 1'b0;
      doom_pick = '0;
      for (int slot = Depth - 1; slot >= 0; slot--) begin
        if (doom_wait[slot]) begin
          doom_pick_valid = 1'b1;
          doom_pick = SlotWidth'(slot);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wb_down_q <= '0;
      end else if (wb_valid_i) begin
        wb_down_q[wb_slot_i] <= (wb_route_i.dest == RoutePeer) &&
            port_down_i[wb_route_i.egress_port];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        doom_q <= '0;
        answered_q <= '0;
        doom_offer_q <= 1'b0;
        doom_slot_q <= '0;
      end else begin
        doom_q <= doom_q | doom_hit;
        if (doom_offer_q && doom_ack_i) begin
          answered_q[doom_slot_q] <= 1'b1;
        end
        if (pop_i) begin
          doom_q[read_slot] <= 1'b0;
          answered_q[read_slot] <= 1'b0;
        end
        if (!doom_offer_q || doom_ack_i) begin
          doom_offer_q <= doom_pick_valid;
          doom_slot_q  <= doom_pick;
        end
      end
    end

    assign doom_valid_o = doom_offer_q;
    assign doom_answer  = answer_q[doom_slot_q];

    always_comb begin
      doom_hdr_o = '0;
      doom_hdr_o[0] = doom_answer.dw0;
      doom_hdr_o[1] = doom_answer.dw1;
      doom_hdr_o[2][6:2] = doom_answer.low_address;
      doom_hdr_o[3][6:2] = doom_answer.low_address;
    end

    assign head_doom_o = doom_q[read_slot] || doom_hit[read_slot];
    assign head_skip_o = answered_q[read_slot];

    `CAL_ASSERT(hdrq_doom_not_popped, pop_i |-> !doom_q[read_slot] || answered_q[read_slot])
    `CAL_ASSERT(hdrq_down_at_wb_answered,
                pop_i && routed_q[read_slot] && wb_down_q[read_slot] |-> answered_q[read_slot])
    `CAL_ASSERT(hdrq_doom_offer_live,
                doom_offer_q |-> doom_q[doom_slot_q] && !answered_q[doom_slot_q])
  end else if (HoldUntilRelease) begin : gen_write_target
    // A peer write keeps its target from draining from its write-back until it
    // is popped, so that it reaches the target's egress queue while the target
    // is not normal and is discarded there instead of waiting through the
    // release. A write still in reception counts too, because its route is
    // written back before its last beat.
    always_comb begin
      busy_to_o = '0;
      for (int slot = 0; slot < Depth; slot++) begin
        if (routed_q[slot] && peer_q[slot]) begin
          busy_to_o[egress_port_q[slot]] = 1'b1;
        end
      end
    end

    assign doom_valid_o = 1'b0;
    assign doom_hdr_o   = '0;
    assign head_doom_o  = 1'b0;
    assign head_skip_o  = 1'b0;
  end else begin : gen_no_target
    assign doom_valid_o = 1'b0;
    assign doom_hdr_o = '0;
    assign head_doom_o = 1'b0;
    assign head_skip_o = 1'b0;
    assign busy_to_o = '0;
  end

  // ASSERTIONS
  `CAL_ASSERT(hdrq_pop_valid, pop_i |-> head_valid_o)
  `CAL_ASSERT(hdrq_no_overrun, alloc_i |-> !live_q[write_slot])
  `CAL_ASSERT(hdrq_commit_live, commit_i |-> (live_q[write_slot] || alloc_i))
  `CAL_ASSERT(hdrq_take_live, take_i |-> (live_q[route_slot] || alloc_i))
  `CAL_ASSERT(hdrq_wb_live, wb_valid_i |-> live_q[wb_slot_i] && !routed_q[wb_slot_i])
  `CAL_ASSERT_KNOWN(hdrq_head_known, head_o.hdr, head_valid_o)
  `CAL_ASSERT(hdrq_not_full, commit_i |-> ((write_q - read_q) < (SlotWidth + 1)'(Depth)))
  if (HoldUntilRelease) begin : gen_release_assert
    `CAL_ASSERT(hdrq_release_popped, release_i |-> !released_o)
  end else begin : gen_no_release_assert
    `CAL_ASSERT(hdrq_no_release, !release_i)
  end
  `CAL_ASSERT(hdrq_release_room, commit_i |-> ((write_q - release_ptr) < (SlotWidth + 1)'(Depth)))

  // Each waiting entry is at most one posted queue ahead of the pop count
  if (TrackPosted) begin : gen_clear_assert
    for (genvar slot = 0; slot < Depth; slot++) begin : gen_slot
      logic [StampWidth-1:0] ahead;
      assign ahead = gen_clear.stamp_q[slot] - posted_pops_i;
      `CAL_ASSERT(
          hdrq_stamp_ahead,
          committed_q[slot] && !clear_q[slot] |-> (ahead != '0) && (32'(ahead) <= RxPostedHdrs))
    end
  end

endmodule
