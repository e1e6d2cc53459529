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
  logic [NumClasses-1:0] hit;
  logic stall_q;
  logic [NumClasses-1:0] class_q;

  // COUNTERS
  // A class counts while it holds a TLP and sends nothing. The compare is made
  // on the incremented value, so a limit of N fires in the Nth waiting cycle.
  // It is a threshold, so a limit written below a running count fires at once.
  // A hit parks the count at all ones, which marks the wait as reported.
  always_comb begin
    for (int unsigned cls = 0; cls < NumClasses; cls++) begin
      hit[cls] = active_i && queued_i[cls] && !sent_i[cls] && (limit_i != '0) &&
          (count_q[cls] != '1) && ((count_q[cls] + 1'b1) >= limit_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned cls = 0; cls < NumClasses; cls++) begin
        if (!active_i || !queued_i[cls] || sent_i[cls]) begin
          count_q[cls] <= '0;
        end else if (hit[cls]) begin
          count_q[cls] <= '1;
        end else if (count_q[cls] != '1) begin
          count_q[cls] <= count_q[cls] + 1'b1;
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

endmodule
