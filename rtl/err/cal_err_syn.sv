// Synthesized completion queue of one requester port, fed by every source under round robin.
`include "cal_assert.svh"

module cal_err_syn
  import cal_pkg::*;
#(
    parameter int unsigned NumSources = 4,
    parameter int unsigned Depth = 32
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,
    input  logic                      drop_i,        // port not normal: take and discard
    input  logic     [NumSources-1:0] req_i,         // valid requests for this port
    input  syn_cpl_t [NumSources-1:0] syn_i,
    output logic     [NumSources-1:0] accept_o,
    output logic                      full_stall_o,  // a granted request found the queue full
    output logic                      valid_o,
    input  logic                      ready_i,
    output syn_cpl_t                  syn_o
);

  localparam int unsigned IdxWidth = (NumSources > 1) ? $clog2(NumSources) : 1;
  localparam int unsigned SynWidth = $bits(syn_cpl_t);

  // SOURCE ARBITRATION
  logic [NumSources-1:0] grant;
  logic [IdxWidth-1:0] grant_idx;
  logic grant_valid;
  logic full;
  logic empty;
  logic push;
  logic take;

  cal_wrr_arb #(
      .NumReq     (NumSources),
      .WeightWidth(1)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (req_i),
      .weight_i     ('0),
      .advance_i    (take),
      .grant_o      (grant),
      .grant_idx_o  (grant_idx),
      .grant_valid_o(grant_valid)
  );

  assign take = grant_valid && (drop_i || !full);
  assign push = take && !drop_i;
  assign accept_o = take ? grant : '0;
  assign full_stall_o = grant_valid && !drop_i && full;

  // One-hot select of the granted payload
  syn_cpl_t granted;

  always_comb begin
    granted = '0;
    for (int unsigned src = 0; src < NumSources; src++) begin
      granted = granted | (grant[src] ? syn_i[src] : '0);
    end
  end

  // QUEUE
  logic [SynWidth-1:0] head;
  logic unused_count;
  logic [$clog2(Depth + 1)-1:0] count;

  cal_fifo #(
      .Width(SynWidth),
      .Depth(Depth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .push_i     (push),
      .push_data_i(granted),
      .full_o     (full),
      .pop_i      (valid_o && ready_i),
      .pop_data_o (head),
      .empty_o    (empty),
      .count_o    (count)
  );

  assign unused_count = ^{count, grant_idx};
  assign valid_o = !empty && !flush_i;
  assign syn_o = syn_cpl_t'(head);

  // ASSERTIONS
  `CAL_ASSERT(syn_no_overflow, !(push && full))
  `CAL_ASSERT(syn_accept_onehot, $onehot0(accept_o))
  `CAL_ASSERT(syn_out_stable, valid_o && !ready_i && !flush_i && !$past(flush_i)
                              ##1 !flush_i |-> valid_o && $stable(syn_o))
  `CAL_COVER(syn_cover_full, full_stall_o)

endmodule
