// Channel to port crossbar of the host read unit, with each port's staging buffer.
`include "cal_assert.svh"

module cal_drd_xbar
  import cal_pkg::*;
  import cal_drd_pkg::*;
#(
    parameter int unsigned NumPorts = 8,
    parameter int unsigned NumChannels = 6
) (
    input  logic                                             clk_i,
    // Assertions sample rst_ni in disable iff; every flop resets asynchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic      [   NumPorts-1:0]                      discard_i,
    input  logic      [NumChannels-1:0]                      want_valid_i,
    input  logic      [NumChannels-1:0][   PortIdxWidth-1:0] want_port_i,
    input  logic      [NumChannels-1:0][ BeatCountWidth-1:0] want_beats_i,
    output logic      [NumChannels-1:0][       NumPorts-1:0] bindable_o,
    output logic      [   NumPorts-1:0][StageCountWidth-1:0] stage_free_o,
    output logic      [   NumPorts-1:0]                      stage_hdr_room_o,
    output logic      [NumChannels-1:0]                      grant_o,
    input  logic      [NumChannels-1:0]                      out_valid_i,
    input  out_beat_t [NumChannels-1:0]                      out_i,
    output logic      [NumChannels-1:0]                      out_pop_o,
    output slot_ref_t [   NumPorts-1:0]                      done_o,
    output logic      [   NumPorts-1:0]                      push_valid_o,
    input  logic      [   NumPorts-1:0]                      push_ready_i,
    output egr_beat_t [   NumPorts-1:0]                      push_o
);

  localparam int unsigned PortSelWidth = (NumPorts > 1) ? $clog2(NumPorts) : 1;
  localparam int unsigned ChanSelWidth = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned OwnerCountWidth = 4;

  // A port is bound to one channel from the start of a read-out until its last
  // beat is in the port's staging buffer, so the beats of one completion stay
  // together. Space for the whole read was reserved at the grant, so every
  // channel's output queue moves in every cycle.
  logic [NumPorts-1:0][ChanSelWidth-1:0] owner_q;
  logic [NumPorts-1:0][OwnerCountWidth-1:0] owner_count_q;
  logic [NumPorts-1:0][ChanSelWidth-1:0] grant_ptr_q;
  logic [NumPorts-1:0] port_granted;
  logic [NumPorts-1:0][ChanSelWidth-1:0] port_grant_chan;
  logic [NumPorts-1:0] port_done;

  for (genvar c = 0; c < NumChannels; c++) begin : gen_bindable
    for (genvar p = 0; p < NumPorts; p++) begin : gen_port
      assign bindable_o[c][p] = (owner_count_q[p] == '0) || (32'(owner_q[p]) == c);
    end
  end

  always_comb begin
    port_granted = '0;
    port_grant_chan = '0;
    grant_o = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned offset = 0; offset < NumChannels; offset++) begin
        int unsigned c;
        c = int'(grant_ptr_q[p]) + offset;
        if (c >= NumChannels) begin
          c = c - NumChannels;
        end
        if (!port_granted[p] && want_valid_i[c] && (want_port_i[c] == PortIdxWidth'(p))) begin
          port_granted[p] = 1'b1;
          port_grant_chan[p] = ChanSelWidth'(c);
          grant_o[c] = 1'b1;
        end
      end
    end
  end

  assign out_pop_o = out_valid_i;

  always_comb begin
    port_done = '0;
    for (int unsigned c = 0; c < NumChannels; c++) begin
      if (out_valid_i[c] && out_i[c].beat.eop) begin
        port_done[PortSelWidth'(out_i[c].beat.dest_port)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= '0;
      owner_count_q <= '0;
      grant_ptr_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (port_granted[p]) begin
          owner_q[p] <= port_grant_chan[p];
          grant_ptr_q[p] <= (32'(port_grant_chan[p]) == NumChannels - 1) ? '0 :
              port_grant_chan[p] + 1'b1;
        end
        owner_count_q[p] <= owner_count_q[p] + OwnerCountWidth'(port_granted[p]) -
            OwnerCountWidth'(port_done[p]);
      end
    end
  end

  // STAGING BUFFERS
  for (genvar p = 0; p < NumPorts; p++) begin : gen_stage
    logic [ChanSelWidth-1:0] owner;
    logic write;

    assign owner = owner_q[p];
    assign write = (owner_count_q[p] != '0) && out_valid_i[owner] &&
        (out_i[owner].beat.dest_port == PortIdxWidth'(p));

    cal_drd_stage #(
        .Port(p)
    ) u_stage (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .discard_i      (discard_i[p]),
        .reserve_i      (port_granted[p]),
        .reserve_beats_i(want_beats_i[port_grant_chan[p]]),
        .free_o         (stage_free_o[p]),
        .hdr_room_o     (stage_hdr_room_o[p]),
        .write_i        (write),
        .write_beat_i   (out_i[owner]),
        .push_valid_o   (push_valid_o[p]),
        .push_ready_i   (push_ready_i[p]),
        .push_o         (push_o[p]),
        .done_o         (done_o[p])
    );
  end

  // ASSERTIONS
  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_checks
    `CAL_ASSERT(owner_count_bound, owner_count_q[p] != '1)
  end

  for (genvar c = 0; c < NumChannels; c++) begin : gen_pop_checks
    `CAL_ASSERT(pop_from_owner,
                out_valid_i[c] |->
                (32'(owner_q[PortSelWidth'(out_i[c].beat.dest_port)]) == c) &&
                (owner_count_q[PortSelWidth'(out_i[c].beat.dest_port)] != '0))
  end

endmodule
