// Round robin of the event log slots, picked in groups so that no priority chain spans every slot.
`include "cal_assert.svh"

module cal_time_log_arb #(
    parameter int unsigned NumReq = 17,
    parameter int unsigned GroupSize = 9,
    localparam int unsigned IdxWidth = (NumReq > 1) ? $clog2(NumReq) : 1,
    localparam int unsigned NumGroups = (NumReq + GroupSize - 1) / GroupSize,
    localparam int unsigned PadWidth = NumGroups * GroupSize
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [  NumReq-1:0] req_i,
    input  logic                advance_i,     // grant taken this cycle
    output logic [  NumReq-1:0] grant_o,
    output logic [IdxWidth-1:0] grant_idx_o,
    output logic                grant_valid_o
);

  // FIRST SET BIT
  // Found within each group and then among the groups, which gives the same
  // answer as one chain over every request.
  function automatic logic [GroupSize-1:0] group_first(logic [GroupSize-1:0] bits);
    logic [GroupSize-1:0] first;
    logic seen;
    seen = 1'b0;
    for (int unsigned index = 0; index < GroupSize; index++) begin
      first[index] = bits[index] && !seen;
      seen = seen || bits[index];
    end
    return first;
  endfunction

  function automatic logic [NumGroups-1:0] which_group(logic [NumGroups-1:0] any);
    logic [NumGroups-1:0] first;
    logic seen;
    seen = 1'b0;
    for (int unsigned group = 0; group < NumGroups; group++) begin
      first[group] = any[group] && !seen;
      seen = seen || any[group];
    end
    return first;
  endfunction

  function automatic logic [NumReq-1:0] lowest_one(logic [NumReq-1:0] bits);
    logic [ PadWidth-1:0] padded;
    logic [NumGroups-1:0] any;
    logic [NumGroups-1:0] chosen;
    // The padding of the last group is never granted
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ PadWidth-1:0] first;
    /* verilator lint_on UNUSEDSIGNAL */
    padded = PadWidth'(bits);
    for (int unsigned group = 0; group < NumGroups; group++) begin
      any[group] = (padded[group*GroupSize+:GroupSize] != '0);
    end
    chosen = which_group(any);
    first  = '0;
    for (int unsigned group = 0; group < NumGroups; group++) begin
      if (chosen[group]) begin
        first[group*GroupSize+:GroupSize] = group_first(padded[group*GroupSize+:GroupSize]);
      end
    end
    return first[NumReq-1:0];
  endfunction

  // PICK
  // The pointer is kept as a mask of the requests after the last winner, so
  // no index is decoded on the way to the grant.
  logic [NumReq-1:0] after_q;
  logic [NumReq-1:0] later_req;
  logic [NumReq-1:0] later_first;
  logic [NumReq-1:0] any_first;

  assign later_req = req_i & after_q;
  assign later_first = lowest_one(later_req);
  assign any_first = lowest_one(req_i);
  assign grant_o = (later_req != '0) ? later_first : any_first;
  assign grant_valid_o = (req_i != '0);

  always_comb begin
    grant_idx_o = '0;
    for (int unsigned index = 0; index < NumReq; index++) begin
      if (grant_o[index]) begin
        grant_idx_o = grant_idx_o | IdxWidth'(index);
      end
    end
  end

  // POINTER
  // Reset as if request 0 had won last
  logic [NumReq-1:0] after_d;

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int unsigned index = 0; index < NumReq; index++) begin
      after_d[index] = seen;
      seen = seen || grant_o[index];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_q <= ~NumReq'(1);
    end else if (advance_i && grant_valid_o) begin
      after_q <= after_d;
    end
  end

  `CAL_ASSERT(log_arb_onehot, $onehot0(grant_o))
  `CAL_ASSERT(log_arb_requested, grant_valid_o |-> req_i[grant_idx_o])
  `CAL_ASSERT(log_arb_valid, grant_valid_o == (grant_o != '0))

endmodule
