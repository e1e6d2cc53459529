// Containment state machine of one port.
`include "cal_assert.svh"

module cal_err_contain
  import cal_pkg::*;
#(
    parameter int unsigned DrainBound = 4096  // cycles from leaving normal to drained, asserted
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  contain_en_t contain_en_i,
    input  logic        link_up_i,
    input  err_report_t rx_err_i,
    input  logic        tx_stall_i,      // a class timer of the transmit unit expired
    input  logic        release_i,
    input  logic        busy_i,          // a request to or from the port is open
    output port_ctl_t   ctl_o,
    output logic        link_disable_o,
    output logic        link_down_o,     // surprise link down seen
    output logic        egress_stall_o,  // stall limit reached
    output logic        contain_o,       // entered contained
    output logic        release_o,       // released by software
    output err_type_e   cause_o
);

  localparam int unsigned ElapsedWidth = $clog2(DrainBound + 1);
  // Busy flags are registered once here and up to twice in the units
  localparam int unsigned SettleCycles = 3;

  // TRIGGERS
  logic tlp_trigger;
  logic link_fall;
  logic stall_hit;
  err_type_e tlp_cause;

  always_comb begin
    tlp_trigger = 1'b0;
    if (rx_err_i.valid) begin
      unique case (rx_err_i.err)
        ErrMalformed: tlp_trigger = contain_en_i.malformed;
        ErrOverflow: tlp_trigger = contain_en_i.overflow;
        ErrPoisoned: tlp_trigger = contain_en_i.poisoned;
        ErrSrcValid: tlp_trigger = contain_en_i.src_valid;
        ErrMsgNonFatal: tlp_trigger = contain_en_i.err_nonfatal;
        ErrMsgFatal: tlp_trigger = contain_en_i.err_fatal;
        default: tlp_trigger = 1'b0;
      endcase
    end
  end

  assign tlp_cause = rx_err_i.err;

  logic unused_report;
  assign unused_report = ^{rx_err_i.port, rx_err_i.has_hdr, rx_err_i.hdr};

  // STATE
  port_state_e state_q;
  logic flush_q;
  logic disable_q;
  logic link_up_q;
  logic [ElapsedWidth-1:0] elapsed_q;  // cycles since the flush, saturating
  logic link_down_q;
  logic stall_event_q;
  logic contain_q;
  logic release_q;
  err_type_e cause_q;

  assign link_fall = link_up_q && !link_up_i;
  assign stall_hit = (state_q == PortNormal) && tx_stall_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PortNormal;
      flush_q <= 1'b0;
      disable_q <= 1'b0;
      link_up_q <= 1'b0;
      elapsed_q <= '0;
      link_down_q <= 1'b0;
      stall_event_q <= 1'b0;
      contain_q <= 1'b0;
      release_q <= 1'b0;
      cause_q <= ErrNone;
    end else begin
      link_up_q <= link_up_i;
      flush_q <= 1'b0;
      contain_q <= 1'b0;
      release_q <= 1'b0;
      link_down_q <= (state_q == PortNormal) && link_fall;
      stall_event_q <= stall_hit;

      if (state_q == PortNormal) begin
        elapsed_q <= '0;
      end else if (elapsed_q != '1) begin
        elapsed_q <= elapsed_q + 1'b1;
      end

      unique case (state_q)
        PortNormal: begin
          if (tlp_trigger || (stall_hit && contain_en_i.egress_stall) ||
              (link_fall && contain_en_i.link_down)) begin
            state_q   <= PortContained;
            flush_q   <= 1'b1;
            disable_q <= 1'b1;
            contain_q <= 1'b1;
            cause_q   <= tlp_trigger ? tlp_cause : (link_fall ? ErrLinkDown : ErrEgressStall);
          end else if (link_fall) begin
            state_q <= PortDown;
            flush_q <= 1'b1;
          end
        end
        PortContained, PortDown: begin
          if ((elapsed_q >= ElapsedWidth'(SettleCycles)) && !busy_i) begin
            state_q <= PortDrained;
          end
        end
        PortDrained: begin
          // A release with the link up returns to normal at once, so the
          // first request to the port is taken in the next cycle.
          if (disable_q) begin
            if (release_i) begin
              disable_q <= 1'b0;
              release_q <= 1'b1;
              if (link_up_i) begin
                state_q <= PortNormal;
              end
            end
          end else if (link_up_i) begin
            state_q <= PortNormal;
          end
        end
        default: state_q <= PortNormal;
      endcase
    end
  end

  assign ctl_o.state = state_q;
  assign ctl_o.flush = flush_q;
  assign link_disable_o = disable_q;
  assign link_down_o = link_down_q;
  assign egress_stall_o = stall_event_q;
  assign contain_o = contain_q;
  assign release_o = release_q;
  assign cause_o = cause_q;

  // ASSERTIONS
  `CAL_ASSERT(contain_flush_on_leave, ($past(state_q)
                                      == PortNormal) && (state_q != PortNormal) |-> flush_q)
  `CAL_ASSERT(contain_flush_one_cycle, flush_q |=> !flush_q)
  `CAL_ASSERT(contain_disable_only_when_out, disable_q |-> (state_q != PortNormal))
  `CAL_ASSERT(contain_down_no_disable, (state_q == PortDown) |-> !disable_q)
  `CAL_ASSERT_KNOWN(contain_link_up_known, link_up_i)
  `CAL_ASSERT(
      contain_drained_bound,
      (state_q == PortContained) || (state_q == PortDown) |-> (elapsed_q < ElapsedWidth'(DrainBound)))
  `CAL_ASSERT(contain_no_early_drain, (state_q == PortDrained) && ($past(state_q)
                                      != PortDrained) |-> !$past(busy_i))
  `CAL_COVER(contain_cover_release, release_q)
  `CAL_COVER(contain_cover_down, state_q == PortDown)

  // A TLP trigger closes the port in the next cycle, and only drained returns to normal
  `CAL_ASSERT(contain_trigger_closes,
              (state_q == PortNormal) && tlp_trigger |=> (state_q == PortContained) && flush_q)
  `CAL_ASSERT(contain_normal_from_drained,
              (state_q != PortNormal) && (state_q != PortDrained) |=> (state_q != PortNormal))

endmodule
