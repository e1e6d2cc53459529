// Timeout state of one root port's CPU tag slots: deadlines, completion fences and pending counts.
`include "cal_assert.svh"

module cal_outb_timer
  import cal_pkg::*;
  import cal_outb_pkg::*;
#(
    parameter  int unsigned NumSlots  = 32,
    localparam int unsigned SlotWidth = $clog2(NumSlots),
    localparam int unsigned GenWidth  = 8 - SlotWidth
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   normal_i,
    input  logic                                   tick_i,
    input  logic [    TickWidth-1:0]               tick_count_i,
    input  logic [ TimeoutWidth-1:0]               timeout_i,
    input  logic [CplFenceTicks-1:0]               fence_done_i,
    // SLOTS
    input  logic [     NumSlots-1:0]               slot_wait_i,
    input  logic [     NumSlots-1:0][GenWidth-1:0] slot_gen_i,
    input  logic                                   start_i,
    input  logic [    SlotWidth-1:0]               start_slot_i,
    input  logic                                   moved_i,
    input  logic [    SlotWidth-1:0]               moved_slot_i,
    // COMPLETIONS
    input  logic                                   received_i,
    input  logic [              7:0]               received_tag_i,
    input  logic                                   checked_i,
    input  logic [    SlotWidth-1:0]               checked_slot_i,
    // STATE
    output logic [     NumSlots-1:0]               sent_o,
    output logic [     NumSlots-1:0]               expired_o,
    output logic [     NumSlots-1:0]               release_o
);

  localparam int unsigned FenceAgeWidth = $clog2(CplFenceTicks + 1);
  localparam logic [CplPendWidth-1:0] PendMax = '1;

  logic [NumSlots-1:0] armed_q, armed_d;
  logic [NumSlots-1:0] due_q, due_d;
  logic [NumSlots-1:0][TickWidth-1:0] deadline_q, deadline_d;
  logic [NumSlots-1:0] sent_q, sent_d;  // first beat moved on the link
  logic [NumSlots-1:0][FenceAgeWidth-1:0] fence_age_q, fence_age_d;  // ticks since the expiry
  logic [NumSlots-1:0][CplPendWidth-1:0] pending_q, pending_d;  // received and not yet checked

  // EXPIRY AND FENCE
  // The deadline first bounds the request's wait to be sent, from its grant, and
  // restarts when its first beat moves on the link. The expiry tick's fence entry
  // is fence_done_i[0] up to the next tick pulse and fence_done_i[1] after it, and
  // CplFenceTicks ticks after the expiry the fence counts as done.
  logic [TickWidth-1:0] new_deadline;
  logic [CplFenceTicks:0] fence_pass;
  logic [NumSlots-1:0] hit_deadline;
  logic [NumSlots-1:0] expired;
  logic [NumSlots-1:0] fence_open;
  logic [NumSlots-1:0] window_closed;

  assign new_deadline = tick_count_i + TickWidth'(timeout_i) + TickWidth'(1);
  assign fence_pass   = {1'b1, fence_done_i};

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      hit_deadline[s] = armed_q[s] && (tick_count_i == deadline_q[s]);
      expired[s] = due_q[s] || hit_deadline[s];
      fence_open[s] = fence_pass[fence_age_q[s]];
      window_closed[s] = sent_q[s] && expired[s] && fence_open[s];
    end
  end

  // PENDING COMPLETIONS
  // A completion received for a waiting slot's tag value is counted until its first
  // beat is checked. Counting stops once the request is sent, expired and its fence
  // open, so that a completion received after the expiry cannot hold the timeout past
  // the fence bound. A completion that was counted is then still checked ahead of any
  // that was not, because the CPU path takes a port's completions in the order the
  // port received them.
  logic [NumSlots-1:0] count_up;
  logic [NumSlots-1:0] count_down;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      count_up[s] = received_i && (received_tag_i[SlotWidth-1:0] == SlotWidth'(s)) &&
          slot_wait_i[s] && (slot_gen_i[s] == received_tag_i[7:SlotWidth]) && !window_closed[s];
      count_down[s] = checked_i && (checked_slot_i == SlotWidth'(s));
    end
  end

  // SLOT UPDATE
  always_comb begin
    armed_d = armed_q;
    due_d = due_q;
    deadline_d = deadline_q;
    sent_d = sent_q;
    fence_age_d = fence_age_q;
    pending_d = pending_q;

    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (sent_q[s] && expired[s] && tick_i &&
          (fence_age_q[s] != FenceAgeWidth'(CplFenceTicks))) begin
        fence_age_d[s] = fence_age_q[s] + 1'b1;
      end

      if (slot_wait_i[s] && normal_i && hit_deadline[s]) begin
        due_d[s] = 1'b1;
      end

      if (count_up[s] && !count_down[s] && (pending_q[s] != PendMax)) begin
        pending_d[s] = pending_q[s] + 1'b1;
      end else if (count_down[s] && !count_up[s] && (pending_q[s] != '0)) begin
        pending_d[s] = pending_q[s] - 1'b1;
      end
    end

    if (moved_i) begin
      deadline_d[moved_slot_i] = new_deadline;
      due_d[moved_slot_i] = 1'b0;
      sent_d[moved_slot_i] = 1'b1;
      fence_age_d[moved_slot_i] = '0;
    end

    if (start_i) begin
      armed_d[start_slot_i] = 1'b1;
      due_d[start_slot_i] = 1'b0;
      deadline_d[start_slot_i] = new_deadline;
      sent_d[start_slot_i] = 1'b0;
      fence_age_d[start_slot_i] = '0;
      pending_d[start_slot_i] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= '0;
      due_q <= '0;
      deadline_q <= '0;
      sent_q <= '0;
      fence_age_q <= '0;
      pending_q <= '0;
    end else begin
      armed_q <= armed_d;
      due_q <= due_d;
      deadline_q <= deadline_d;
      sent_q <= sent_d;
      fence_age_q <= fence_age_d;
      pending_q <= pending_d;
    end
  end

  // OUTPUTS
  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      release_o[s] = fence_open[s] && (pending_q[s] == '0);
    end
  end

  assign sent_o = sent_q;
  assign expired_o = expired;

  // ASSERTIONS
  `CAL_ASSERT(timer_start_unsent, start_i |-> !slot_wait_i[start_slot_i])
  `CAL_ASSERT(timer_moved_waiting, moved_i |-> slot_wait_i[moved_slot_i] && !sent_q[moved_slot_i])
  `CAL_ASSERT(timer_checked_waiting, checked_i |-> slot_wait_i[checked_slot_i])
  `CAL_ASSERT(timer_pending_cleared, start_i |=> pending_q[$past(start_slot_i)] == '0)

`ifndef SYNTHESIS
  // Only a sent request past its expiry ages its fence, and no further than its bound.
  // Once the counting window of a waiting slot closed, its count only falls.
  logic [NumSlots-1:0] fence_aged;
  logic [NumSlots-1:0] fence_age_over;
  logic [NumSlots-1:0] pending_rise;
  logic [NumSlots-1:0] pending_held;
  logic [NumSlots-1:0] pending_bare;
  logic [NumSlots-1:0] pending_full;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      fence_aged[s] = (fence_age_q[s] != '0);
      fence_age_over[s] = (fence_age_q[s] > FenceAgeWidth'(CplFenceTicks));
      pending_rise[s] = slot_wait_i[s] && window_closed[s] && (pending_d[s] > pending_q[s]);
      pending_held[s] = slot_wait_i[s] && window_closed[s] && (pending_q[s] != '0) &&
          (fence_age_q[s] == FenceAgeWidth'(CplFenceTicks));
      pending_bare[s] = count_down[s] && (pending_q[s] == '0);
      pending_full[s] = (pending_q[s] == PendMax);
    end
  end

  `CAL_ASSERT(timer_fence_age_sent, (fence_aged & slot_wait_i & ~(sent_q & due_q)) == '0)
  `CAL_ASSERT(timer_fence_age_bound, fence_age_over == '0)
  `CAL_ASSERT(timer_window_stays_closed, pending_rise == '0)
  `CAL_ASSERT(timer_pending_not_full, pending_full == '0)
  `CAL_COVER(timer_cover_fence_wait, (slot_wait_i & sent_q & due_q & ~fence_open) != '0)
  `CAL_COVER(timer_cover_pending_past_bound, pending_held != '0)
  `CAL_COVER(timer_cover_late_note, (slot_wait_i & window_closed) != '0 && received_i)
  `CAL_COVER(timer_cover_check_uncounted, pending_bare != '0)
`endif

endmodule
