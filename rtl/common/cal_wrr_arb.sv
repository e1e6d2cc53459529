// Weighted round-robin arbiter: a winner keeps the grant for up to its weight in
// consecutive grants, then priority moves past it.
`include "cal_assert.svh"

module cal_wrr_arb #(
    parameter int unsigned NumReq = 4,
    parameter int unsigned WeightWidth = 4,
    localparam int unsigned IdxWidth = (NumReq > 1) ? $clog2(NumReq) : 1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic [  NumReq-1:0]                  req_i,
    input  logic [  NumReq-1:0][WeightWidth-1:0] weight_i,
    input  logic                                 advance_i,     // grant taken this cycle
    output logic [  NumReq-1:0]                  grant_o,
    output logic [IdxWidth-1:0]                  grant_idx_o,
    output logic                                 grant_valid_o
);

  logic [IdxWidth-1:0] last_q;
  logic [WeightWidth-1:0] credit_q;
  logic [IdxWidth-1:0] pick;
  logic pick_valid;
  logic stay;

  // Current holder keeps the grant while it requests and has credit left
  assign stay = req_i[last_q] && (credit_q != '0);

  // ROUND-ROBIN PICK
  always_comb begin
    pick = last_q;
    pick_valid = 1'b0;
    for (int unsigned offset = 1; offset <= NumReq; offset++) begin
      int unsigned candidate;
      candidate = int'(last_q) + offset;
      if (candidate >= NumReq) begin
        candidate = candidate - NumReq;
      end
      if (!pick_valid && req_i[candidate]) begin
        pick = IdxWidth'(candidate);
        pick_valid = 1'b1;
      end
    end
  end

  assign grant_idx_o   = stay ? last_q : pick;
  assign grant_valid_o = stay || pick_valid;

  always_comb begin
    grant_o = '0;
    if (grant_valid_o) begin
      grant_o[grant_idx_o] = 1'b1;
    end
  end

  // WEIGHT CREDIT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q   <= '0;
      credit_q <= '0;
    end else if (advance_i && grant_valid_o) begin
      if (stay) begin
        credit_q <= credit_q - 1'b1;
      end else begin
        last_q   <= pick;
        credit_q <= (weight_i[pick] == '0) ? '0 : weight_i[pick] - 1'b1;
      end
    end
  end

  `CAL_ASSERT(wrr_onehot, $onehot0(grant_o))
  `CAL_ASSERT(wrr_grant_requested, grant_valid_o |-> req_i[grant_idx_o])

endmodule
