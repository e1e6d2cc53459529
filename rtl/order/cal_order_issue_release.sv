// Posted data release of one port, in pop order, after host write payload reads.
`include "cal_assert.svh"

module cal_order_issue_release
  import cal_pkg::*;
#(
    parameter  int unsigned EndDepth     = 8,
    localparam int unsigned PendingWidth = $clog2(EndDepth + 1)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    pop_i,            // posted entry leaves the queue
    input  logic                    pop_host_i,       // and its payload is read by cal_dwr
    input  logic                    accept_i,         // host write granted
    input  logic [ LengthWidth-1:0] accept_length_i,
    input  logic                    read_i,           // host write payload beat read
    output logic                    release_o,
    output logic [PendingWidth-1:0] pending_o         // granted host writes not yet read
);

  localparam int unsigned ReleaseDepth = RxPostedHdrs;
  localparam int unsigned BeatTotalWidth = 16;
  localparam int unsigned DoneWidth = 8;
  localparam int unsigned DwCountWidth = LengthWidth + 1;

  // RELEASE ORDER
  logic release_wait;
  logic release_empty;
  logic release_full;
  logic release_pop;
  // Fill level is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(ReleaseDepth+1)-1:0] release_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cal_fifo #(
      .Width(1),
      .Depth(ReleaseDepth)
  ) u_release_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (pop_i),
      .push_data_i(pop_host_i),
      .full_o     (release_full),
      .pop_i      (release_pop),
      .pop_data_o (release_wait),
      .empty_o    (release_empty),
      .count_o    (release_count)
  );

  // READ PROGRESS
  // Each granted write records the running beat total at its end. Its payload
  // has been read once the count of reads reaches that total.
  logic [BeatTotalWidth-1:0] accepted_beats_q;
  logic [BeatTotalWidth-1:0] read_beats_q;
  logic [BeatTotalWidth-1:0] end_head;
  logic [BeatTotalWidth-1:0] end_push;
  logic [BeatTotalWidth-1:0] read_ahead;
  logic [DwCountWidth-1:0] dwords;
  logic end_empty;
  logic end_full;
  logic end_pop;
  logic [DoneWidth-1:0] done_q;

  assign dwords   = (accept_length_i == '0) ? DwCountWidth'(1024) : DwCountWidth'(accept_length_i);
  assign end_push = accepted_beats_q + ((BeatTotalWidth'(dwords) + BeatTotalWidth'(7)) >> 3);

  cal_fifo #(
      .Width(BeatTotalWidth),
      .Depth(EndDepth)
  ) u_end_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (accept_i),
      .push_data_i(end_push),
      .full_o     (end_full),
      .pop_i      (end_pop),
      .pop_data_o (end_head),
      .empty_o    (end_empty),
      .count_o    (pending_o)
  );

  // The registered read count trails the read by a cycle, after the data returned
  assign read_ahead = read_beats_q - end_head;
  assign end_pop = !end_empty && !read_ahead[BeatTotalWidth-1];
  assign release_pop = !release_empty && (!release_wait || (done_q != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_beats_q <= '0;
      read_beats_q <= '0;
      done_q <= '0;
      release_o <= 1'b0;
    end else begin
      if (accept_i) begin
        accepted_beats_q <= end_push;
      end
      read_beats_q <= read_beats_q + BeatTotalWidth'(read_i);
      done_q <= done_q + DoneWidth'(end_pop) - DoneWidth'(release_pop && release_wait);
      release_o <= release_pop;
    end
  end

  // ASSERTIONS
  `CAL_ASSERT(release_room, !(pop_i && release_full))
  `CAL_ASSERT(release_end_room, !(accept_i && end_full))
  `CAL_ASSERT(release_reads_granted, read_i |-> (read_beats_q != accepted_beats_q))
  `CAL_ASSERT(release_done_bound, 32'(done_q) <= ReleaseDepth)

endmodule
