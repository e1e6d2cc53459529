// One egress class queue in flops, with a sticky order-stamp eligibility bit per entry.
`include "cal_assert.svh"

module cal_order_egress_queue
  import cal_pkg::*;
#(
    parameter int unsigned Depth = 16,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                         clk_i,
    // Assertions sample rst_ni in disable iff; every flop resets asynchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         flush_i,
    input  logic                         push_i,
    input  egr_entry_t                   push_entry_i,   // eligible is ignored
    input  logic       [            7:0] push_beats_i,
    input  logic       [ StampWidth-1:0] push_stamp_i,
    input  logic                         push_exempt_i,  // posted, or a completion with RO
    input  logic       [ StampWidth-1:0] posted_sent_i,  // posted pops before this cycle
    input  logic       [EgrSeqWidth-1:0] seq_floor_i,    // sequence 1024 TLPs before the next
    input  logic                         pop_i,
    output logic                         head_valid_o,
    output egr_entry_t                   head_o,
    output logic       [            7:0] head_beats_o,
    output logic       [ CountWidth-1:0] count_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  // STORAGE
  egr_entry_t [Depth-1:0] entry_q;
  logic [Depth-1:0][7:0] beats_q;
  logic [Depth-1:0][StampWidth-1:0] stamp_q;
  logic [Depth-1:0] eligible_q;
  logic [Depth-1:0] aged_q;
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_q;

  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entry_q[write_ptr_q] <= push_entry_i;
      beats_q[write_ptr_q] <= push_beats_i;
      stamp_q[write_ptr_q] <= push_stamp_i;
    end
  end

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (pop_i) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      count_q <= count_q + CountWidth'(push_i) - CountWidth'(pop_i);
    end
  end

  // ELIGIBILITY
  // The posted pop count moves by at most one a cycle, so it passes through every
  // stamp value and an equality compare suffices. The bit stays set afterwards.
  // The flags compare the registered count, which keeps this cycle's pop out of
  // every entry, so a flag is set one cycle after the pop that frees its entry.
  // The head compares its own stamp with the same count to cover that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_q <= '0;
    end else begin
      for (int unsigned index = 0; index < Depth; index++) begin
        if (push_i && (write_ptr_q == PtrWidth'(index))) begin
          eligible_q[index] <= push_exempt_i || (push_stamp_i == posted_sent_i);
        end else if (stamp_q[index] == posted_sent_i) begin
          eligible_q[index] <= 1'b1;
        end
      end
    end
  end

  // AGE
  // An entry that 1024 later TLPs have joined behind is shown to the transmit unit
  // with the floor as its sequence. The sequence compare then never spans more than
  // 1024, however long an entry waits, and aged entries tie as the oldest. The
  // sequence moves by at most one a cycle, so the floor passes every entry's value.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aged_q <= '0;
    end else if (flush_i) begin
      aged_q <= '0;
    end else begin
      for (int unsigned index = 0; index < Depth; index++) begin
        if (push_i && (write_ptr_q == PtrWidth'(index))) begin
          aged_q[index] <= 1'b0;
        end else if (entry_q[index].seq == seq_floor_i) begin
          aged_q[index] <= 1'b1;
        end
      end
    end
  end

  // HEAD
  // The head entry is kept in its own register, loaded from the entry behind it
  // or from the push, so that the transmit unit's choice starts from flops
  // instead of a read of the whole queue. The entry to load is picked from the
  // pointers alone, and the pop, which arrives late from the transmit unit's
  // credit check, only enables the load.
  egr_entry_t head_q;
  logic [7:0] head_beats_q;
  logic [StampWidth-1:0] head_stamp_q;
  logic head_eligible;
  logic load_head;
  logic load_push;
  logic [PtrWidth-1:0] load_ptr;

  assign load_ptr  = (count_q == '0) ? read_ptr_q : next_ptr(read_ptr_q);
  assign load_push = push_i && (load_ptr == write_ptr_q);
  assign load_head = !flush_i && (pop_i || (count_q == '0));

  always_ff @(posedge clk_i) begin
    if (load_head) begin
      if (load_push) begin
        head_q <= push_entry_i;
        head_beats_q <= push_beats_i;
        head_stamp_q <= push_stamp_i;
      end else begin
        head_q <= entry_q[load_ptr];
        head_beats_q <= beats_q[load_ptr];
        head_stamp_q <= stamp_q[load_ptr];
      end
    end
  end

  assign head_eligible = eligible_q[read_ptr_q] || (head_stamp_q == posted_sent_i);

  always_comb begin
    head_o = head_q;
    head_o.eligible = head_eligible;
    if (aged_q[read_ptr_q]) begin
      head_o.seq = seq_floor_i;
    end
  end

  assign head_valid_o = (count_q != '0);
  assign head_beats_o = head_beats_q;
  assign count_o = count_q;

  `CAL_ASSERT(egr_queue_no_overflow, push_i |-> (count_q != CountWidth'(Depth)) || pop_i)
  `CAL_ASSERT(egr_queue_no_underflow, pop_i |-> head_valid_o)
  `CAL_ASSERT(egr_queue_push_young, push_i |-> push_entry_i.seq != seq_floor_i)
  `CAL_ASSERT(
      egr_queue_head_copy,
      head_valid_o |-> (head_q == entry_q[read_ptr_q]) && (head_beats_q == beats_q[read_ptr_q]))
  `CAL_ASSERT(egr_queue_head_stamp, head_valid_o |-> head_stamp_q == stamp_q[read_ptr_q])
  // A head that matches the count without a pop holds the match in its flag
  `CAL_ASSERT(
      egr_queue_eligible_stage,
      head_valid_o && !pop_i && !flush_i && (head_stamp_q == posted_sent_i) |=> eligible_q[read_ptr_q])

endmodule
