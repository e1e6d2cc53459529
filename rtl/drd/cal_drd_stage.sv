// Read data staging buffer of one port, between the channels and its egress queue.
`include "cal_assert.svh"

module cal_drd_stage
  import cal_pkg::*;
  import cal_drd_pkg::*;
#(
    parameter int unsigned Port = 0,
    localparam int unsigned PtrWidth = $clog2(StageBeats)
) (
    input  logic                            clk_i,
    // Assertions sample rst_ni in disable iff; every flop resets asynchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            discard_i,
    input  logic                            reserve_i,
    input  logic      [ BeatCountWidth-1:0] reserve_beats_i,
    output logic      [StageCountWidth-1:0] free_o,
    output logic                            hdr_room_o,
    input  logic                            write_i,
    input  out_beat_t                       write_beat_i,
    output logic                            push_valid_o,
    input  logic                            push_ready_i,
    output egr_beat_t                       push_o,
    output slot_ref_t                       done_o
);

  // SPACE
  // A read-out reserves its beats and its header when its channel is granted,
  // so every beat the channel sends is written in its cycle.
  logic [StageCountWidth-1:0] free_q;
  logic [StageHdrWidth-1:0] hdr_free_q;
  logic [StageCountWidth-1:0] count_q;
  logic [PtrWidth-1:0] wr_ptr_q;
  logic [PtrWidth-1:0] rd_ptr_q;
  logic mid_q;  // the egress queue took the start of the head read
  logic head_valid;
  logic pop;
  logic pop_last;
  stage_beat_t write_entry;
  stage_hdr_t write_hdr;
  stage_beat_t head;
  stage_hdr_t hdr_head;
  logic hdr_full;
  logic hdr_empty;
  logic [$clog2(StageHdrs + 1)-1:0] hdr_count_unused;

  assign head_valid = (count_q != '0);
  assign free_o = free_q;
  assign hdr_room_o = (hdr_free_q != '0);

  always_comb begin
    write_entry = '0;
    write_entry.sop = write_beat_i.beat.sop;
    write_entry.eop = write_beat_i.beat.eop;
    write_entry.dw_valid = write_beat_i.beat.dw_valid;
    write_entry.data = write_beat_i.beat.data;
    write_hdr = '0;
    write_hdr.slot = write_beat_i.slot;
    write_hdr.hdr = write_beat_i.beat.hdr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= StageCountWidth'(StageBeats);
      hdr_free_q <= StageHdrWidth'(StageHdrs);
      count_q <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      mid_q <= 1'b0;
    end else begin
      free_q <= free_q - (reserve_i ? StageCountWidth'(reserve_beats_i) : '0) +
          StageCountWidth'(pop);
      hdr_free_q <= hdr_free_q - StageHdrWidth'(reserve_i) + StageHdrWidth'(pop_last);
      count_q <= count_q + StageCountWidth'(write_i) - StageCountWidth'(pop);
      if (write_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (push_valid_o && push_ready_i) begin
        mid_q <= !head.eop;
      end
    end
  end

  // STORAGE
  cal_ram_1r1w_stream #(
      .Width($bits(stage_beat_t)),
      .Depth(StageBeats)
  ) u_beats (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write_i),
      .waddr_i(wr_ptr_q),
      .wdata_i(write_entry),
      .slot_i (rd_ptr_q),
      .step_i (pop),
      .rdata_o(head)
  );

  cal_fifo #(
      .Width($bits(stage_hdr_t)),
      .Depth(StageHdrs)
  ) u_hdrs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (write_i && write_beat_i.beat.sop),
      .push_data_i(write_hdr),
      .full_o     (hdr_full),
      .pop_i      (pop_last),
      .pop_data_o (hdr_head),
      .empty_o    (hdr_empty),
      .count_o    (hdr_count_unused)
  );

  // EGRESS PUSH
  // A read whose start the egress queue took is pushed to its last beat, also
  // after a flush, because the queue stays bound to it until then. Other beats
  // of a port that is not normal are dropped here.
  assign push_valid_o = head_valid && (!discard_i || mid_q);
  assign pop = head_valid && ((push_valid_o && push_ready_i) || (discard_i && !mid_q));
  assign pop_last = pop && head.eop;

  always_comb begin
    push_o = '0;
    push_o.dest_port = PortIdxWidth'(Port);
    push_o.cls = ClassCpl;
    push_o.sop = head.sop;
    push_o.eop = head.eop;
    push_o.dw_valid = head.dw_valid;
    push_o.hdr = head.sop ? hdr_head.hdr : '0;
    push_o.data = head.data;
  end

  always_comb begin
    done_o = '0;
    done_o.valid = pop_last;
    done_o.port = PortIdxWidth'(Port);
    done_o.slot = hdr_head.slot;
  end

  // ASSERTIONS
  `CAL_ASSERT(stage_reserve_fits,
              reserve_i |-> (StageCountWidth'(reserve_beats_i) <= free_q) && (hdr_free_q != '0))
  `CAL_ASSERT(stage_write_reserved, write_i |-> count_q < StageCountWidth'(StageBeats))
  `CAL_ASSERT(stage_hdr_no_overflow, write_i && write_beat_i.beat.sop |-> !hdr_full)
  `CAL_ASSERT(stage_head_has_hdr, head_valid && head.sop |-> !hdr_empty)
  `CAL_ASSERT(stage_write_port, write_i |-> 32'(write_beat_i.beat.dest_port) == Port)
  `CAL_ASSERT(stage_free_bound, 32'(free_q) <= StageBeats)
  `CAL_ASSERT(push_stable, push_valid_o && !push_ready_i |=> (push_valid_o && $stable(push_o)
                           ) || discard_i)

endmodule
