// Event log: one stamped waiting slot per source in front of a 64-entry RAM queue.
`include "cal_assert.svh"

module cal_time_log
  import cal_pkg::*;
#(
    parameter build_e Build = BuildLarge,
    parameter int unsigned Depth = 64,
    localparam int unsigned NumPorts = build_ports(Build),
    localparam int unsigned EntryWidth = 64 + $bits(event_type_e) + PortIdxWidth + 16,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned LostWidth = $clog2(NumPorts * NumErrTypes + NumPorts + 2)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [63:0] cycles_i,
    input port_event_t [NumPorts-1:0] port_event_i,
    input event_t msi_event_i,

    // HEAD READ
    input  logic                  read_i,     // take one entry, data next cycle
    output logic [EntryWidth-1:0] rdata_o,
    output logic [CountWidth-1:0] count_o,    // entries in the RAM
    output logic                  pending_o,  // events waiting in their slots
    output logic [ LostWidth-1:0] lost_o      // events lost two cycles earlier
);

  // Sources: error slots of ports 0 to N-1, state slots of ports 0 to N-1, MSI
  localparam int unsigned NumSources = 2 * NumPorts + 1;
  localparam int unsigned StateBase = NumPorts;
  localparam int unsigned MsiSource = 2 * NumPorts;
  localparam int unsigned SourceWidth = $clog2(NumSources);
  localparam int unsigned PtrWidth = $clog2(Depth);

  typedef struct packed {
    logic [63:0]             cycles;
    event_type_e             kind;
    logic [PortIdxWidth-1:0] port;
    logic [15:0]             detail;
  } entry_t;

  // SLOT STATE
  logic [NumSources-1:0][63:0] slot_cycles_q;
  logic [NumPorts-1:0][NumErrTypes-1:0] error_types_q;  // types still to log
  logic [NumPorts-1:0] state_valid_q;
  event_type_e [NumPorts-1:0] state_kind_q;
  err_type_e [NumPorts-1:0] state_cause_q;
  event_t msi_q;

  logic [NumSources-1:0] slot_pending;
  logic [NumSources-1:0] slot_last;  // the next entry empties the slot

  // LOWEST ERROR TYPE OF EACH SLOT
  logic [NumPorts-1:0][NumErrTypes-1:0] first_type;
  logic [NumPorts-1:0][15:0] first_detail;

  for (genvar port = 0; port < NumPorts; port++) begin : gen_first
    assign first_type[port] = error_types_q[port] & (~error_types_q[port] + 1'b1);

    always_comb begin
      first_detail[port] = '0;
      for (int unsigned kind = 0; kind < NumErrTypes; kind++) begin
        if (first_type[port][kind]) begin
          first_detail[port] = 16'(kind);
        end
      end
    end

    assign slot_pending[port] = (error_types_q[port] != '0);
    assign slot_last[port] = ((error_types_q[port] & ~first_type[port]) == '0);
    assign slot_pending[StateBase+port] = state_valid_q[port];
    assign slot_last[StateBase+port] = 1'b1;
  end

  assign slot_pending[MsiSource] = msi_q.valid;
  assign slot_last[MsiSource] = 1'b1;

  // NEXT ENTRY OF EACH SLOT
  entry_t [NumSources-1:0] slot_entry;

  for (genvar port = 0; port < NumPorts; port++) begin : gen_entry
    always_comb begin
      slot_entry[port].cycles = slot_cycles_q[port];
      slot_entry[port].kind = EventError;
      slot_entry[port].port = PortIdxWidth'(port);
      slot_entry[port].detail = first_detail[port];

      slot_entry[StateBase+port].cycles = slot_cycles_q[StateBase+port];
      slot_entry[StateBase+port].kind = state_kind_q[port];
      slot_entry[StateBase+port].port = PortIdxWidth'(port);
      slot_entry[StateBase+port].detail =
          (state_kind_q[port] == EventContain) ? 16'(state_cause_q[port]) : '0;
    end
  end

  always_comb begin
    slot_entry[MsiSource].cycles = slot_cycles_q[MsiSource];
    slot_entry[MsiSource].kind   = msi_q.kind;
    slot_entry[MsiSource].port   = msi_q.port;
    slot_entry[MsiSource].detail = msi_q.detail;
  end

  // ARBITER
  // Plain round robin, one entry a cycle while the RAM has room.
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_d;
  logic ram_full_q;  // registered, to keep the count compare off the grant path
  logic [SourceWidth-1:0] grant_idx;
  logic grant_valid;
  logic [NumSources-1:0] grant;
  logic ram_write;
  logic [NumSources-1:0] taken;
  logic [NumSources-1:0] slot_free;

  assign ram_write = grant_valid && !ram_full_q;

  cal_time_log_arb #(
      .NumReq   (NumSources),
      .GroupSize(9)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (slot_pending),
      .advance_i    (ram_write),
      .grant_o      (grant),
      .grant_idx_o  (grant_idx),
      .grant_valid_o(grant_valid)
  );

  // A slot whose last entry is written this cycle takes a new event at once.
  assign taken = ram_write ? grant : '0;
  assign slot_free = ~slot_pending | (taken & slot_last);

  // ARRIVALS
  logic [NumSources-1:0] arrive;
  logic [NumSources-1:0] load;

  for (genvar port = 0; port < NumPorts; port++) begin : gen_arrive
    assign arrive[port] = (port_event_i[port].errors != '0);
    assign arrive[StateBase+port] = port_event_i[port].contain || port_event_i[port].released;
  end

  assign arrive[MsiSource] = msi_event_i.valid;
  assign load = arrive & slot_free;

  // SLOT UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_cycles_q <= '0;
      error_types_q <= '0;
      state_valid_q <= '0;
      state_kind_q <= '{default: EventContain};
      state_cause_q <= '{default: ErrNone};
      msi_q <= '0;
    end else begin
      for (int unsigned source = 0; source < NumSources; source++) begin
        if (load[source]) begin
          slot_cycles_q[source] <= cycles_i;
        end
      end

      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (load[port]) begin
          error_types_q[port] <= port_event_i[port].errors;
        end else if (taken[port]) begin
          error_types_q[port] <= error_types_q[port] & ~first_type[port];
        end

        if (load[StateBase+port]) begin
          state_valid_q[port] <= 1'b1;
          state_kind_q[port]  <= port_event_i[port].contain ? EventContain : EventRelease;
          state_cause_q[port] <= port_event_i[port].cause;
        end else if (taken[StateBase+port]) begin
          state_valid_q[port] <= 1'b0;
        end
      end

      if (load[MsiSource]) begin
        msi_q <= msi_event_i;
      end else if (taken[MsiSource]) begin
        msi_q.valid <= 1'b0;
      end
    end
  end

  // LOST EVENTS
  // Losses are registered as masks and summed in the next cycle, which keeps
  // the population count off the arbiter path.
  logic [NumPorts-1:0][NumErrTypes-1:0] lost_types_q;
  logic [NumPorts:0] lost_single_q;  // state slots, then MSI
  logic [LostWidth-1:0] lost_sum;
  logic [LostWidth-1:0] lost_q;

  always_comb begin
    lost_sum = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned kind = 0; kind < NumErrTypes; kind++) begin
        lost_sum = lost_sum + LostWidth'(lost_types_q[port][kind]);
      end
    end
    for (int unsigned source = 0; source <= NumPorts; source++) begin
      lost_sum = lost_sum + LostWidth'(lost_single_q[source]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_types_q <= '0;
      lost_single_q <= '0;
      lost_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        lost_types_q[port] <= slot_free[port] ? '0 : port_event_i[port].errors;
      end
      lost_single_q <= arrive[MsiSource:StateBase] & ~slot_free[MsiSource:StateBase];
      lost_q <= lost_sum;
    end
  end

  // RAM QUEUE
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      ram_full_q  <= 1'b0;
    end else begin
      if (ram_write) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (read_i) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_d;
      ram_full_q <= (count_d == CountWidth'(Depth));
    end
  end

  cal_ram_1r1w #(
      .Width(EntryWidth),
      .Depth(Depth)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_write),
      .waddr_i(write_ptr_q),
      .wdata_i(slot_entry[grant_idx]),
      .re_i   (read_i),
      .raddr_i(read_ptr_q),
      .rdata_o(rdata_o)
  );

  assign count_d   = count_q + CountWidth'(ram_write) - CountWidth'(read_i);
  assign count_o   = count_q;
  assign pending_o = (slot_pending != '0);
  assign lost_o    = lost_q;

  // ASSERTIONS
  `CAL_ASSERT(log_no_underflow, read_i |-> (count_q != '0))
  `CAL_ASSERT(log_count_bound, count_q <= CountWidth'(Depth))
  `CAL_ASSERT(log_load_only_free, (load & ~slot_free) == '0)
  `CAL_ASSERT(log_write_pending, ram_write |-> slot_pending[grant_idx])
  for (genvar port = 0; port < NumPorts; port++) begin : gen_assert
    `CAL_ASSERT(log_first_type_onehot, $onehot0(first_type[port]))
    `CAL_ASSERT(log_state_apart, !(port_event_i[port].contain && port_event_i[port].released))
  end
  `CAL_ASSERT_KNOWN(log_msi_known, msi_event_i.valid)
  `CAL_COVER(log_cover_all_pending, slot_pending == '1)
  `CAL_COVER(log_cover_lost, lost_q != '0)
  `CAL_ASSERT(log_full_flag, ram_full_q == (count_q == CountWidth'(Depth)))
  `CAL_COVER(log_cover_full, ram_full_q)

endmodule
