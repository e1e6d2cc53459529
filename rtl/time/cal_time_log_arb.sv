// Round robin of the event log slots in two groups, so that no pick spans every slot.
`include "cal_assert.svh"

module cal_time_log_arb #(
    parameter int unsigned NumReq = 17,
    parameter int unsigned SplitAt = 8,  // first request of the second group
    localparam int unsigned IdxWidth = (NumReq > 1) ? $clog2(NumReq) : 1,
    localparam int unsigned LowSize = SplitAt
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [  NumReq-1:0] req_i,
    input  logic                advance_i,     // grant taken this cycle
    output logic [  NumReq-1:0] grant_o,
    output logic [IdxWidth-1:0] grant_idx_o,
    output logic                grant_valid_o
);

  // BIT HELPERS
  function automatic logic [NumReq-1:0] lower_any(logic [NumReq-1:0] bits);
    logic [NumReq-1:0] below;
    below[0] = 1'b0;
    for (int unsigned index = 1; index < NumReq; index++) begin
      below[index] = below[index-1] | bits[index-1];
    end
    return below;
  endfunction

  function automatic logic [NumReq-1:0] lowest_one(logic [NumReq-1:0] bits);
    return bits & ~lower_any(bits);
  endfunction

  // GROUP PICKS
  // Each group keeps a registered mask of the requests after its last winner.
  // The masks hold zeros outside their own group.
  logic [NumReq-1:0] low_bits;
  logic [NumReq-1:0] high_bits;
  logic [NumReq-1:0] low_after_q;
  logic [NumReq-1:0] high_after_q;
  logic [NumReq-1:0] low_req;
  logic [NumReq-1:0] high_req;
  logic [NumReq-1:0] low_pick;
  logic [NumReq-1:0] high_pick;
  logic low_valid;
  logic high_valid;

  assign low_bits = NumReq'((1 << LowSize) - 1);
  assign high_bits = ~low_bits;
  assign low_req = req_i & low_bits;
  assign high_req = req_i & high_bits;
  assign low_valid = (low_req != '0);
  assign high_valid = (high_req != '0);

  always_comb begin
    logic [NumReq-1:0] low_later;
    logic [NumReq-1:0] high_later;
    low_later  = low_req & low_after_q;
    high_later = high_req & high_after_q;
    low_pick   = lowest_one((low_later != '0) ? low_later : low_req);
    high_pick  = lowest_one((high_later != '0) ? high_later : high_req);
  end

  // GROUP TURN
  logic high_turn_q;  // the high group goes first when both request
  logic take_high;

  assign take_high = high_valid && (!low_valid || high_turn_q);
  assign grant_o = take_high ? high_pick : low_pick;
  assign grant_valid_o = low_valid || high_valid;

  always_comb begin
    grant_idx_o = '0;
    for (int unsigned index = 0; index < NumReq; index++) begin
      if (grant_o[index]) begin
        grant_idx_o = grant_idx_o | IdxWidth'(index);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_after_q  <= '0;
      high_after_q <= '0;
      high_turn_q  <= 1'b0;
    end else if (advance_i && grant_valid_o) begin
      high_turn_q <= !take_high;
      if (take_high) begin
        high_after_q <= ~lower_any(high_pick) & ~high_pick & high_bits;
      end else begin
        low_after_q <= ~lower_any(low_pick) & ~low_pick & low_bits;
      end
    end
  end

  `CAL_ASSERT(log_arb_onehot, $onehot0(grant_o))
  `CAL_ASSERT(log_arb_requested, grant_valid_o |-> req_i[grant_idx_o])
  `CAL_ASSERT(log_arb_valid, grant_valid_o == (grant_o != '0))

endmodule
