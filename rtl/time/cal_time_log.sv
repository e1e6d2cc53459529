// Event log: a two-input staging buffer in front of a 64-entry RAM queue.
`include "cal_assert.svh"

module cal_time_log
  import cal_pkg::*;
#(
    parameter int unsigned Depth = 64,
    localparam int unsigned EntryWidth = 64 + $bits(event_type_e) + PortIdxWidth + 16,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [63:0] cycles_i,
    input event_t err_event_i,
    input event_t msi_event_i,

    // HEAD READ
    input  logic                  read_i,     // take one entry, data next cycle
    output logic [EntryWidth-1:0] rdata_o,
    output logic [CountWidth-1:0] count_o,    // entries in the RAM
    output logic                  pending_o,  // entries in the staging buffer
    output logic [           1:0] lost_o      // events lost this cycle
);

  localparam int unsigned StageDepth = 4;
  localparam int unsigned StagePtrWidth = $clog2(StageDepth);
  localparam int unsigned PtrWidth = $clog2(Depth);

  typedef struct packed {
    logic [63:0]             cycles;
    event_type_e             kind;
    logic [PortIdxWidth-1:0] port;
    logic [15:0]             detail;
  } entry_t;

  function automatic entry_t make_entry(logic [63:0] cycles, event_type_e kind,
                                        logic [PortIdxWidth-1:0] port, logic [15:0] detail);
    entry_t entry;
    entry.cycles = cycles;
    entry.kind   = kind;
    entry.port   = port;
    entry.detail = detail;
    return entry;
  endfunction

  // STAGING BUFFER
  // Both inputs can arrive in one cycle, and the RAM takes one write a cycle.
  // The error event is staged ahead of the MSI event of the same cycle.
  entry_t [StageDepth-1:0] stage_q;
  logic [StagePtrWidth-1:0] stage_head_q;
  logic [StagePtrWidth:0] stage_count_q;
  logic [StagePtrWidth:0] stage_free;
  logic stage_pop;
  logic err_take;
  logic msi_take;
  logic [StagePtrWidth:0] arrivals;

  assign stage_free = (StagePtrWidth + 1)'(StageDepth) - stage_count_q + (StagePtrWidth + 1)'(stage_pop);
  assign err_take = err_event_i.valid && (stage_free != '0);
  assign msi_take = msi_event_i.valid && (stage_free > ((StagePtrWidth + 1)'(err_take)));
  assign arrivals = (StagePtrWidth + 1)'(err_take) + (StagePtrWidth + 1)'(msi_take);
  assign lost_o = {msi_event_i.valid && !msi_take, err_event_i.valid && !err_take};

  // RAM QUEUE
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic ram_full;

  assign ram_full  = (count_q == CountWidth'(Depth));
  assign stage_pop = (stage_count_q != '0) && !ram_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      stage_head_q <= '0;
      stage_count_q <= '0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      begin : stage_write
        logic [StagePtrWidth-1:0] tail;
        tail = stage_head_q + StagePtrWidth'(stage_count_q);
        if (err_take) begin
          stage_q[tail] <= make_entry(
              cycles_i, err_event_i.kind, err_event_i.port, err_event_i.detail
          );
          tail = tail + 1'b1;
        end
        if (msi_take) begin
          stage_q[tail] <=
              make_entry(cycles_i, msi_event_i.kind, msi_event_i.port, msi_event_i.detail);
        end
      end
      if (stage_pop) begin
        stage_head_q <= stage_head_q + 1'b1;
        write_ptr_q  <= write_ptr_q + 1'b1;
      end
      stage_count_q <= stage_count_q + arrivals - ((StagePtrWidth + 1)'(stage_pop));
      if (read_i) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + CountWidth'(stage_pop) - CountWidth'(read_i);
    end
  end

  cal_ram_1r1w #(
      .Width(EntryWidth),
      .Depth(Depth)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (stage_pop),
      .waddr_i(write_ptr_q),
      .wdata_i(stage_q[stage_head_q]),
      .re_i   (read_i),
      .raddr_i(read_ptr_q),
      .rdata_o(rdata_o)
  );

  assign count_o   = count_q;
  assign pending_o = (stage_count_q != '0);

  // ASSERTIONS
  `CAL_ASSERT(log_no_underflow, read_i |-> (count_q != '0))
  `CAL_ASSERT(log_stage_bound, stage_count_q <= (StagePtrWidth + 1)'(StageDepth))
  `CAL_ASSERT(log_count_bound, count_q <= CountWidth'(Depth))
  `CAL_COVER(log_cover_both, err_event_i.valid && msi_event_i.valid)
  `CAL_COVER(log_cover_full, ram_full)

endmodule
