// Completion head of one ingress port: fence, peer slot check and push or CPU stream.
`include "cal_assert.svh"

module cal_order_issue_cpl
  import cal_pkg::*;
#(
    parameter int unsigned PortIndex = 0,
    parameter int unsigned NumPorts  = MaxPorts
) (
    input logic clk_i,
    input logic rst_ni,
    input logic drop_i,  // the port left normal
    input logic head_valid_i,
    input rx_entry_t head_i,
    input logic snap_met_i,
    output logic snap_take_o,
    output logic err_req_o,
    output err_type_e err_type_o,
    input logic err_grant_i,
    output logic engine_req_o,
    input logic engine_grant_i,
    input logic engine_read_done_i,
    input logic engine_owned_i,  // the push engine serves this head
    input logic engine_withdraw_i,  // the engine handed the completion back
    output logic peer_chk_valid_o,
    input logic peer_chk_ready_i,
    output peer_cpl_chk_t peer_chk_o,
    input logic peer_rsp_valid_i,
    // Slot closure is cal_drd's own; only accept is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input peer_cpl_rsp_t peer_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic pop_o,
    output logic busy_o,
    input logic passable_i,  // a completion for another place waits
    output logic [MaxPorts-1:0] hold_ports_o,  // the queue skips completions for these ports
    output logic [MaxPorts-1:0] pass_ports_o,  // completions for these ports are not passable
    output logic others_parked_o,  // a completion for another requester port is parked
    output logic park_o  // a checked completion is parked
);

  localparam int unsigned RoBit = 13;
  localparam int unsigned RetryCycles = 32;
  localparam int unsigned RetryWidth = $clog2(RetryCycles + 1);

  typedef enum logic [2:0] {
    CplIdle   = 3'd0,
    CplCheck  = 3'd1,
    CplWait   = 3'd2,
    CplReject = 3'd3,
    CplPush   = 3'd4,
    CplStream = 3'd5
  } cpl_state_e;

  // The helper reads one field of the route, and the stamp is not passed on
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic err_type_e route_err(route_t route);
    return (route.err == ErrNone) ? ErrUnsupported : route.err;
  endfunction

  rx_entry_t cpl_head;
  /* verilator lint_on UNUSEDSIGNAL */

  cpl_state_e cpl_state_q;
  logic cpl_stamp_ok;
  logic cpl_ro;
  logic cpl_fence_ok;
  logic cpl_routed;
  logic cpl_stale;
  logic cpl_refused;
  logic cpl_resume;
  logic [NumPorts-1:0] cpl_port;  // the head's requester port, one-hot
  logic [NumPorts-1:0] parked_q;  // by requester port, a slot reference waits in the egress side's park
  logic resumed_q;  // the parked completion of the served port is served from the head again
  logic [PortIdxWidth-1:0] served_port_q;  // requester port of the head in service
  logic [NumPorts-1:0] served;  // served_port_q, one-hot
  logic [NumPorts-1:0][RetryWidth-1:0] retry_q;  // by requester port, cycles since its hand-back
  logic [NumPorts-1:0] drop_pass_q;  // ports parked when the port began to drop its queue
  logic [NumPorts-1:0] hold;
  logic [NumPorts-1:0] pass;
  logic [NumPorts-1:0] others;  // by port, a completion for another requester port is parked

  assign cpl_head = head_i;
  assign cpl_stamp_ok = cpl_head.posted_clear;
  assign cpl_ro = cpl_head.hdr[0][RoBit];
  assign cpl_fence_ok = cpl_stamp_ok && (cpl_ro || snap_met_i);
  assign cpl_routed = (cpl_head.route.dest == RouteCpu) || (cpl_head.route.dest == RoutePeer);

  // A peer completion queued while its requester was not normal is dropped as
  // unexpected without a slot check, so it can never match a later read.
  assign cpl_stale = (cpl_head.route.dest == RoutePeer) && cpl_head.stale;
  assign cpl_refused = !cpl_routed || cpl_stale;

  // PARKED PEER COMPLETIONS
  // A peer completion that the push engine hands back keeps its peer check's
  // accept, and the queue skips the completions for its requester port, so
  // every other completion passes it. Its requester port's completions keep
  // their order, so the next head for that port is the parked one, and it goes
  // straight back to the engine even when it has turned stale since, because
  // the egress side holds its slot reference. One completion is parked per
  // requester port, so a completion for a second port without room is parked
  // too, and each port holds back only its own completions. A hand-back of a
  // completion whose port has one parked is that parked completion itself.
  // Each parked completion is offered again RetryCycles after its own
  // hand-back, or at once when nothing else waits to pass it. It stays parked
  // until its start beat is taken, so a hand-back after its resume parks it
  // again without a new reference. The completions parked for other ports
  // count as waiting, like a passable completion: the engine hands the served
  // completion back for them, and the hold of a parked port stays while
  // another port has one parked. So when only completions for stuck ports are
  // left, the parked ones are offered in turn, and one whose port has room
  // again does not wait behind another's offer.
  // The served port is registered in every idle cycle, so that the queue's
  // pick never waits for the head's route. Its completions do not count as
  // passable, so that a lone completion is not handed back. It stays while the
  // port drops its queue, and so do the ports parked when the drop began, so
  // that the queue's order checks hold.
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      cpl_port[port] = (cpl_head.route.egress_port == PortIdxWidth'(port));
      served[port] = (served_port_q == PortIdxWidth'(port));
      others[port] = (parked_q & ~(NumPorts'(1) << port)) != '0;
      hold[port] = parked_q[port] && !(resumed_q && served[port]) && (retry_q[port] != '0) &&
          (passable_i || others[port]) && !drop_i;
    end
  end

  assign cpl_resume = ((parked_q & cpl_port) != '0) && !resumed_q && head_valid_i &&
      (cpl_head.route.dest == RoutePeer) && !drop_i;
  assign park_o = engine_withdraw_i && ((parked_q & served) == '0) && !drop_i;
  assign others_parked_o = (parked_q & ~served) != '0;
  assign hold_ports_o = MaxPorts'(hold);
  assign pass = parked_q | drop_pass_q | served;
  assign pass_ports_o = MaxPorts'(pass);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q <= '0;
      resumed_q <= 1'b0;
      served_port_q <= '0;
      retry_q <= '0;
      drop_pass_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (engine_withdraw_i && served[port]) begin
          retry_q[port] <= RetryWidth'(RetryCycles);
        end else if (retry_q[port] != '0) begin
          retry_q[port] <= retry_q[port] - 1'b1;
        end
      end
      if (drop_i) begin
        parked_q  <= '0;
        resumed_q <= 1'b0;
      end else if (resumed_q && pop_o) begin
        parked_q  <= parked_q & ~served;
        resumed_q <= 1'b0;
      end else if (park_o) begin
        parked_q <= parked_q | served;
      end else if ((cpl_state_q == CplIdle) && cpl_resume) begin
        resumed_q <= 1'b1;
      end else if (resumed_q && engine_withdraw_i) begin
        resumed_q <= 1'b0;
      end
      drop_pass_q <= drop_i ? (drop_pass_q | parked_q) : '0;
      if (!drop_i && (cpl_state_q == CplIdle) && head_valid_i) begin
        served_port_q <= cpl_head.route.egress_port;
      end
    end
  end

  assign snap_take_o = head_valid_i && (cpl_state_q == CplIdle) && cpl_stamp_ok
                            && !cpl_ro && !cpl_refused && !drop_i && !cpl_resume;
  assign err_req_o = head_valid_i && !drop_i
      && (((cpl_state_q == CplIdle) && cpl_refused && !cpl_resume) || (cpl_state_q == CplReject));
  assign err_type_o = (cpl_refused && !cpl_stale) ? route_err(cpl_head.route) : ErrUnexpCpl;
  assign engine_req_o = !drop_i && (((cpl_state_q == CplIdle) && cpl_routed
      && (cpl_head.route.dest == RouteCpu) && cpl_fence_ok && head_valid_i)
      || (cpl_state_q == CplPush));
  assign peer_chk_valid_o = (cpl_state_q == CplCheck) && !drop_i;

  always_comb begin
    pop_o = 1'b0;
    case (cpl_state_q)
      CplIdle:   pop_o = head_valid_i && (drop_i || (cpl_refused && !cpl_resume && err_grant_i));
      CplCheck:  pop_o = drop_i;
      CplWait:   pop_o = peer_rsp_valid_i && peer_rsp_i.accept && drop_i;
      CplReject: pop_o = drop_i || err_grant_i;
      CplPush:   pop_o = drop_i;
      CplStream: pop_o = engine_read_done_i && engine_owned_i;
      default:   pop_o = 1'b0;
    endcase
    // A one-beat completion can finish its reads in the grant cycle
    if (engine_grant_i && engine_read_done_i) begin
      pop_o = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_state_q <= CplIdle;
    end else begin
      case (cpl_state_q)
        CplIdle: begin
          if (engine_grant_i) begin
            cpl_state_q <= pop_o ? CplIdle : CplStream;
          end else if (cpl_resume) begin
            cpl_state_q <= CplPush;
          end else if (head_valid_i && !drop_i && cpl_fence_ok && !cpl_stale
                       && (cpl_head.route.dest == RoutePeer)) begin
            cpl_state_q <= CplCheck;
          end
        end
        CplCheck: begin
          if (drop_i) begin
            cpl_state_q <= CplIdle;
          end else if (peer_chk_ready_i) begin
            cpl_state_q <= CplWait;
          end
        end
        CplWait: begin
          if (peer_rsp_valid_i) begin
            if (!peer_rsp_i.accept) begin
              cpl_state_q <= CplReject;
            end else begin
              cpl_state_q <= drop_i ? CplIdle : CplPush;
            end
          end
        end
        CplReject: begin
          if (pop_o) begin
            cpl_state_q <= CplIdle;
          end
        end
        CplPush: begin
          if (drop_i) begin
            cpl_state_q <= CplIdle;
          end else if (engine_grant_i) begin
            cpl_state_q <= pop_o ? CplIdle : CplStream;
          end
        end
        default: begin
          if (pop_o) begin
            cpl_state_q <= CplIdle;
          end else if (park_o || (resumed_q && engine_withdraw_i && !drop_i)) begin
            cpl_state_q <= CplIdle;
          end else if (engine_withdraw_i) begin
            cpl_state_q <= CplPush;
          end
        end
      endcase
    end
  end

  // Completion header fields that the slot check does not compare
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    tlp_cpl_dw1_t dw1;
    tlp_cpl_dw2_t dw2;
    dw1 = tlp_cpl_dw1_t'(cpl_head.hdr[1]);
    dw2 = tlp_cpl_dw2_t'(cpl_head.hdr[2]);
    peer_chk_o.ingress_port = PortIdxWidth'(PortIndex);
    peer_chk_o.requester_port = cpl_head.route.egress_port;
    peer_chk_o.requester_id = dw2.requester_id;
    peer_chk_o.tag = dw2.tag;
    peer_chk_o.status = dw1.status;
    peer_chk_o.byte_count = dw1.byte_count;
    peer_chk_o.length = cpl_head.hdr[0][LengthWidth-1:0];
    peer_chk_o.seq = cpl_head.cpl_seq;
  end
  /* verilator lint_on UNUSEDSIGNAL */

  assign busy_o = (cpl_state_q != CplIdle);


  // ASSERTIONS
  `CAL_ASSERT(ingress_cpl_clear_held, head_valid_i && cpl_stamp_ok && !pop_o |=> cpl_stamp_ok)
  `CAL_ASSERT(ingress_rsp_expected, peer_rsp_valid_i |-> (cpl_state_q == CplWait))
  `CAL_ASSERT(
      ingress_withdraw_streamed,
      engine_withdraw_i |-> (cpl_state_q == CplStream) && (cpl_head.route.dest == RoutePeer) && !pop_o)
  // A completion is parked at its first hand-back only. A hand-back of a
  // completion whose port has one parked is that parked completion's own.
  `CAL_ASSERT(
      ingress_park_one,
      park_o |-> !resumed_q && ((parked_q & cpl_port) == '0) && (cpl_head.route.dest == RoutePeer))
  `CAL_ASSERT(ingress_park_per_port,
              engine_withdraw_i && !drop_i && ((parked_q & served) != '0) |-> resumed_q)
  `CAL_ASSERT(ingress_resumed_busy, resumed_q |-> (cpl_state_q != CplIdle))
  `CAL_ASSERT(ingress_resumed_parked, resumed_q |-> ((parked_q & served) != '0))
  `CAL_ASSERT(ingress_park_port,
              engine_withdraw_i |-> (served_port_q == cpl_head.route.egress_port))
  `CAL_ASSERT(
      ingress_parked_skipped,
      head_valid_i && (cpl_state_q == CplCheck) && (cpl_head.route.dest == RoutePeer) |-> ((parked_q & cpl_port) == '0))
  // The completion in service is never held, and only parked ports are
  `CAL_ASSERT(
      ingress_served_not_held,
      head_valid_i && (cpl_state_q != CplIdle) && (cpl_head.route.dest == RoutePeer) |-> ((hold & cpl_port) == '0))
  `CAL_ASSERT(ingress_hold_parked, (hold & ~parked_q) == '0)
  `CAL_ASSERT(ingress_no_engine_while_parked_peer,
              engine_req_o && (cpl_state_q == CplIdle) |-> (cpl_head.route.dest == RouteCpu))
`ifndef SYNTHESIS
  // The peer head for a parked port is that port's parked completion itself
  logic [NumPorts-1:0][31:0] parked_dw2_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (park_o && served[port]) begin
        parked_dw2_q[port] <= cpl_head.hdr[2];
      end
    end
  end

  function automatic logic [31:0] parked_dw2(logic [NumPorts-1:0] port_onehot);
    logic [31:0] dw2;
    dw2 = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (port_onehot[port]) begin
        dw2 = parked_dw2_q[port];
      end
    end
    return dw2;
  endfunction

  `CAL_ASSERT(ingress_resume_parked,
              (cpl_state_q == CplIdle) && cpl_resume |-> (cpl_head.hdr[2] == parked_dw2(cpl_port)))
`endif
  `CAL_ASSERT(ingress_stale_not_checked,
              (cpl_state_q == CplIdle) && head_valid_i && cpl_stale |=> (cpl_state_q != CplCheck))

endmodule
