// Event picker: one pending error, containment or release event per cycle to the time base.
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
    output event_t event_o
);

  localparam int unsigned PortWidth = (NumPorts > 1) ? $clog2(NumPorts) : 1;
  localparam int unsigned ErrTypeWidth = $bits(err_type_e);

  // PENDING EVENTS
  // Repeats of a pending (port, type) pair merge into the one waiting event.
  logic [NumPorts-1:0][NumErrTypes-1:0] error_pending_q;
  logic [NumPorts-1:0] contain_pending_q;
  logic [NumPorts-1:0] release_pending_q;
  err_type_e [NumPorts-1:0] cause_q;
  logic [NumPorts-1:0] port_pending;

  for (genvar port = 0; port < NumPorts; port++) begin : gen_pending
    assign port_pending[port] = contain_pending_q[port] || release_pending_q[port] ||
                                (error_pending_q[port] != '0);
  end

  // PORT ROUND ROBIN
  // The port count is a power of two, so the candidate index wraps by itself.
  `CAL_STATIC_ASSERT((NumPorts & (NumPorts - 1)) == 0, "port count must be a power of two")

  logic [PortWidth-1:0] last_q;
  logic [PortWidth-1:0] pick_port;
  logic pick_valid;

  always_comb begin
    pick_port  = last_q;
    pick_valid = 1'b0;
    for (int unsigned offset = 1; offset <= NumPorts; offset++) begin
      logic [PortWidth-1:0] candidate;
      candidate = last_q + PortWidth'(offset);
      if (!pick_valid && port_pending[candidate]) begin
        pick_port  = candidate;
        pick_valid = 1'b1;
      end
    end
  end

  // KIND WITHIN THE PORT
  // Containment first, then release, then the lowest error type.
  event_t pick_event;
  logic pick_contain;
  logic pick_release;
  logic [NumErrTypes-1:0] pick_error;

  always_comb begin
    pick_event   = '0;
    pick_contain = 1'b0;
    pick_release = 1'b0;
    pick_error   = '0;
    if (pick_valid) begin
      pick_event.valid = 1'b1;
      pick_event.port  = PortIdxWidth'(pick_port);
      if (contain_pending_q[pick_port]) begin
        pick_contain = 1'b1;
        pick_event.kind = EventContain;
        pick_event.detail = 16'(cause_q[pick_port]);
      end else if (release_pending_q[pick_port]) begin
        pick_release = 1'b1;
        pick_event.kind = EventRelease;
      end else begin
        pick_event.kind = EventError;
        for (int unsigned kind = 0; kind < NumErrTypes; kind++) begin
          if ((pick_error == '0) && error_pending_q[pick_port][kind]) begin
            pick_error[kind]  = 1'b1;
            pick_event.detail = 16'(ErrTypeWidth'(kind));
          end
        end
      end
    end
  end

  // UPDATE
  event_t event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_pending_q <= '0;
      contain_pending_q <= '0;
      release_pending_q <= '0;
      cause_q <= '{default: ErrNone};
      last_q <= '0;
      event_q <= '0;
    end else begin
      event_q <= pick_event;
      if (pick_valid) begin
        last_q <= pick_port;
      end
      for (int unsigned port = 0; port < NumPorts; port++) begin
        logic selected;
        selected = pick_valid && (PortWidth'(port) == pick_port);
        error_pending_q[port] <= (error_pending_q[port] & ~(selected ? pick_error : '0)) |
                                 new_error_i[port];
        contain_pending_q[port] <= (contain_pending_q[port] && !(selected && pick_contain)) ||
                                   contain_i[port];
        release_pending_q[port] <= (release_pending_q[port] && !(selected && pick_release)) ||
                                   release_i[port];
        if (contain_i[port]) begin
          cause_q[port] <= cause_i[port];
        end
      end
    end
  end

  assign event_o = event_q;

  // ASSERTIONS
  `CAL_ASSERT(event_one_error_bit, $onehot0(pick_error))
  `CAL_ASSERT_KNOWN(event_valid_known, event_o.valid)

endmodule
