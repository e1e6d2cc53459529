// Per-port write data streamer: reads payload beats and realigns them to the address lane.
`include "cal_assert.svh"

module cal_dwr_stream
  import cal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Granted writes; the port and RO fields are not needed here
    input  logic     push_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  host_wr_t host_wr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     ready_o,

    // Posted data RAM
    output rx_data_rd_t                 data_rd_o,
    input  logic        [DataWidth-1:0] data_i,

    // Realigned W beats
    output logic                      w_valid_o,
    output logic   [ChanIdxWidth-1:0] w_chan_o,
    output axi_w_t                    w_o,
    input  logic                      w_pop_i
);

  localparam int unsigned LaneWidth = $clog2(BeatDwords);
  localparam int unsigned DwCountWidth = LengthWidth + 1;
  localparam int unsigned BeatCountWidth = DwCountWidth - LaneWidth + 1;
  localparam int unsigned DescDepth = 2;
  localparam int unsigned WDepth = 3;

  typedef struct packed {
    logic [ChanIdxWidth-1:0]   chan;
    logic [LaneWidth-1:0]      offset;
    logic [LaneWidth-1:0]      end_lane;
    logic                      single;
    logic [BeatCountWidth-1:0] w_beats;
    logic [BeatCountWidth-1:0] data_beats;
    logic [3:0]                first_be;
    logic [3:0]                last_be;
    logic [RxDataPtrWidth-1:0] data_ptr;
  } desc_t;

  typedef struct packed {
    logic                    read;
    logic [LaneWidth-1:0]    offset;
    logic [ChanIdxWidth-1:0] chan;
    logic [StrbWidth-1:0]    strb;
    logic                    last;
  } step_t;

  typedef struct packed {
    logic [ChanIdxWidth-1:0] chan;
    axi_w_t                  w;
  } w_entry_t;

  // DESCRIPTOR
  desc_t push_desc;
  desc_t head_desc;
  logic [DwCountWidth-1:0] dwords;
  logic [DwCountWidth-1:0] span;
  logic desc_full;
  logic desc_empty;
  logic desc_pop;
  logic [$clog2(DescDepth+1)-1:0] desc_count;

  // Fill level is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic desc_count_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign desc_count_unused = ^desc_count;

  assign dwords = (host_wr_i.length == '0) ? DwCountWidth'(1024) : DwCountWidth'(host_wr_i.length);
  assign span = dwords + DwCountWidth'(host_wr_i.chan_addr[LaneWidth+1:2]);

  always_comb begin
    push_desc.chan = host_wr_i.chan;
    push_desc.offset = host_wr_i.chan_addr[LaneWidth+1:2];
    push_desc.end_lane = LaneWidth'(span - 1'b1);
    push_desc.single = (dwords == DwCountWidth'(1));
    push_desc.w_beats = BeatCountWidth'((span + DwCountWidth'(BeatDwords - 1)) >> LaneWidth);
    push_desc.data_beats = BeatCountWidth'((dwords + DwCountWidth'(BeatDwords - 1)) >> LaneWidth);
    push_desc.first_be = host_wr_i.first_be;
    push_desc.last_be = host_wr_i.last_be;
    push_desc.data_ptr = host_wr_i.data_ptr;
  end

  cal_fifo #(
      .Width($bits(desc_t)),
      .Depth(DescDepth)
  ) u_desc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (push_i),
      .push_data_i(push_desc),
      .full_o     (desc_full),
      .pop_i      (desc_pop),
      .pop_data_o (head_desc),
      .empty_o    (desc_empty),
      .count_o    (desc_count)
  );

  assign ready_o = !desc_full;

  // STEP ISSUE
  logic [BeatCountWidth-1:0] beat_q;
  logic [$clog2(WDepth+1)-1:0] w_count;
  logic w_full;
  logic step_valid_q;
  step_t step_q;
  logic step_go;
  logic first_beat;
  logic last_beat;
  step_t step_d;

  assign step_go = !desc_empty && ((32'(w_count) + 32'(step_valid_q)) < WDepth);
  assign first_beat = (beat_q == '0);
  assign last_beat = (beat_q == head_desc.w_beats - 1'b1);
  assign desc_pop = step_go && last_beat;

  always_comb begin
    logic [LaneWidth-1:0] low_lane;
    logic [LaneWidth-1:0] high_lane;
    low_lane = first_beat ? head_desc.offset : '0;
    high_lane = last_beat ? head_desc.end_lane : LaneWidth'(BeatDwords - 1);
    step_d.read = (beat_q < head_desc.data_beats);
    step_d.offset = head_desc.offset;
    step_d.chan = head_desc.chan;
    step_d.last = last_beat;
    step_d.strb = '0;
    for (int unsigned lane = 0; lane < BeatDwords; lane++) begin
      if ((LaneWidth'(lane) >= low_lane) && (LaneWidth'(lane) <= high_lane)) begin
        step_d.strb[4*lane+:4] = 4'hF;
      end
    end
    if (last_beat && !head_desc.single) begin
      step_d.strb[4*head_desc.end_lane+:4] = step_d.strb[4*head_desc.end_lane+:4] & head_desc.last_be;
    end
    if (first_beat) begin
      step_d.strb[4*head_desc.offset+:4] = step_d.strb[4*head_desc.offset+:4] & head_desc.first_be;
    end
  end

  assign data_rd_o.en   = step_go && step_d.read;
  assign data_rd_o.addr = head_desc.data_ptr + RxDataPtrWidth'(beat_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      step_valid_q <= 1'b0;
    end else begin
      step_valid_q <= step_go;
      if (step_go) begin
        beat_q <= last_beat ? '0 : beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_go) begin
      step_q <= step_d;
    end
  end

  // REALIGN
  // Lane j of a W beat takes payload dword j - offset, which lies in the
  // previous payload beat when j < offset.
  logic [DataWidth-1:0] prev_q;
  logic [DataWidth-1:0] current;
  logic [2*DataWidth-1:0] pair;
  w_entry_t w_push;
  w_entry_t w_head;
  logic w_empty;

  assign current = step_q.read ? data_i : prev_q;
  assign pair = {current, prev_q};

  always_ff @(posedge clk_i) begin
    if (step_valid_q && step_q.read) begin
      prev_q <= data_i;
    end
  end

  always_comb begin
    w_push.chan   = step_q.chan;
    w_push.w.data = pair[32*(BeatDwords-32'(step_q.offset))+:DataWidth];
    w_push.w.strb = step_q.strb;
    w_push.w.last = step_q.last;
  end

  cal_fifo #(
      .Width($bits(w_entry_t)),
      .Depth(WDepth)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (step_valid_q),
      .push_data_i(w_push),
      .full_o     (w_full),
      .pop_i      (w_pop_i),
      .pop_data_o (w_head),
      .empty_o    (w_empty),
      .count_o    (w_count)
  );

  assign w_valid_o = !w_empty;
  assign w_chan_o = w_head.chan;
  assign w_o = w_head.w;

  `CAL_ASSERT(stream_no_w_overflow, !(step_valid_q && w_full))
  `CAL_ASSERT(stream_push_ready, push_i |-> ready_o)
  `CAL_ASSERT(stream_beats_nonzero, !desc_empty |-> (head_desc.w_beats != '0))

endmodule
