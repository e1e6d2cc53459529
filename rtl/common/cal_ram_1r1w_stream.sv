// One-read one-write RAM whose read side shows the entry at a queue pointer in every cycle.
`include "cal_assert.svh"

module cal_ram_1r1w_stream #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic [AddrWidth-1:0] slot_i,   // read pointer, from a register
    input  logic                 step_i,   // the pointer moves to the next entry at this edge
    output logic [    Width-1:0] rdata_o   // entry at slot_i
);

  // LOOKAHEAD READ
  // The RAM always reads the entry after the pointer, so a step finds its data
  // in the RAM output register. Without a step the entry is held here. A write
  // to the entry that is shown next goes to the hold register, because the RAM
  // read of the same cycle returns the old entry.
  logic [AddrWidth-1:0] next_slot;
  logic [    Width-1:0] ram_rdata;
  logic                 write_current;
  logic                 write_next;
  logic                 use_ram_q;
  logic [    Width-1:0] hold_q;

  assign next_slot = (slot_i == AddrWidth'(Depth - 1)) ? '0 : slot_i + 1'b1;
  assign write_current = we_i && (waddr_i == slot_i);
  assign write_next = we_i && (waddr_i == next_slot);
  assign rdata_o = use_ram_q ? ram_rdata : hold_q;

  cal_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i),
      .re_i   (1'b1),
      .raddr_i(next_slot),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_ram_q <= 1'b0;
    end else begin
      use_ram_q <= step_i && !write_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i ? write_next : write_current) begin
      hold_q <= wdata_i;
    end else if (!step_i) begin
      hold_q <= rdata_o;
    end
  end

  // ASSERTIONS
  `CAL_ASSERT_KNOWN(ram_stream_step_known, step_i)
  `CAL_ASSERT(ram_stream_slot_range, 32'(slot_i) < Depth)
  `CAL_ASSERT(ram_stream_write_range, we_i |-> 32'(waddr_i) < Depth)

`ifndef SYNTHESIS
  // Reference copy in flops, for simulation only. The pointer must move by
  // steps alone, so every entry written is shown as written.
  logic [Depth-1:0][Width-1:0] model_q;
  logic [Depth-1:0] model_written_q;
  logic [AddrWidth-1:0] model_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_written_q <= '0;
    end else if (we_i) begin
      model_written_q[waddr_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      model_q[waddr_i] <= wdata_i;
    end
    model_slot_q <= step_i ? next_slot : slot_i;
  end

  `CAL_ASSERT(ram_stream_pointer_steps, ##1 slot_i == model_slot_q)
  `CAL_ASSERT(ram_stream_read, model_written_q[slot_i] |-> rdata_o == model_q[slot_i])
`endif

endmodule
