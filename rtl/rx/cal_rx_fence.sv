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
    output rx_cpl_fence_t fence_o
);

  // The entry of a tick in cycle t covers every TLP whose first beat is on the
  // link in cycle t + 1 (the expiry cycle) or earlier. It waits for the first
  // cycle from the expiry cycle on that ends with no TLP open, and is done
  // RxReceiptLatency cycles after it, when each covered completion that
  // committed is counted in its slot. A link down or a port leaving normal
  // closes an open TLP at once, because its last beat may never come. Entries
  // shift at every tick, so done[0] belongs to the newest tick.
  localparam int unsigned Entries = CplFenceTicks;
  localparam int unsigned Stages = RxReceiptLatency - 1;

  `CAL_STATIC_ASSERT((Stages >= 2) && (Entries >= 2),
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
    logic                      waiting;  // for a quiet cycle
    logic [Stages-1:0] sample;           // quiet cycle seen, in flight to the slot counts
    logic                      done;
  } entry_t;

  // After reset every entry reads done. A new entry waits for its quiet cycle.
  localparam entry_t Idle = '{waiting: 1'b0, sample : '0, done: 1'b1};
  localparam entry_t Fresh = '{waiting: 1'b1, sample : '0, done: 1'b0};

  entry_t [Entries-1:0] entry_q;
  entry_t [Entries-1:0] entry_next;  // each entry's next state without a shift
  entry_t [Entries-1:0] entry_d;

  always_comb begin
    for (int j = 0; j < Entries; j++) begin
      entry_next[j].waiting = entry_q[j].waiting && !quiet;
      entry_next[j].sample = {entry_q[j].sample[Stages-2:0], entry_q[j].waiting && quiet};
      entry_next[j].done = entry_q[j].done || entry_q[j].sample[Stages-1];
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
    // Done never falls while the entry stays in place
    `CAL_ASSERT(fence_done_sticky, !tick_i && entry_q[j].done |=> entry_q[j].done)
    // An entry is in one phase at a time: waiting, sampling or done
    `CAL_ASSERT(fence_one_phase, $onehot0(
                {entry_q[j].waiting, entry_q[j].sample != '0, entry_q[j].done}))
    `CAL_ASSERT(fence_sample_single, $onehot0(entry_q[j].sample))
  end

  // An older entry found its quiet cycle first, so it is done first
  for (genvar j = 0; j + 1 < Entries; j++) begin : gen_order_check
    `CAL_ASSERT(fence_done_in_order, entry_q[j].done |-> entry_q[j+1].done)
  end

  // At a shift the newest entry moves down with its state
  `CAL_ASSERT(fence_shift, tick_i && entry_next[0].done |=> entry_q[1].done && !entry_q[0].done)
  `CAL_COVER(fence_cover_wait_shift, tick_i && entry_q[0].waiting)
  `CAL_COVER(fence_cover_sampling, entry_q[0].sample != '0)

endmodule
