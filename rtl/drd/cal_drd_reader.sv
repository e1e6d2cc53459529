// Completion RAM read-out of one channel, realigned to the request's first dword.
`include "cal_assert.svh"

module cal_drd_reader
  import cal_pkg::*;
  import cal_drd_pkg::*;
#(
    parameter int unsigned RingBeats = 768,
    localparam int unsigned RamAddrWidth = $clog2(RingBeats),
    localparam int unsigned OutCountWidth = $clog2(OutDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Request start
    output logic                          can_start_o,
    input  logic                          start_i,
    input  logic     [  PortIdxWidth-1:0] start_port_i,
    input  logic     [  SlotIdxWidth-1:0] start_slot_i,
    input  logic     [ RingAddrWidth-1:0] start_base_i,
    input  logic     [BeatCountWidth-1:0] start_beats_i,
    input  logic     [ DwOffsetWidth-1:0] start_offset_i,
    input  logic     [   LengthWidth-1:0] start_length_i,
    input  logic     [ BlockIdxWidth-1:0] start_block_i,
    input  tlp_hdr_t                      start_hdr_i,

    // Block release after the last read
    output logic                     release_o,
    output logic [BlockIdxWidth-1:0] release_block_o,

    // Completion RAM read port
    output logic                    ram_re_o,
    output logic [RamAddrWidth-1:0] ram_raddr_o,
    input  logic [   DataWidth-1:0] ram_rdata_i,

    // Output queue
    output logic      out_valid_o,
    output out_beat_t out_o,
    input  logic      out_pop_i
);

  typedef struct packed {
    logic [PortIdxWidth-1:0]   port;
    logic [SlotIdxWidth-1:0]   slot;
    logic [BeatCountWidth-1:0] index;   // beat of the landed burst
    logic                      last;    // final beat of the burst
    logic [DwOffsetWidth-1:0]  offset;
    logic [BeatCountWidth-1:0] outs;    // beats pushed for the request
    logic [LengthWidth-1:0]    length;
    tlp_hdr_t                  hdr;
  } read_meta_t;

  // CURRENT REQUEST
  logic cur_valid_q;
  logic [RingAddrWidth-1:0] cur_addr_q;
  logic [BeatCountWidth-1:0] cur_index_q;
  logic [BeatCountWidth-1:0] cur_beats_q;
  logic [BlockIdxWidth-1:0] cur_block_q;
  read_meta_t cur_meta_q;

  logic meta_valid_q;
  read_meta_t meta_q;
  logic hold_valid_q;
  read_meta_t hold_meta_q;
  logic [DataWidth-1:0] hold_data_q;

  logic [OutCountWidth-1:0] out_count;
  logic out_full;
  logic out_empty;
  logic room;
  logic issue;
  logic issue_last;

  // A read is issued only when the queue can take every beat already in flight.
  assign room = (32'(out_count) + 32'(meta_valid_q) + 32'(hold_valid_q)) < OutDepth;
  assign issue = cur_valid_q && room;
  assign issue_last = issue && (cur_index_q == cur_beats_q - 1'b1);
  assign can_start_o = !cur_valid_q || issue_last;

  assign ram_re_o = issue;
  assign ram_raddr_o = RamAddrWidth'(cur_addr_q);
  assign release_o = issue_last;
  assign release_block_o = cur_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_addr_q  <= '0;
      cur_index_q <= '0;
      cur_beats_q <= '0;
      cur_block_q <= '0;
      cur_meta_q  <= '0;
    end else if (start_i) begin
      cur_valid_q <= 1'b1;
      cur_addr_q <= start_base_i;
      cur_index_q <= '0;
      cur_beats_q <= start_beats_i;
      cur_block_q <= start_block_i;
      cur_meta_q.port <= start_port_i;
      cur_meta_q.slot <= start_slot_i;
      cur_meta_q.index <= '0;
      cur_meta_q.last <= 1'b0;
      cur_meta_q.offset <= start_offset_i;
      cur_meta_q.outs <= read_out_beats(start_length_i);
      cur_meta_q.length <= start_length_i;
      cur_meta_q.hdr <= start_hdr_i;
    end else if (issue) begin
      cur_addr_q  <= cur_addr_q + 1'b1;
      cur_index_q <= cur_index_q + 1'b1;
      if (issue_last) begin
        cur_valid_q <= 1'b0;
      end
    end
  end

  // READ IN FLIGHT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_valid_q <= 1'b0;
      meta_q <= '0;
    end else begin
      meta_valid_q <= issue;
      if (issue) begin
        meta_q <= cur_meta_q;
        meta_q.index <= cur_index_q;
        meta_q.last <= issue_last;
      end
    end
  end

  // REALIGNMENT
  // The held beat k gives output beat k from its own dwords at and above the
  // offset and the next beat's dwords below it.
  logic hold_has_out;
  logic emit;
  logic hold_free;
  logic [2*DataWidth-1:0] pair;
  logic [DataWidth-1:0] emit_data;
  logic [LengthWidth-1:0] emit_rest;
  out_beat_t emit_beat;

  assign hold_has_out = hold_valid_q && (hold_meta_q.index < hold_meta_q.outs);

  always_comb begin
    emit = 1'b0;
    pair = {{DataWidth{1'b0}}, hold_data_q};
    if (hold_has_out) begin
      if ((hold_meta_q.offset == '0) || hold_meta_q.last) begin
        emit = 1'b1;
      end else if (meta_valid_q) begin
        emit = 1'b1;
        pair = {ram_rdata_i, hold_data_q};
      end
    end
  end

  assign hold_free = !hold_valid_q || !hold_has_out || emit;
  assign emit_data = DataWidth'(pair >> (32 * hold_meta_q.offset));
  assign emit_rest = hold_meta_q.length - LengthWidth'({hold_meta_q.index, 3'b000});

  always_comb begin
    emit_beat = '0;
    emit_beat.slot = hold_meta_q.slot;
    emit_beat.beat.dest_port = hold_meta_q.port;
    emit_beat.beat.cls = ClassCpl;
    emit_beat.beat.sop = (hold_meta_q.index == '0);
    emit_beat.beat.eop = (hold_meta_q.index == hold_meta_q.outs - 1'b1);
    emit_beat.beat.dw_valid = (emit_rest >= LengthWidth'(BeatDwords)) ? '1 :
        BeatDwords'((BeatDwords + 1)'(1) << emit_rest[3:0]) - 1'b1;
    emit_beat.beat.hdr = (hold_meta_q.index == '0) ? hold_meta_q.hdr : '0;
    emit_beat.beat.data = emit_data;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_meta_q  <= '0;
      hold_data_q  <= '0;
    end else if (hold_free) begin
      hold_valid_q <= meta_valid_q;
      if (meta_valid_q) begin
        hold_meta_q <= meta_q;
        hold_data_q <= ram_rdata_i;
      end
    end
  end

  // OUTPUT QUEUE
  cal_fifo #(
      .Width($bits(out_beat_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (emit),
      .push_data_i(emit_beat),
      .full_o     (out_full),
      .pop_i      (out_pop_i),
      .pop_data_o (out_o),
      .empty_o    (out_empty),
      .count_o    (out_count)
  );

  assign out_valid_o = !out_empty;

  // ASSERTIONS
  `CAL_ASSERT(reader_no_overflow, emit |-> !out_full)
  `CAL_ASSERT(reader_hold_waits_alone, !hold_free |-> !meta_valid_q)
  `CAL_ASSERT(reader_start_allowed, start_i |-> can_start_o)
  `CAL_ASSERT(reader_start_beats, start_i |-> start_beats_i != '0)

endmodule
