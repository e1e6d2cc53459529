// Completion fence of one receive port, one entry per recent tick.
`include "cal_assert.svh"

module cal_rx_fence
  import cal_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          tick_i,
    input  logic          rx_valid_i,  // link_rx_i fields of this cycle
    input  logic          rx_sop_i,
    input  logic          rx_eop_i,
    input  logic          link_up_i,
    input  logic          normal_i,    // port normal and not flushed
    input  rx_cpl_count_t count_i,
    output rx_cpl_fence_t fence_o
);

  // The entry of a tick in cycle t covers every TLP whose first beat is on
  // the link in cycle t + 1 (the expiry cycle) or earlier. Its mark is the
  // commit count sampled RxCommitLatency cycles after the first cycle from
  // the expiry cycle on that ends with no TLP open, so it counts every covered
  // completion that committed. A link down or a port leaving normal closes an
  // open TLP at once, because its last beat may never come. An entry is done
  // from the cycle after one in which its mark is known and the oldest index
  // has reached it, and stays done until it is dropped. Entries shift at every
  // tick, so done[0] belongs to the newest tick.
  localparam int unsigned Entries = CplFenceTicks;
  localparam int unsigned CountWidth = RxCplCountWidth;

  `CAL_STATIC_ASSERT((RxCommitLatency >= 2) && (Entries >= 2),
                     "fence needs two sample stages and two entries")

  // LINK ACTIVITY
  logic tlp_start;
  logic tlp_end;
  logic cut;
  logic open_d;
  logic open_q;  // a TLP started and has not ended
  logic quiet;  // no TLP open at the end of this cycle

  assign tlp_start = rx_valid_i && rx_sop_i && link_up_i;
  assign tlp_end = rx_valid_i && rx_eop_i && link_up_i;
  assign cut = !link_up_i || !normal_i;
  assign open_d = (open_q || tlp_start) && !tlp_end && !cut;
  assign quiet = !open_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= open_d;
    end
  end

  // ENTRIES
  typedef struct packed {
    logic                               waiting;  // for a quiet cycle
    logic [RxCommitLatency-1:0] sample;           // quiet cycle seen, in flight to the commit count
    logic                               marked;
    logic [CountWidth-1:0]              mark;
    logic                               done;
  } entry_t;

  // After reset every entry reads done. A new entry waits for its quiet cycle.
  localparam entry_t Idle = '{waiting: 1'b0, sample : '0, marked: 1'b1, mark: '0, done: 1'b1};
  localparam entry_t Fresh = '{waiting: 1'b1, sample : '0, marked: 1'b0, mark: '0, done: 1'b0};

  entry_t [Entries-1:0] entry_q;
  entry_t [Entries-1:0] entry_next;  // each entry's next state without a shift
  entry_t [Entries-1:0] entry_d;
  logic   [Entries-1:0] behind;  // oldest index at or past the mark

  always_comb begin
    for (int j = 0; j < Entries; j++) begin
      logic sampling;
      logic [CountWidth-1:0] mark;
      sampling = entry_q[j].sample[RxCommitLatency-1];
      mark = sampling ? count_i.committed : entry_q[j].mark;
      behind[j] = CountWidth'(count_i.committed - mark) >=
          CountWidth'(count_i.committed - count_i.oldest);
      entry_next[j].waiting = entry_q[j].waiting && !quiet;
      entry_next[j].sample = {entry_q[j].sample[RxCommitLatency-2:0], entry_q[j].waiting && quiet};
      entry_next[j].marked = entry_q[j].marked || sampling;
      entry_next[j].mark = mark;
      entry_next[j].done = entry_q[j].done || ((entry_q[j].marked || sampling) && behind[j]);
    end
  end

  always_comb begin
    if (tick_i) begin
      entry_d = {entry_next[Entries-2:0], Fresh};
    end else begin
      entry_d = entry_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= {Entries{Idle}};
    end else begin
      entry_q <= entry_d;
    end
  end

  always_comb begin
    for (int j = 0; j < Entries; j++) begin
      fence_o.done[j] = entry_q[j].done;
    end
  end

  // ASSERTIONS
  for (genvar j = 0; j < Entries; j++) begin : gen_check
    logic [CountWidth-1:0] mark_ahead;
    logic [CountWidth-1:0] in_use;
    assign mark_ahead = entry_q[j].mark - count_i.oldest;
    assign in_use = count_i.committed - count_i.oldest;

    // Done never falls while the entry stays in place
    `CAL_ASSERT(fence_done_sticky, !tick_i && entry_q[j].done |=> entry_q[j].done)
    // An entry is marked only through its sample and never waits once marked
    `CAL_ASSERT(fence_one_state,
                !(entry_q[j].marked && (entry_q[j].waiting || (entry_q[j].sample != '0))))
    `CAL_ASSERT(fence_done_marked, entry_q[j].done |-> entry_q[j].marked)
    // A mark lies between the oldest and the committed index until it is done
    `CAL_ASSERT(fence_mark_in_use, entry_q[j].marked && !entry_q[j].done |-> mark_ahead <= in_use)
    // When done rises, the oldest index is at or past the mark
    `CAL_ASSERT(fence_done_behind,
                !tick_i && !entry_q[j].done && entry_next[j].done |=>
                CountWidth'(count_i.committed - entry_q[j].mark) >= in_use)
  end

  // An older entry's mark is at or before a newer one's, so it is done first
  for (genvar j = 0; j + 1 < Entries; j++) begin : gen_order_check
    `CAL_ASSERT(fence_done_in_order, entry_q[j].done |-> entry_q[j+1].done)
  end

  // At a shift the newest entry moves down with its state
  `CAL_ASSERT(fence_shift, tick_i && entry_next[0].done |=> entry_q[1].done && !entry_q[0].done)
  `CAL_COVER(fence_cover_wait_shift, tick_i && entry_q[0].waiting)
  `CAL_COVER(fence_cover_held, entry_q[0].marked && !entry_q[0].done && (entry_q[0].sample == '0))

endmodule
