// Two-level pick over a wide request vector: a registered pick per group of 16, then one over the groups.
`include "cal_assert.svh"

module cal_outb_pick #(
    parameter int unsigned NumReqs = 32,
    parameter bit RoundRobin = 1'b0,
    localparam int unsigned GroupSize = 16,
    localparam int unsigned LocalWidth = $clog2(GroupSize),
    localparam int unsigned NumGroups = (NumReqs + GroupSize - 1) / GroupSize,
    localparam int unsigned GroupWidth = (NumGroups > 1) ? $clog2(NumGroups) : 1,
    localparam int unsigned IdxWidth = (NumReqs > 1) ? $clog2(NumReqs) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [ NumReqs-1:0] req_i,
    input  logic                take_i,
    output logic                valid_o,
    output logic [IdxWidth-1:0] idx_o
);

  localparam int unsigned PadReqs = NumGroups * GroupSize;

  function automatic logic [LocalWidth-1:0] first_local(logic [GroupSize-1:0] bits);
    logic [LocalWidth-1:0] found;
    found = '0;
    for (int i = GroupSize - 1; i >= 0; i--) begin
      if (bits[i]) begin
        found = LocalWidth'(i);
      end
    end
    return found;
  endfunction

  function automatic logic [GroupWidth-1:0] first_group(logic [NumGroups-1:0] bits);
    logic [GroupWidth-1:0] found;
    found = '0;
    for (int i = NumGroups - 1; i >= 0; i--) begin
      if (bits[i]) begin
        found = GroupWidth'(i);
      end
    end
    return found;
  endfunction

  // Round robin starts after the last entry taken
  function automatic logic [LocalWidth-1:0] next_local(logic [GroupSize-1:0] bits,
                                                       logic [LocalWidth-1:0] last);
    logic [GroupSize-1:0] above;
    for (int unsigned i = 0; i < GroupSize; i++) begin
      above[i] = bits[i] && (LocalWidth'(i) > last);
    end
    return (above != '0) ? first_local(above) : first_local(bits);
  endfunction

  function automatic logic [GroupWidth-1:0] next_group(logic [NumGroups-1:0] bits,
                                                       logic [GroupWidth-1:0] last);
    logic [NumGroups-1:0] above;
    for (int unsigned i = 0; i < NumGroups; i++) begin
      above[i] = bits[i] && (GroupWidth'(i) > last);
    end
    return (above != '0) ? first_group(above) : first_group(bits);
  endfunction

  // GROUP REGISTERS
  logic [NumGroups-1:0] group_valid_q;
  logic [NumGroups-1:0][LocalWidth-1:0] group_pick_q;
  logic [NumGroups-1:0][LocalWidth-1:0] group_last_q;
  logic [GroupWidth-1:0] group_rr_q;
  logic [GroupWidth-1:0] sel_group;
  logic [LocalWidth-1:0] sel_local;
  logic [NumGroups-1:0] next_valid;
  logic [NumGroups-1:0][LocalWidth-1:0] next_pick;
  logic [PadReqs-1:0] req_pad;

  assign req_pad = PadReqs'(req_i);

  // FIRST LEVEL
  // The entry taken this cycle is left out, because its request drops only after the edge.
  always_comb begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      logic [GroupSize-1:0] bits;
      bits = req_pad[g*GroupSize+:GroupSize];
      if (take_i && (sel_group == GroupWidth'(g))) begin
        bits[group_pick_q[g]] = 1'b0;
      end
      next_valid[g] = (bits != '0);
      next_pick[g]  = RoundRobin ? next_local(bits, group_last_q[g]) : first_local(bits);
    end
  end

  // SECOND LEVEL
  always_comb begin
    sel_group = RoundRobin ? next_group(group_valid_q, group_rr_q) : first_group(group_valid_q);
    sel_local = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      if (sel_group == GroupWidth'(g)) begin
        sel_local = group_pick_q[g];
      end
    end
  end

  assign valid_o = (group_valid_q != '0);
  assign idx_o   = IdxWidth'(32'(sel_group) * GroupSize + 32'(sel_local));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= '0;
      group_pick_q <= '0;
      group_last_q <= '0;
      group_rr_q <= '0;
    end else begin
      group_valid_q <= next_valid;
      group_pick_q  <= next_pick;
      if (take_i) begin
        group_rr_q <= sel_group;
        for (int unsigned g = 0; g < NumGroups; g++) begin
          if (sel_group == GroupWidth'(g)) begin
            group_last_q[g] <= sel_local;
          end
        end
      end
    end
  end

  // ASSERTIONS
  // A registered pick stays requested until it is taken, so it is never stale.
  `CAL_ASSERT(pick_take_valid, take_i |-> valid_o)
  `CAL_ASSERT(pick_still_requested, valid_o |-> req_pad[32'(sel_group)*GroupSize+32'(sel_local)])

endmodule
