// Egress stall timers of one port, one per class.
`include "cal_assert.svh"

module cal_tx_stall
  import cal_pkg::*;
#(
    parameter int unsigned NumClasses = 3,
    parameter int unsigned LimitWidth = 24
) (
    input  logic                  clk_i,
    // Assertions sample rst_ni in disable iff; every flop resets asynchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  active_i,  // port normal, link up
    input  logic [LimitWidth-1:0] limit_i,   // zero disables
    input  logic [NumClasses-1:0] queued_i,  // class holds a TLP, queued or in flight
    input  logic [NumClasses-1:0] sent_i,    // last beat of a class TLP taken
    output logic                  stall_o,   // one-cycle pulse
    output logic [NumClasses-1:0] class_o    // classes that reached the limit
);

  logic [NumClasses-1:0][LimitWidth-1:0] count_q;
  logic [NumClasses-1:0] reported_q;  // this wait has fired
  logic [NumClasses-1:0] waiting;
  logic [NumClasses-1:0] reached;
  logic [NumClasses-1:0] hit;
  logic stall_q;
  logic [NumClasses-1:0] class_q;

  // COUNTERS
  // A class counts while it holds a TLP and sends nothing, also while the
  // limit is zero. The compare is made on the incremented value, so a limit of
  // N fires in the Nth waiting cycle. It is a threshold, so a limit written
  // below a running count fires at once. The increment is one bit wider than
  // the count, so a count parked at all ones has reached every limit.
  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      waiting[cls] = active_i && queued_i[cls] && !sent_i[cls];
      reached[cls] = ((LimitWidth + 1)'(count_q[cls]) + 1'b1) >= (LimitWidth + 1)'(limit_i);
      hit[cls] = waiting[cls] && (limit_i != '0) && !reported_q[cls] && reached[cls];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      reported_q <= '0;
    end else begin
      for (int unsigned cls = 0; cls < NumClasses; cls++) begin
        if (!waiting[cls]) begin
          count_q[cls] <= '0;
          reported_q[cls] <= 1'b0;
        end else begin
          if (count_q[cls] != '1) begin
            count_q[cls] <= count_q[cls] + 1'b1;
          end
          if (hit[cls]) begin
            reported_q[cls] <= 1'b1;
          end
        end
      end
    end
  end

  // REPORT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= 1'b0;
      class_q <= '0;
    end else begin
      stall_q <= |hit;
      class_q <= hit;
    end
  end

  assign stall_o = stall_q;
  assign class_o = class_q;

  // ASSERTIONS
  `CAL_ASSERT(stall_pulse_has_class, stall_o |-> class_o != '0)
  `CAL_ASSERT(stall_quiet_when_idle, !active_i |=> !stall_o)
  for (genvar cls = 0; cls < NumClasses; cls++) begin : gen_checks
    `CAL_ASSERT(stall_once_per_wait, hit[cls] |=> !hit[cls])
  end

`ifndef SYNTHESIS
  // A non-zero limit written while a class waits unreported must fire within
  // that many cycles, the cycle in which it arrives counted as the first,
  // however long the class had waited before.
  logic [LimitWidth-1:0] check_limit_q;
  logic [NumClasses-1:0] check_fired_q;
  logic [NumClasses-1:0] check_armed_q;
  logic [NumClasses-1:0][LimitWidth-1:0] check_since_q;
  logic limit_written;

  assign limit_written = (limit_i != check_limit_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_limit_q <= '0;
      check_fired_q <= '0;
      check_armed_q <= '0;
      check_since_q <= '0;
    end else begin
      check_limit_q <= limit_i;
      for (int unsigned cls = 0; cls < NumClasses; cls++) begin
        check_fired_q[cls] <= waiting[cls] && (check_fired_q[cls] || hit[cls]);
        if (!waiting[cls] || hit[cls] || check_fired_q[cls] || (limit_i == '0)) begin
          check_armed_q[cls] <= 1'b0;
          check_since_q[cls] <= '0;
        end else if (limit_written) begin
          check_armed_q[cls] <= 1'b1;
          check_since_q[cls] <= LimitWidth'(1);
        end else if (check_armed_q[cls] && (check_since_q[cls] != '1)) begin
          check_since_q[cls] <= check_since_q[cls] + 1'b1;
        end
      end
    end
  end

  for (genvar cls = 0; cls < NumClasses; cls++) begin : gen_limit_checks
    `CAL_ASSERT(
        stall_within_written_limit,
        check_armed_q[cls] && waiting[cls] && !limit_written |-> (check_since_q[cls] < limit_i))
  end
`endif

endmodule
