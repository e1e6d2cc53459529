// One memory channel of the host read path.
`include "cal_assert.svh"

module cal_drd_chan
  import cal_pkg::*;
  import cal_drd_pkg::*;
#(
    parameter int unsigned Chan = 0,
    parameter int unsigned NumPorts = 8,
    parameter int unsigned NumSlots = 32,
    parameter int unsigned RingBeats = 768,
    localparam int unsigned Blocks = RingBeats / BlockBeats,
    localparam int unsigned BlockSelWidth = $clog2(Blocks),
    localparam int unsigned RamAddrWidth = $clog2(RingBeats),
    localparam int unsigned PortSelWidth = (NumPorts > 1) ? $clog2(NumPorts) : 1
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  active_i,
    input logic     [NumPorts-1:0][         3:0] weight_i,
    input logic     [NumPorts-1:0]               discard_i,
    input pcie_id_t [NumPorts-1:0]               completer_i,
    input slot_t    [NumPorts-1:0][NumSlots-1:0] slot_i,

    // Host reads waiting for AR issue, one queue head per port
    input  logic     [NumPorts-1:0] pend_valid_i,
    input  pending_t [NumPorts-1:0] pend_i,
    output logic     [NumPorts-1:0] pend_pop_o,

    // AXI read channels
    output logic                     arvalid_o,
    input  logic                     arready_i,
    output logic    [MemIdWidth-1:0] arid_o,
    output axi_ax_t                  ar_o,
    input  logic                     rvalid_i,
    output logic                     rready_o,
    input  logic    [MemIdWidth-1:0] rid_i,
    input  axi_r_t                   r_i,

    // Slot events
    output issue_evt_t issue_o,
    output land_evt_t  land_o,
    output start_evt_t start_o,

    // Port binding for read-out, with room in the port's staging buffer
    output logic                                           want_valid_o,
    output logic [  PortIdxWidth-1:0]                      want_port_o,
    output logic [BeatCountWidth-1:0]                      want_beats_o,
    input  logic [      NumPorts-1:0]                      bindable_i,
    input  logic [      NumPorts-1:0][StageCountWidth-1:0] stage_free_i,
    input  logic [      NumPorts-1:0]                      stage_hdr_room_i,
    input  logic                                           grant_i,

    // Output queue towards the crossbar
    output logic      out_valid_o,
    output out_beat_t out_o,
    input  logic      out_pop_i
);

  // Every port can hold a block while another port holds its limit
  `CAL_STATIC_ASSERT((Blocks >= NumPorts) && (Blocks < (1 << BlockIdxWidth)),
                     "cal_drd_chan block count out of range")

  // RESET RELEASE
  logic rready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= active_i;
    end
  end

  // R is taken in every cycle out of reset; space was reserved before AR issue.
  assign rready_o = rready_q;

  // COMPLETION RAM BLOCKS
  // Each read takes one block of BlockBeats beats at AR issue and returns it
  // when its data has been read out or dropped, in any order, so one port's
  // unread data never holds the space of later reads of other ports. A port
  // holds at most PortBlocks blocks, which leaves one for every other port.
  localparam int unsigned PortBlocks =
      (Blocks - NumPorts + 1 < NumSlots) ? Blocks - NumPorts + 1 : NumSlots;
  localparam int unsigned HeldWidth = $clog2(NumSlots + 1);

  logic [Blocks-1:0] free_q;
  logic [Blocks-1:0][PortSelWidth-1:0] block_port_q;
  logic [NumPorts-1:0][HeldWidth-1:0] held_q;
  logic any_free;
  logic [BlockIdxWidth-1:0] first_free;

  logic ar_load;
  logic [PortSelWidth-1:0] ar_port;
  logic ar_grant_valid;
  logic [NumPorts-1:0] ar_req;
  logic [NumPorts-1:0] ar_grant;

  logic land_release;
  logic [BlockIdxWidth-1:0] land_release_block;
  logic drop_release;
  logic [BlockIdxWidth-1:0] drop_release_block;
  logic read_release;
  logic [BlockIdxWidth-1:0] read_release_block;

  always_comb begin
    any_free   = 1'b0;
    first_free = '0;
    for (int unsigned b = 0; b < Blocks; b++) begin
      if (!any_free && free_q[b]) begin
        any_free   = 1'b1;
        first_free = BlockIdxWidth'(b);
      end
    end
  end

  // RELEASE STAGE
  // The three release sources are registered before they free their block and
  // lower the port's count. A block stays allocated one cycle past its release,
  // which only delays its reuse, and keeps the landing and read-out pick off
  // the path into the per-port counts.
  localparam int unsigned ReleaseSources = 3;

  logic [ReleaseSources-1:0] release_valid;
  logic [ReleaseSources-1:0][BlockIdxWidth-1:0] release_block;
  logic [ReleaseSources-1:0] release_valid_q;
  logic [ReleaseSources-1:0][BlockIdxWidth-1:0] release_block_q;

  assign release_valid = {read_release, drop_release, land_release};
  assign release_block = {read_release_block, drop_release_block, land_release_block};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= '0;
      release_block_q <= '0;
    end else begin
      release_valid_q <= release_valid;
      for (int unsigned s = 0; s < ReleaseSources; s++) begin
        if (release_valid[s]) begin
          release_block_q[s] <= release_block[s];
        end
      end
    end
  end

  // Blocks freed this cycle, and the count of each port
  logic [Blocks-1:0] released;
  logic [ReleaseSources-1:0][PortSelWidth-1:0] release_port;
  logic [NumPorts-1:0][1:0] port_released;

  always_comb begin
    released = '0;
    for (int unsigned s = 0; s < ReleaseSources; s++) begin
      if (release_valid_q[s]) begin
        released[BlockSelWidth'(release_block_q[s])] = 1'b1;
      end
    end
  end

  for (genvar s = 0; s < ReleaseSources; s++) begin : gen_release_port
    assign release_port[s] = block_port_q[BlockSelWidth'(release_block_q[s])];
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_released
    logic [ReleaseSources-1:0] hit;

    for (genvar s = 0; s < ReleaseSources; s++) begin : gen_hit
      assign hit[s] = release_valid_q[s] && (release_port[s] == PortSelWidth'(p));
    end

    assign port_released[p] = 2'(hit[0]) + 2'(hit[1]) + 2'(hit[2]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      block_port_q <= '0;
      held_q <= '0;
    end else begin
      for (int unsigned b = 0; b < Blocks; b++) begin
        if (ar_load && (first_free == BlockIdxWidth'(b))) begin
          free_q[b] <= 1'b0;
          block_port_q[b] <= ar_port;
        end else if (released[b]) begin
          free_q[b] <= 1'b1;
        end
      end
      for (int unsigned p = 0; p < NumPorts; p++) begin
        held_q[p] <= held_q[p] + HeldWidth'(ar_load && (ar_port == PortSelWidth'(p))) -
            HeldWidth'(port_released[p]);
      end
    end
  end

  // AR ARBITRATION
  for (genvar p = 0; p < NumPorts; p++) begin : gen_ar_req
    assign ar_req[p] = active_i && pend_valid_i[p] && (32'(pend_i[p].chan) == Chan) &&
        any_free && (32'(held_q[p]) < PortBlocks);
  end

  cal_wrr_arb #(
      .NumReq     (NumPorts),
      .WeightWidth(4)
  ) u_ar_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (ar_req),
      .weight_i     (weight_i),
      .advance_i    (ar_load),
      .grant_o      (ar_grant),
      .grant_idx_o  (ar_port),
      .grant_valid_o(ar_grant_valid)
  );

  logic arvalid_q;
  logic [MemIdWidth-1:0] arid_q;
  axi_ax_t ar_q;

  assign ar_load = ar_grant_valid && (!arvalid_q || arready_i);
  assign pend_pop_o = ar_load ? ar_grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arvalid_q <= 1'b0;
      arid_q <= '0;
      ar_q <= '0;
    end else if (ar_load) begin
      arvalid_q <= 1'b1;
      arid_q <= {PortIdxWidth'(ar_port), pend_i[ar_port].slot};
      ar_q.addr <= {pend_i[ar_port].line, 5'b00000};
      ar_q.len <= 8'(pend_i[ar_port].beats - 1'b1);
      ar_q.size <= 3'd5;
      ar_q.burst <= AxiBurstIncr;
      ar_q.lock <= 1'b0;
      ar_q.cache <= 4'b0010;
      ar_q.prot <= 3'b000;
      ar_q.qos <= 4'h0;
    end else if (arready_i) begin
      arvalid_q <= 1'b0;
    end
  end

  assign arvalid_o = arvalid_q;
  assign arid_o = arid_q;
  assign ar_o = ar_q;

  always_comb begin
    issue_o = '0;
    issue_o.valid = ar_load;
    issue_o.port = PortIdxWidth'(ar_port);
    issue_o.slot = pend_i[ar_port].slot;
    issue_o.base = RingAddrWidth'(32'(first_free) * BlockBeats);
    issue_o.block = first_free;
  end

  // R LANDING
  logic r_valid_q;
  logic [MemIdWidth-1:0] r_id_q;
  axi_r_t r_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_id_q <= '0;
      r_q <= '0;
    end else begin
      r_valid_q <= rvalid_i && rready_q;
      if (rvalid_i && rready_q) begin
        r_id_q <= rid_i;
        r_q <= r_i;
      end
    end
  end

  logic [PortIdxWidth-1:0] land_port;
  logic [SlotIdxWidth-1:0] land_slot;
  logic land_id_ok;
  // Landing reads only the ring and state fields of the slot
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t land_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic land_we;
  logic land_err;
  logic [RamAddrWidth-1:0] land_addr;
  land_outcome_e land_outcome;
  logic [NumPorts-1:0] landed_push;

  assign land_port = r_id_q[MemIdWidth-1:SlotIdxWidth];
  assign land_slot = r_id_q[SlotIdxWidth-1:0];
  assign land_id_ok = (32'(land_port) < NumPorts) && (32'(land_slot) < NumSlots);
  assign land_entry = land_id_ok ? slot_i[PortSelWidth'(land_port)][land_slot] : '0;
  assign land_we = r_valid_q && land_id_ok && (land_entry.state == SlotIssued);
  assign land_err = (r_q.resp == AxiRespSlvErr) || (r_q.resp == AxiRespDecErr);
  assign land_addr = RamAddrWidth'(land_entry.base + RingAddrWidth'(land_entry.count));

  always_comb begin
    land_outcome = LandMore;
    if (r_q.last) begin
      if (land_entry.drop || discard_i[PortSelWidth'(land_port)]) begin
        land_outcome = LandDiscard;
      end else if (land_entry.rerr || land_err) begin
        land_outcome = LandAbort;
      end else begin
        land_outcome = LandReady;
      end
    end
  end

  assign land_release = land_we && ((land_outcome == LandDiscard) || (land_outcome == LandAbort));
  assign land_release_block = land_entry.block;

  always_comb begin
    land_o = '0;
    land_o.valid = land_we;
    land_o.port = land_port;
    land_o.slot = land_slot;
    land_o.err = land_err;
    land_o.outcome = land_outcome;
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_landed_push
    assign landed_push[p] = land_we && (land_outcome == LandReady) &&
        (land_port == PortIdxWidth'(p));
  end

  // COMPLETION RAM
  logic ram_re;
  logic [RamAddrWidth-1:0] ram_raddr;
  logic [DataWidth-1:0] ram_rdata;

  cal_ram_1r1w #(
      .Width(DataWidth),
      .Depth(RingBeats)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (land_we),
      .waddr_i(land_addr),
      .wdata_i(r_q.data),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // LANDED REQUESTS PER PORT
  // The oldest landed request of each port sits in a head register with its
  // beat count, so the read-out pick starts from flops and not from the
  // queue's read mux and the slot table behind it. The queue holds the rest
  // and is empty whenever the head is.
  logic [NumPorts-1:0] head_take;
  logic [NumPorts-1:0] head_valid_q;
  logic [NumPorts-1:0][SlotIdxWidth-1:0] head_slot_q;
  logic [NumPorts-1:0][BeatCountWidth-1:0] head_beats_q;
  logic [NumPorts-1:0] landed_pop;
  logic [NumPorts-1:0] landed_empty;
  logic [NumPorts-1:0] landed_full;
  logic [NumPorts-1:0] head_bypass;
  logic [NumPorts-1:0][SlotIdxWidth-1:0] landed_head;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_landed
    logic [$clog2(NumSlots + 1)-1:0] count_unused;
    logic head_free;

    assign head_free = !head_valid_q[p] || head_take[p];
    assign landed_pop[p] = head_free && !landed_empty[p];
    assign head_bypass[p] = head_free && landed_empty[p] && landed_push[p];

    cal_fifo #(
        .Width(SlotIdxWidth),
        .Depth(NumSlots)
    ) u_landed (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .push_i     (landed_push[p] && !head_bypass[p]),
        .push_data_i(land_slot),
        .full_o     (landed_full[p]),
        .pop_i      (landed_pop[p]),
        .pop_data_o (landed_head[p]),
        .empty_o    (landed_empty[p]),
        .count_o    (count_unused)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q[p] <= 1'b0;
        head_slot_q[p]  <= '0;
        head_beats_q[p] <= '0;
      end else if (landed_pop[p]) begin
        head_valid_q[p] <= 1'b1;
        head_slot_q[p]  <= landed_head[p];
        head_beats_q[p] <= read_out_beats(slot_i[p][landed_head[p]].length);
      end else if (head_bypass[p]) begin
        head_valid_q[p] <= 1'b1;
        head_slot_q[p]  <= land_slot;
        head_beats_q[p] <= read_out_beats(land_entry.length);
      end else if (head_take[p]) begin
        head_valid_q[p] <= 1'b0;
      end
    end
  end

  // READ-OUT START
  // A head whose requester was flushed is released without a RAM read.
  logic reader_can_start;
  logic [NumPorts-1:0] head_drop;
  logic [NumPorts-1:0] eligible;
  logic drop_any;
  logic [PortSelWidth-1:0] drop_port;
  logic eligible_any;
  logic [PortSelWidth-1:0] want_port;
  logic [PortSelWidth-1:0] want_ptr_q;
  logic start_drop;
  logic start_norm;
  logic [PortSelWidth-1:0] start_port;
  logic [SlotIdxWidth-1:0] start_slot;
  slot_t start_entry;

  // A read-out starts only when the port's staging buffer can take all of it,
  // so the output queue never waits for a port's egress queue.
  for (genvar p = 0; p < NumPorts; p++) begin : gen_heads
    assign head_drop[p] = head_valid_q[p] && (slot_i[p][head_slot_q[p]].drop || discard_i[p]);
    assign eligible[p] = head_valid_q[p] && !head_drop[p] && bindable_i[p] &&
        stage_hdr_room_i[p] && (StageCountWidth'(head_beats_q[p]) <= stage_free_i[p]);
  end

  always_comb begin
    drop_any  = 1'b0;
    drop_port = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (!drop_any && head_drop[p]) begin
        drop_any  = 1'b1;
        drop_port = PortSelWidth'(p);
      end
    end
  end

  // Round robin from the port after the last start
  always_comb begin
    eligible_any = 1'b0;
    want_port = want_ptr_q;
    for (int unsigned offset = 0; offset < NumPorts; offset++) begin
      int unsigned candidate;
      candidate = int'(want_ptr_q) + offset;
      if (candidate >= NumPorts) begin
        candidate = candidate - NumPorts;
      end
      if (!eligible_any && eligible[candidate]) begin
        eligible_any = 1'b1;
        want_port = PortSelWidth'(candidate);
      end
    end
  end

  assign want_valid_o = active_i && reader_can_start && !drop_any && eligible_any;
  assign want_port_o  = PortIdxWidth'(want_port);
  assign want_beats_o = head_beats_q[want_port];
  assign start_drop   = active_i && drop_any;
  assign start_norm   = want_valid_o && grant_i;
  assign start_port   = start_drop ? drop_port : want_port;
  assign start_slot   = head_slot_q[start_port];
  assign start_entry  = slot_i[start_port][start_slot];

  always_comb begin
    head_take = '0;
    if (start_drop || start_norm) begin
      head_take[start_port] = 1'b1;
    end
  end

  assign drop_release = start_drop;
  assign drop_release_block = start_entry.block;

  always_comb begin
    start_o = '0;
    start_o.valid = start_drop || start_norm;
    start_o.port = PortIdxWidth'(start_port);
    start_o.slot = start_slot;
    start_o.drop = start_drop;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      want_ptr_q <= '0;
    end else if (start_norm) begin
      want_ptr_q <= (32'(want_port) == NumPorts - 1) ? '0 : want_port + 1'b1;
    end
  end

  cal_drd_reader #(
      .RingBeats(RingBeats)
  ) u_reader (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .can_start_o    (reader_can_start),
      .start_i        (start_norm),
      .start_port_i   (PortIdxWidth'(start_port)),
      .start_slot_i   (start_slot),
      .start_base_i   (start_entry.base),
      .start_beats_i  (start_entry.beats),
      .start_offset_i (start_entry.offset),
      .start_length_i (start_entry.length),
      .start_block_i  (start_entry.block),
      .start_hdr_i    (cpld_header(completer_i[start_port], start_entry)),
      .release_o      (read_release),
      .release_block_o(read_release_block),
      .ram_re_o       (ram_re),
      .ram_raddr_o    (ram_raddr),
      .ram_rdata_i    (ram_rdata),
      .out_valid_o    (out_valid_o),
      .out_o          (out_o),
      .out_pop_i      (out_pop_i)
  );

  // ASSERTIONS
  `CAL_ASSERT_HANDSHAKE(ar_stable, arvalid_o, arready_i, {arid_o, ar_o})
  `CAL_ASSERT(r_known_slot, r_valid_q |-> land_we)
  `CAL_ASSERT(r_last_matches_beats,
              land_we |-> (r_q.last == (land_entry.count == land_entry.beats - 1'b1)))
  `CAL_ASSERT(r_on_own_channel, land_we |-> 32'(land_entry.chan) == Chan)
  `CAL_ASSERT(landed_no_overflow, !(|(landed_push & ~head_bypass & landed_full)))
  `CAL_ASSERT(landed_behind_head, &(head_valid_q | landed_empty))
  `CAL_ASSERT(rready_held, rready_q |=> rready_q)
  `CAL_ASSERT(land_within_block, land_we |-> land_entry.count < BeatCountWidth'(BlockBeats))
  `CAL_ASSERT(release_held_land, land_release |-> !free_q[BlockSelWidth'(land_release_block)])
  `CAL_ASSERT(release_held_drop, drop_release |-> !free_q[BlockSelWidth'(drop_release_block)])
  `CAL_ASSERT(release_held_read, read_release |-> !free_q[BlockSelWidth'(read_release_block)])
  `CAL_ASSERT(
      release_blocks_distinct,
      !(land_release && drop_release && land_release_block == drop_release_block) && !(land_release && read_release && land_release_block == read_release_block) && !(drop_release && read_release && drop_release_block == read_release_block))
  for (genvar s = 0; s < ReleaseSources; s++) begin : gen_release_checks
    // A staged block is still held, and it is not returned again before it
    // is freed
    `CAL_ASSERT(release_staged_held,
                release_valid_q[s] |-> !free_q[BlockSelWidth'(release_block_q[s])])
    for (genvar t = 0; t < ReleaseSources; t++) begin : gen_pair
      `CAL_ASSERT(release_not_repeated,
                  release_valid_q[s] && release_valid[t] |-> release_block[t] != release_block_q[s])
    end
  end
  for (genvar p = 0; p < NumPorts; p++) begin : gen_held_checks
    `CAL_ASSERT(held_within_limit, 32'(held_q[p]) <= PortBlocks)
    `CAL_ASSERT(release_within_held, HeldWidth'(port_released[p]) <= held_q[p])
  end

endmodule
