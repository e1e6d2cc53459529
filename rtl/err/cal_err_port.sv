// Error status, mask, counters and first-error log of one port.
`include "cal_assert.svh"

module cal_err_port
  import cal_pkg::*;
#(
    parameter  int unsigned NumSources = 4,
    parameter  int unsigned PortIndex  = 0,
    localparam int unsigned CountWidth = 16,
    localparam int unsigned IncWidth   = $clog2(NumSources + 3)
) (
    input logic clk_i,
    input logic rst_ni,

    // REPORTS, REGISTERED, LOWEST INDEX LOGGED FIRST
    input err_report_t [NumSources-1:0] report_i,
    input logic link_down_i,
    input logic egress_stall_i,

    // SOFTWARE ACCESS
    input logic [NumErrTypes-1:0] status_clear_i,
    input logic mask_write_i,
    input logic [NumErrTypes-1:0] mask_wdata_i,
    input logic [NumErrTypes-1:0] count_clear_i,

    // STATE
    output logic [NumErrTypes-1:0] status_o,
    output logic [NumErrTypes-1:0] mask_o,
    output logic [NumErrTypes-1:0][CountWidth-1:0] count_o,
    output logic [NumErrTypes-1:0] new_error_o,
    output logic log_valid_o,
    output logic log_has_hdr_o,
    output err_type_e log_type_o,
    output tlp_hdr_t log_hdr_o
);

  localparam logic [CountWidth-1:0] CountMax = '1;

  // DECODE
  logic [NumSources-1:0] match;
  logic [NumSources-1:0][NumErrTypes-1:0] onehot;
  logic [NumErrTypes-1:0] internal_onehot;
  logic [NumErrTypes-1:0] seen;

  for (genvar src = 0; src < NumSources; src++) begin : gen_decode
    assign match[src] = report_i[src].valid && (report_i[src].port == PortIdxWidth'(PortIndex)) &&
                        (report_i[src].err != ErrNone) &&
                        (32'(report_i[src].err) < NumErrTypes);
    for (genvar kind = 0; kind < NumErrTypes; kind++) begin : gen_kind
      assign onehot[src][kind] = match[src] && (report_i[src].err == err_type_e'(kind));
    end
  end

  always_comb begin
    internal_onehot = '0;
    internal_onehot[ErrLinkDown] = link_down_i;
    internal_onehot[ErrEgressStall] = egress_stall_i;
  end

  always_comb begin
    seen = internal_onehot;
    for (int unsigned src = 0; src < NumSources; src++) begin
      seen = seen | onehot[src];
    end
  end

  assign new_error_o = seen;

  // STATUS AND MASK
  logic [NumErrTypes-1:0] status_d;
  logic [NumErrTypes-1:0] status_q;
  logic [NumErrTypes-1:0] mask_d;
  logic [NumErrTypes-1:0] mask_q;

  assign status_d = (status_q & ~status_clear_i) | seen;
  assign mask_d   = mask_write_i ? mask_wdata_i : mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      mask_q   <= '0;
    end else begin
      status_q <= status_d;
      mask_q   <= mask_d;
    end
  end

  assign status_o = status_q;
  assign mask_o   = mask_q;

  // COUNTERS
  logic [NumErrTypes-1:0][CountWidth-1:0] count_q;

  for (genvar kind = 0; kind < NumErrTypes; kind++) begin : gen_count
    logic [IncWidth-1:0] increment;
    logic [CountWidth:0] sum;

    always_comb begin
      increment = IncWidth'(internal_onehot[kind]);
      for (int unsigned src = 0; src < NumSources; src++) begin
        increment = increment + IncWidth'(onehot[src][kind]);
      end
    end

    assign sum = {1'b0, count_q[kind]} + (CountWidth + 1)'(increment);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[kind] <= '0;
      end else if (count_clear_i[kind]) begin
        count_q[kind] <= '0;
      end else if (sum[CountWidth]) begin
        count_q[kind] <= CountMax;
      end else begin
        count_q[kind] <= sum[CountWidth-1:0];
      end
    end
  end

  assign count_o = count_q;

  // FIRST-ERROR LOG
  // Captured when an unmasked error arrives while the log is empty, and emptied
  // once no unmasked status bit of the port is left.
  logic capture;
  logic pick_valid;
  err_type_e pick_type;
  logic pick_has_hdr;
  tlp_hdr_t pick_hdr;
  logic log_valid_q;
  logic log_has_hdr_q;
  err_type_e log_type_q;
  tlp_hdr_t log_hdr_q;

  always_comb begin
    pick_valid = 1'b0;
    pick_type = ErrNone;
    pick_has_hdr = 1'b0;
    pick_hdr = '0;
    for (int unsigned src = 0; src < NumSources; src++) begin
      if (!pick_valid && ((onehot[src] & ~mask_q) != '0)) begin
        pick_valid = 1'b1;
        pick_type = report_i[src].err;
        pick_has_hdr = report_i[src].has_hdr;
        pick_hdr = report_i[src].has_hdr ? report_i[src].hdr : '0;
      end
    end
    if (!pick_valid && link_down_i && !mask_q[ErrLinkDown]) begin
      pick_valid = 1'b1;
      pick_type  = ErrLinkDown;
    end
    if (!pick_valid && egress_stall_i && !mask_q[ErrEgressStall]) begin
      pick_valid = 1'b1;
      pick_type  = ErrEgressStall;
    end
  end

  assign capture = !log_valid_q && pick_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q <= 1'b0;
      log_has_hdr_q <= 1'b0;
      log_type_q <= ErrNone;
      log_hdr_q <= '0;
    end else if (capture) begin
      log_valid_q <= 1'b1;
      log_has_hdr_q <= pick_has_hdr;
      log_type_q <= pick_type;
      log_hdr_q <= pick_hdr;
    end else if (log_valid_q && ((status_d & ~mask_d) == '0)) begin
      log_valid_q <= 1'b0;
      log_has_hdr_q <= 1'b0;
      log_type_q <= ErrNone;
      log_hdr_q <= '0;
    end
  end

  assign log_valid_o = log_valid_q;
  assign log_has_hdr_o = log_has_hdr_q;
  assign log_type_o = log_type_q;
  assign log_hdr_o = log_hdr_q;

  // ASSERTIONS
  for (genvar src = 0; src < NumSources; src++) begin : gen_check
    `CAL_ASSERT(err_port_type_in_range,
                report_i[src].valid |-> (32'(report_i[src].err) < NumErrTypes))
  end
  `CAL_ASSERT(err_port_log_implies_status, log_valid_q |-> (status_q != '0))
  `CAL_ASSERT(err_port_status_zero_none, !status_q[ErrNone])

endmodule
