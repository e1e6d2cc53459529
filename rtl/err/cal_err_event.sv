// Per-port event hand-off from the error unit to the event log.
`include "cal_assert.svh"

module cal_err_event
  import cal_pkg::*;
#(
    parameter int unsigned NumPorts = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumPorts-1:0][NumErrTypes-1:0] new_error_i,
    input logic [NumPorts-1:0] contain_i,
    input err_type_e [NumPorts-1:0] cause_i,
    input logic [NumPorts-1:0] release_i,
    output port_event_t [NumPorts-1:0] event_o
);

  // ERROR REGISTER
  // The error types come from a wide OR over every report, so they are
  // registered here. They then arrive in the cycle the status bits change.
  logic [NumPorts-1:0][NumErrTypes-1:0] errors_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      errors_q <= '0;
    end else begin
      errors_q <= new_error_i;
    end
  end

  // OUTPUT
  // Containment and release come straight from the state registers, so they
  // arrive with the edges of link disable.
  for (genvar port = 0; port < NumPorts; port++) begin : gen_out
    assign event_o[port].errors   = errors_q[port];
    assign event_o[port].contain  = contain_i[port];
    assign event_o[port].released = release_i[port];
    assign event_o[port].cause    = cause_i[port];
  end

  // ASSERTIONS
  for (genvar port = 0; port < NumPorts; port++) begin : gen_assert
    `CAL_ASSERT(event_contain_release_apart, !(contain_i[port] && release_i[port]))
    `CAL_ASSERT_KNOWN(event_contain_known, {contain_i[port], release_i[port]})
  end

endmodule
