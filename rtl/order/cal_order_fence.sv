// Per-port completion tracking: issued and completed counters per write destination.
`include "cal_assert.svh"

module cal_order_fence
  import cal_pkg::*;
#(
    parameter  int unsigned NumDest   = NumWriteDest + MaxPorts,
    parameter  int unsigned NumSnap   = 2,
    localparam int unsigned DestWidth = $clog2(NumDest)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 issue_i,
    input logic [DestWidth-1:0] issue_dest_i,
    input logic [  NumDest-1:0] done_i,        // completions reported by the write paths

    output logic [NumDest-1:0] clear_o,  // nothing outstanding
    output logic [NumDest-1:0] room_o,   // another write may issue

    input  logic [NumSnap-1:0] snap_take_i,  // held while the entry waits
    input  logic [NumSnap-1:0] snap_done_i,  // entry leaves its queue
    output logic [NumSnap-1:0] snap_met_o
);

  // Outstanding writes per destination stay below half the counter range, so
  // the modulo difference of two counters is never ambiguous.
  localparam int unsigned CountWidth = 8;
  localparam int unsigned MaxOutstanding = (1 << (CountWidth - 1)) - 1;

  logic [NumDest-1:0][CountWidth-1:0] issued_q;
  logic [NumDest-1:0][CountWidth-1:0] done_q;
  logic [NumDest-1:0][CountWidth-1:0] outstanding;

  // COUNTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      done_q   <= '0;
    end else begin
      for (int unsigned d = 0; d < NumDest; d++) begin
        if (issue_i && (issue_dest_i == DestWidth'(d))) begin
          issued_q[d] <= issued_q[d] + 1'b1;
        end
        done_q[d] <= done_q[d] + CountWidth'(done_i[d]);
      end
    end
  end

  for (genvar d = 0; d < NumDest; d++) begin : gen_status
    assign outstanding[d] = issued_q[d] - done_q[d];
    assign clear_o[d] = (outstanding[d] == '0);
    assign room_o[d] = (outstanding[d] < CountWidth'(MaxOutstanding));
  end

  // SNAPSHOTS
  // A met bit is sticky, because later completions may carry the completed
  // counter past the snapshot by more than half the range while another
  // destination still holds the entry.
  logic [NumSnap-1:0] snap_valid_q;
  logic [NumSnap-1:0][NumDest-1:0][CountWidth-1:0] snap_q;
  logic [NumSnap-1:0][NumDest-1:0] met_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_valid_q <= '0;
      snap_q <= '0;
      met_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NumSnap; k++) begin
        snap_valid_q[k] <= snap_take_i[k] && !snap_done_i[k];
        if (snap_take_i[k] && !snap_valid_q[k]) begin
          snap_q[k] <= issued_q;
          met_q[k]  <= clear_o;
        end else if (snap_take_i[k]) begin
          for (int unsigned d = 0; d < NumDest; d++) begin
            logic [CountWidth-1:0] ahead;
            ahead = done_q[d] - snap_q[k][d];
            if (!ahead[CountWidth-1]) begin
              met_q[k][d] <= 1'b1;
            end
          end
        end
      end
    end
  end

  for (genvar k = 0; k < NumSnap; k++) begin : gen_met
    // In the first cycle the snapshot equals the live issued counters
    assign snap_met_o[k] = snap_valid_q[k] ? (&met_q[k]) : (&clear_o);
  end

  // ASSERTIONS
  for (genvar d = 0; d < NumDest; d++) begin : gen_assert
    `CAL_ASSERT(fence_wrap, outstanding[d] <= CountWidth'(MaxOutstanding))
    `CAL_ASSERT(fence_issue_room, (issue_i && (issue_dest_i == DestWidth'(d))) |-> room_o[d])
    `CAL_ASSERT(fence_done_issued, done_i[d] |-> !clear_o[d])
  end

  // Writes issued before each snapshot that still lack their completion, counted
  // apart from the snapshot logic. A met snapshot must have none left.
`ifndef SYNTHESIS
  logic [NumSnap-1:0][NumDest-1:0][CountWidth-1:0] check_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_before_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NumSnap; k++) begin
        for (int unsigned d = 0; d < NumDest; d++) begin
          if (!snap_take_i[k]) begin
            check_before_q[k][d] <= '0;
          end else if (!snap_valid_q[k]) begin
            check_before_q[k][d] <= outstanding[d] - CountWidth'(done_i[d]);
          end else if (done_i[d] && (check_before_q[k][d] != '0)) begin
            check_before_q[k][d] <= check_before_q[k][d] - 1'b1;
          end
        end
      end
    end
  end

  for (genvar k = 0; k < NumSnap; k++) begin : gen_snap_assert
    `CAL_ASSERT(fence_met_all_done,
                snap_take_i[k] && snap_met_o[k] |->
                (snap_valid_q[k] ? (check_before_q[k] == '0) : (&clear_o)))
  end
`endif

endmodule
