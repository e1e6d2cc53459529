// Same-ID order of AXI transactions: a chain per ID, so only the oldest of an ID may answer.
`include "cal_assert.svh"

module cal_outb_idorder #(
    parameter int unsigned NumTxns  = 16,
    parameter int unsigned IdWidth  = 8,
    parameter int unsigned IdxWidth = 9
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                alloc_i,
    input  logic [ IdWidth-1:0] alloc_id_i,
    input  logic [IdxWidth-1:0] alloc_idx_i,
    input  logic                retire_i,
    input  logic [ IdWidth-1:0] retire_id_i,
    input  logic [IdxWidth-1:0] retire_idx_i,
    output logic [ NumTxns-1:0] has_pred_o
);

  localparam int unsigned NumIds = 1 << IdWidth;
  localparam int unsigned SelWidth = $clog2(NumTxns);

  // Indices are carried at the large build's width
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SelWidth-1:0] sel(logic [IdxWidth-1:0] idx);
    return SelWidth'(idx);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // TAIL OF EACH ID
  logic [NumIds-1:0] tail_valid_q;
  logic [NumIds-1:0][IdxWidth-1:0] tail_q;

  // SUCCESSOR LINKS
  logic [NumTxns-1:0] has_pred_q;
  logic [NumTxns-1:0] has_succ_q;
  logic [NumTxns-1:0][IdxWidth-1:0] succ_q;

  logic pred_live;
  logic [IdxWidth-1:0] pred_idx;
  logic tail_retires;

  assign pred_idx = tail_q[alloc_id_i];
  assign pred_live = tail_valid_q[alloc_id_i] && !(retire_i && (retire_idx_i == pred_idx));
  assign tail_retires = retire_i && tail_valid_q[retire_id_i] &&
      (tail_q[retire_id_i] == retire_idx_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_valid_q <= '0;
      tail_q <= '0;
      has_pred_q <= '0;
      has_succ_q <= '0;
      succ_q <= '0;
    end else begin
      // Retire first, so that an allocation of the same ID in this cycle wins
      if (retire_i) begin
        has_succ_q[sel(retire_idx_i)] <= 1'b0;
        if (has_succ_q[sel(retire_idx_i)]) begin
          has_pred_q[sel(succ_q[sel(retire_idx_i)])] <= 1'b0;
        end
        if (tail_retires) begin
          tail_valid_q[retire_id_i] <= 1'b0;
        end
      end
      if (alloc_i) begin
        tail_valid_q[alloc_id_i] <= 1'b1;
        tail_q[alloc_id_i] <= alloc_idx_i;
        has_pred_q[sel(alloc_idx_i)] <= pred_live;
        has_succ_q[sel(alloc_idx_i)] <= 1'b0;
        if (pred_live) begin
          has_succ_q[sel(pred_idx)] <= 1'b1;
          succ_q[sel(pred_idx)] <= alloc_idx_i;
        end
      end
    end
  end

  assign has_pred_o = has_pred_q;

  // ASSERTIONS
  `CAL_ASSERT(idorder_alloc_in_range, alloc_i |-> (32'(alloc_idx_i) < NumTxns))
  `CAL_ASSERT(idorder_retire_in_range, retire_i |-> (32'(retire_idx_i) < NumTxns))
  `CAL_ASSERT(idorder_retire_head, retire_i |-> !has_pred_q[sel(retire_idx_i)])
  `CAL_ASSERT(idorder_distinct, (alloc_i && retire_i) |-> (alloc_idx_i != retire_idx_i))

endmodule
