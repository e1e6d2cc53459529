// Receive unit of one root port: TLP checks, class queues and credit return.
`include "cal_assert.svh"

module cal_rx
  import cal_pkg::*;
  import cal_rx_pkg::*;
#(
    // Both builds keep the same per-port queue sizes
    // verilator lint_off UNUSEDPARAM
    parameter build_e Build = BuildLarge,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned PortIndex = 0,
    // Queue and payload RAM sizes. Only a reduced layout sets other values.
    parameter int unsigned PostedHdrs = RxPostedHdrs,
    parameter int unsigned NonPostedHdrs = RxNonPostedHdrs,
    parameter int unsigned CplHdrs = RxCplHdrs,
    parameter int unsigned PostedBeats = RxPostedBeats,
    parameter int unsigned CplBeats = RxCplBeats
) (
    input logic clk_i,
    input logic rst_ni,
    input tlp_beat_t link_rx_i,
    input logic link_up_i,
    output fc_return_t fc_return_o,
    // Only this port's fields are read
    // verilator lint_off UNUSEDSIGNAL
    input cal_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input port_ctl_t ctl_i,
    output logic route_valid_o,
    input logic route_ready_i,
    output rx_route_req_t route_req_o,
    input logic route_wb_valid_i,
    input rx_route_wb_t route_wb_i,
    output logic [2:0] head_valid_o,
    output rx_entry_t [2:0] head_o,
    input logic [2:0] pop_i,
    // Oldest popped posted entry's data has been read
    input logic p_release_i,
    input rx_data_rd_t p_rd_i,
    output logic [DataWidth-1:0] p_data_o,
    input rx_cpl_rd_t cpl_rd_i,
    output logic [DataWidth-1:0] cpl_data_o,
    output logic [1:0] cam_inuse_o,
    output err_report_t err_o,
    output logic syn_valid_o,
    input logic syn_ready_i,
    output syn_cpl_t syn_o,
    // CONTAINMENT
    input logic [MaxPorts-1:0] port_down_i,  // ports that are not normal
    input logic np_held_i,  // the issue logic serves the NP head
    output logic np_head_doom_o,  // NP head waits for its UR completion
    output logic np_head_skip_o,  // NP head was answered, pop it unserved
    output logic [MaxPorts-1:0] busy_to_o,  // a queued request to the port is open
    output logic busy_o,  // a queue slot is in use
    output rx_cpl_count_t cpl_count_o,  // completion queue commit indices
    input logic tick_i,
    output rx_cpl_fence_t cpl_fence_o,  // completions received by each recent tick are counted
    output rx_cpl_note_t cpl_note_o,  // completions committed and left, for the slot counts
    input logic [MaxPorts-1:0] cpl_hold_ports_i,  // skip completions for these requester ports
    input logic [MaxPorts-1:0] cpl_pass_ports_i,  // completions for these ports are not passable
    input logic cpl_head_keep_i,  // the issue logic serves the completion head
    output logic cpl_passable_o,  // a completion for another place than that port waits
    // PRECISION TIME MEASUREMENT
    input logic [63:0] cycles_i,
    input logic [TimeEpochWidth-1:0] epoch_i,
    input logic ptm_enable_i,
    output ptm_rx_t ptm_rx_o
);

  localparam int unsigned NumClasses = 3;
  localparam int unsigned ClassCodes = 4;  // arrays indexed by a class code, one code unused
  localparam int unsigned PostedBeatWidth = $clog2(PostedBeats);
  localparam int unsigned CplBeatWidth = $clog2(CplBeats);
  localparam int unsigned OrderDepth = PostedHdrs + NonPostedHdrs + CplHdrs;
  localparam int unsigned OrderPtrWidth = $clog2(OrderDepth);
  localparam int unsigned InflightDepth = 8;
  localparam int unsigned InflightPtrWidth = $clog2(InflightDepth);
  localparam int unsigned SynDepth = NonPostedHdrs;

  // Slot and beat pointers wrap, so every size is a power of two
  localparam bit HdrsFit = (PostedHdrs <= 2 ** RxSlotWidth) &&
      (NonPostedHdrs <= 2 ** RxSlotWidth) && (CplHdrs <= 2 ** RxSlotWidth);
  localparam bit BeatsFit = (PostedBeats <= 2 ** RxDataPtrWidth) &&
      (CplBeats <= 2 ** RxDataPtrWidth);
  localparam bit PowersOfTwo = ((PostedHdrs & (PostedHdrs - 1)) == 0) &&
      ((NonPostedHdrs & (NonPostedHdrs - 1)) == 0) && ((CplHdrs & (CplHdrs - 1)) == 0) &&
      ((PostedBeats & (PostedBeats - 1)) == 0) && ((CplBeats & (CplBeats - 1)) == 0);

  `CAL_STATIC_ASSERT(HdrsFit && BeatsFit && PowersOfTwo,
                     "receive queue sizes outside the package's slot and pointer fields")

  port_cfg_t port_cfg;
  assign port_cfg = cfg_i.port[PortIndex];

  // PORT STATE
  logic normal_up;
  logic advertised_q;
  logic init_pulse;

  assign normal_up  = (ctl_i.state == PortNormal) && link_up_i;
  assign init_pulse = normal_up && !advertised_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      advertised_q <= 1'b0;
    end else begin
      advertised_q <= normal_up;
    end
  end

  // INPUT REGISTER AND HEADER DECODE
  logic beat_valid_q;
  tlp_beat_t beat_payload_q;
  tlp_beat_t beat_q;
  rx_parse_t parse_d;
  rx_parse_t parse_q;
  logic [63:0] beat_cycles_q;  // counter in the beat's cycle at link_rx_i
  logic [TimeEpochWidth-1:0] beat_epoch_q;

  cal_rx_parse u_parse (
      .hdr_i     (link_rx_i.hdr),
      .eop_i     (link_rx_i.eop),
      .dw_valid_i(link_rx_i.dw_valid),
      .port_cfg_i(port_cfg),
      .parse_o   (parse_d)
  );

  always_comb begin
    beat_q = beat_payload_q;
    beat_q.valid = beat_valid_q;
  end

  // A beat in a cycle with the link down is dropped here
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= link_rx_i.valid && link_up_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (link_rx_i.valid) begin
      beat_payload_q <= link_rx_i;
      beat_cycles_q  <= cycles_i;
      beat_epoch_q   <= epoch_i;
    end
    if (link_rx_i.valid && link_rx_i.sop) begin
      parse_q <= parse_d;
    end
  end

  // CREDITS AVAILABLE TO THE PARTNER
  logic      [     ClassCodes-1:0][ 7:0] hdr_free;
  logic      [     ClassCodes-1:0][11:0] data_free;

  // RECEPTION CONTEXT
  logic                                  cur_live_q;  // accepted TLP in reception
  logic                                  cur_alloc_q;  // holds a queue slot
  logic                                  cur_overflow_q;
  rx_parse_t                             cur_info_q;
  tlp_hdr_t                              cur_hdr_q;
  logic      [DwordCountWidth-1:0]       cur_dwords_q;
  logic      [ BeatCountWidth-1:0]       cur_beat_q;

  logic                                  port_open;
  logic                                  start;
  logic                                  sop_accept;
  logic                                  sop_overflow;
  logic                                  sop_alloc;
  logic                                  tlp_live;
  logic                                  alloc_now;
  logic                                  overflow_now;
  // The queue and one-beat length fields are only read at sop
  // verilator lint_off UNUSEDSIGNAL
  rx_parse_t                             info;
  // verilator lint_on UNUSEDSIGNAL
  tlp_hdr_t                              tlp_hdr;
  logic      [DwordCountWidth-1:0]       dwords_total;
  logic      [ BeatCountWidth-1:0]       beat_index;
  logic                                  eop;
  logic                                  length_error;
  err_type_e                             err_kind;
  logic                                  commit;
  logic                                  cancel;

  // A beat is taken when the port was normal with its link up in the beat's
  // cycle and is still normal in the next
  assign port_open = advertised_q && (ctl_i.state == PortNormal) && !ctl_i.flush;
  assign start = beat_q.valid && beat_q.sop;
  assign sop_accept = start && port_open;

  always_comb begin
    sop_overflow = 1'b0;
    if (hdr_free[parse_q.cls] == '0) begin
      sop_overflow = 1'b1;
    end
    if ((parse_q.cls != ClassNonPosted) && (data_free[parse_q.cls] < parse_q.data_credits)) begin
      sop_overflow = 1'b1;
    end
    sop_overflow = sop_overflow && sop_accept;
  end

  assign sop_alloc = sop_accept && !sop_overflow && parse_q.queued && !parse_q.malformed &&
                     !parse_q.poisoned && !parse_q.src_invalid && !parse_q.length_error;

  assign tlp_live = start ? sop_accept : (beat_q.valid && cur_live_q);
  assign alloc_now = start ? sop_alloc : cur_alloc_q;
  assign overflow_now = start ? sop_overflow : cur_overflow_q;
  assign info = start ? parse_q : cur_info_q;
  assign tlp_hdr = start ? beat_q.hdr : cur_hdr_q;
  assign beat_index = start ? '0 : cur_beat_q;

  always_comb begin
    logic [DwordCountWidth:0] sum;
    sum = {1'b0, (start ? '0 : cur_dwords_q)} + (DwordCountWidth + 1)'(popcount8(beat_q.dw_valid));
    dwords_total = sum[DwordCountWidth] ? '1 : sum[DwordCountWidth-1:0];
  end

  assign eop = beat_q.valid && beat_q.eop && tlp_live && !ctl_i.flush;

  always_comb begin
    if (info.has_data) begin
      length_error = (dwords_total != info.length_dw);
    end else begin
      length_error = !start || (dwords_total != '0);
    end
  end

  // Precedence: overflow, malformed, poisoned, source validation
  always_comb begin
    err_kind = ErrNone;
    if (overflow_now) begin
      err_kind = ErrOverflow;
    end else if (info.malformed || length_error) begin
      err_kind = ErrMalformed;
    end else if (info.poisoned) begin
      err_kind = ErrPoisoned;
    end else if (info.src_invalid) begin
      err_kind = ErrSrcValid;
    end else if (info.unsupported) begin
      err_kind = ErrUnsupported;
    end else if (info.msg_report) begin
      err_kind = info.msg_err;
    end
  end

  assign commit = eop && alloc_now && !length_error;
  assign cancel = (eop && alloc_now && length_error) || (ctl_i.flush && cur_alloc_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_live_q <= 1'b0;
      cur_alloc_q <= 1'b0;
      cur_overflow_q <= 1'b0;
      cur_dwords_q <= '0;
      cur_beat_q <= '0;
    end else if (ctl_i.flush) begin
      cur_live_q  <= 1'b0;
      cur_alloc_q <= 1'b0;
    end else if (start) begin
      cur_live_q <= sop_accept && !beat_q.eop;
      cur_alloc_q <= sop_alloc && !beat_q.eop;
      cur_overflow_q <= sop_overflow;
      cur_dwords_q <= dwords_total;
      cur_beat_q <= BeatCountWidth'(1);
    end else if (beat_q.valid && cur_live_q) begin
      cur_dwords_q <= dwords_total;
      cur_beat_q   <= (cur_beat_q == '1) ? cur_beat_q : cur_beat_q + 1'b1;
      if (beat_q.eop) begin
        cur_live_q  <= 1'b0;
        cur_alloc_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      cur_info_q <= parse_q;
      cur_hdr_q  <= beat_q.hdr;
    end
  end

  // HEADER QUEUES
  logic [NumClasses-1:0] class_alloc;
  logic [NumClasses-1:0] class_commit;
  logic [NumClasses-1:0] class_cancel;
  logic [ClassCodes-1:0] class_cancel_taken;
  logic [NumClasses-1:0] class_take;
  logic [NumClasses-1:0] class_wb;
  logic [NumClasses-1:0] class_empty;
  logic [ClassCodes-1:0][RxSlotWidth-1:0] write_slot;
  logic [ClassCodes-1:0][RxSlotWidth-1:0] take_slot;
  logic [NumClasses-1:0][1:0] class_inuse;
  logic [NumClasses-1:0][RxDataPtrWidth-1:0] data_write_ptr;
  logic [StampWidth-1:0] posted_count_q;
  logic [StampWidth-1:0] posted_pops_q;
  logic [StampWidth-1:0] posted_pops_next_q;
  logic commit_clear;
  // Only the posted and completion queues hold popped slots until their release
  // verilator lint_off UNUSEDSIGNAL
  logic [NumClasses-1:0][11:0] release_credits;
  logic [NumClasses-1:0] class_released;
  // verilator lint_on UNUSEDSIGNAL
  logic wb_apply;
  // Only the non-posted queue tracks peer targets
  // verilator lint_off UNUSEDSIGNAL
  logic [NumClasses-1:0] class_doom_valid;
  tlp_hdr_t [NumClasses-1:0] class_doom_hdr;
  logic [NumClasses-1:0] class_head_doom;
  logic [NumClasses-1:0] class_head_skip;
  logic [NumClasses-1:0][MaxPorts-1:0] class_busy_to;
  // verilator lint_on UNUSEDSIGNAL
  logic [NumClasses-1:0] class_live;
  logic doom_valid;
  tlp_hdr_t doom_hdr;
  logic doom_ack;
  logic cpl_release;
  logic cpl_hdr_release;
  logic cpl_release_data;
  // Completion beat pointers are narrower than the shared pointer field
  // verilator lint_off UNUSEDSIGNAL
  logic [RxDataPtrWidth-1:0] cpl_release_first;
  logic [RxDataPtrWidth-1:0] cpl_release_last;
  // verilator lint_on UNUSEDSIGNAL
  logic [RxDataPtrWidth-1:0] cpl_last_ptr;
  rx_cpl_count_t cpl_count_q;

  // A queued NP or Cpl entry is clear of posted entries once the posted pops
  // reach its stamp. A commit can meet a pop in the same cycle.
  assign commit_clear = (posted_count_q == posted_pops_q) ||
                        (pop_i[ClassPosted] && (posted_count_q == posted_pops_next_q));

  for (genvar cls = 0; cls < NumClasses; cls++) begin : gen_class
    localparam int unsigned Depth = (cls == ClassPosted) ? PostedHdrs :
                                    (cls == ClassNonPosted) ? NonPostedHdrs : CplHdrs;
    localparam int unsigned SlotWidth = $clog2(Depth);

    logic [SlotWidth-1:0] write_slot_narrow;
    logic [SlotWidth-1:0] take_slot_narrow;

    assign class_alloc[cls] = start && sop_alloc && (parse_q.cls == tlp_class_e'(cls));
    assign class_commit[cls] = commit && (info.cls == tlp_class_e'(cls));
    assign class_cancel[cls] = cancel && (info.cls == tlp_class_e'(cls));
    assign class_wb[cls] = wb_apply && (route_wb_i.cls == tlp_class_e'(cls));

    if (cls == ClassCpl) begin : gen_cpl
      cal_rx_cplq #(
          .Depth(Depth)
      ) u_cplq (
          .clk_i             (clk_i),
          .rst_ni            (rst_ni),
          .alloc_i           (class_alloc[cls]),
          .alloc_hdr_i       (beat_q.hdr),
          .alloc_data_ptr_i  (data_write_ptr[cls]),
          .alloc_stamp_i     (posted_count_q),
          .alloc_credits_i   (parse_q.data_credits),
          .commit_i          (class_commit[cls]),
          .commit_clear_i    (commit_clear),
          .commit_last_ptr_i (cpl_last_ptr),
          .cancel_i          (class_cancel[cls]),
          .cancel_taken_o    (class_cancel_taken[cls]),
          .write_slot_o      (write_slot_narrow),
          .take_i            (class_take[cls]),
          .take_slot_o       (take_slot_narrow),
          .wb_valid_i        (class_wb[cls]),
          .wb_slot_i         (route_wb_i.slot[SlotWidth-1:0]),
          .wb_route_i        (route_wb_i.route),
          .head_valid_o      (head_valid_o[cls]),
          .head_o            (head_o[cls]),
          .pop_i             (pop_i[cls]),
          .hold_ports_i      (cpl_hold_ports_i),
          .pass_ports_i      (cpl_pass_ports_i),
          .head_keep_i       (cpl_head_keep_i),
          .passable_o        (cpl_passable_o),
          .empty_o           (class_empty[cls]),
          .inuse_o           (class_inuse[cls]),
          .release_o         (cpl_release),
          .release_credits_o (release_credits[cls]),
          .release_hdr_o     (cpl_hdr_release),
          .release_data_o    (cpl_release_data),
          .release_first_o   (cpl_release_first),
          .release_last_o    (cpl_release_last),
          .count_o           (cpl_count_q),
          .posted_pop_i      (pop_i[ClassPosted]),
          .posted_pops_i     (posted_pops_q),
          .posted_pops_next_i(posted_pops_next_q),
          .port_down_i       (port_down_i),
          .busy_to_o         (class_busy_to[cls]),
          .live_o            (class_live[cls])
      );

      assign class_released[cls]   = 1'b1;
      assign class_doom_valid[cls] = 1'b0;
      assign class_doom_hdr[cls]   = '0;
      assign class_head_doom[cls]  = 1'b0;
      assign class_head_skip[cls]  = 1'b0;
    end else begin : gen_hdrq
      cal_rx_hdrq #(
          .Depth           (Depth),
          .HoldUntilRelease(cls == ClassPosted),
          .TrackPosted     (cls != ClassPosted),
          .TrackTarget     (cls == ClassNonPosted)
      ) u_hdrq (
          .clk_i             (clk_i),
          .rst_ni            (rst_ni),
          .alloc_i           (class_alloc[cls]),
          .alloc_hdr_i       (beat_q.hdr),
          .alloc_data_ptr_i  (data_write_ptr[cls]),
          .alloc_stamp_i     (posted_count_q),
          .alloc_credits_i   (parse_q.data_credits),
          .commit_i          (class_commit[cls]),
          .commit_clear_i    (commit_clear),
          .cancel_i          (class_cancel[cls]),
          .cancel_taken_o    (class_cancel_taken[cls]),
          .write_slot_o      (write_slot_narrow),
          .take_i            (class_take[cls]),
          .take_slot_o       (take_slot_narrow),
          .wb_valid_i        (class_wb[cls]),
          .wb_slot_i         (route_wb_i.slot[SlotWidth-1:0]),
          .wb_route_i        (route_wb_i.route),
          .head_valid_o      (head_valid_o[cls]),
          .head_o            (head_o[cls]),
          .pop_i             (pop_i[cls]),
          .empty_o           (class_empty[cls]),
          .inuse_o           (class_inuse[cls]),
          .release_i         ((cls == ClassPosted) && p_release_i),
          .posted_pop_i      (pop_i[ClassPosted]),
          .posted_pops_i     (posted_pops_q),
          .posted_pops_next_i(posted_pops_next_q),
          .release_credits_o (release_credits[cls]),
          .released_o        (class_released[cls]),
          .port_down_i       (port_down_i),
          .head_held_i       (np_held_i),
          .doom_ack_i        ((cls == ClassNonPosted) && doom_ack),
          .doom_valid_o      (class_doom_valid[cls]),
          .doom_hdr_o        (class_doom_hdr[cls]),
          .head_doom_o       (class_head_doom[cls]),
          .head_skip_o       (class_head_skip[cls]),
          .busy_to_o         (class_busy_to[cls]),
          .live_o            (class_live[cls])
      );
    end

    assign write_slot[cls] = RxSlotWidth'(write_slot_narrow);
    assign take_slot[cls]  = RxSlotWidth'(take_slot_narrow);
  end

  assign class_cancel_taken[ClassCodes-1] = 1'b0;
  assign write_slot[ClassCodes-1] = '0;
  assign take_slot[ClassCodes-1] = '0;

  assign np_head_doom_o = class_head_doom[ClassNonPosted];
  assign np_head_skip_o = class_head_skip[ClassNonPosted];
  assign busy_to_o = class_busy_to[ClassNonPosted] | class_busy_to[ClassPosted] |
      class_busy_to[ClassCpl];

  assign cam_inuse_o = class_inuse[ClassPosted] | class_inuse[ClassNonPosted] |
                       class_inuse[ClassCpl];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posted_count_q <= '0;
    end else if (class_commit[ClassPosted]) begin
      posted_count_q <= posted_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posted_pops_q <= '0;
      posted_pops_next_q <= StampWidth'(1);
    end else if (pop_i[ClassPosted]) begin
      posted_pops_q <= posted_pops_next_q;
      posted_pops_next_q <= posted_pops_next_q + 1'b1;
    end
  end

  assign cpl_count_o = cpl_count_q;

  // COMPLETION NOTES
  // The read slots and CPU tags count each completion from its commit until it
  // leaves the queue (peer) or reaches the CPU path, so that one received by a
  // request's expiry holds off the timeout however long it waits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rx_cpl_key_t cpl_key(logic valid, tlp_hdr_t hdr, logic [7:0] pri_bus);
    tlp_dw0_t dw0;
    tlp_cpl_dw2_t dw2;
    tlp_fmt_type_e fmt_type;
    rx_cpl_key_t key;
    dw0 = tlp_dw0_t'(hdr[0]);
    dw2 = tlp_cpl_dw2_t'(hdr[2]);
    fmt_type = hdr_fmt_type(hdr);
    key.valid = valid;
    key.cpu = (dw2.requester_id.bus == pri_bus) && (dw2.requester_id.dev == 5'(PortIndex)) &&
        (dw2.requester_id.func == 3'd0) && ((fmt_type == TlpCpl) || (fmt_type == TlpCplD)) &&
        !dw0.tag9 && !dw0.tag8;
    key.requester_id = dw2.requester_id;
    key.tag = dw2.tag;
    return key;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  rx_cpl_note_t cpl_note_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_note_q <= '0;
    end else begin
      cpl_note_q.received <= cpl_key(class_commit[ClassCpl], tlp_hdr, port_cfg.pri_bus);
      cpl_note_q.left <= cpl_key(
          pop_i[ClassCpl] && head_valid_o[ClassCpl], head_o[ClassCpl].hdr, port_cfg.pri_bus
      );
    end
  end

  assign cpl_note_o = cpl_note_q;

  // COMPLETION FENCE
  cal_rx_fence u_fence (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .tick_i    (tick_i),
      .rx_valid_i(link_rx_i.valid),
      .rx_sop_i  (link_rx_i.sop),
      .rx_eop_i  (link_rx_i.eop),
      .link_up_i (link_up_i),
      .normal_i  ((ctl_i.state == PortNormal) && !ctl_i.flush),
      .fence_o   (cpl_fence_o)
  );

  // ROUTE ORDER
  // Classes of allocated headers not yet taken by the route pipeline, in arrival order
  logic [OrderDepth-1:0][1:0] order_q;
  logic [OrderPtrWidth-1:0] order_head_q;
  logic [OrderPtrWidth-1:0] order_tail_q;
  logic [OrderPtrWidth:0] order_count_q;
  logic order_empty;
  logic order_push;
  logic order_pop;
  logic order_unpush;
  logic arrival_offer;
  tlp_class_e offer_cls;
  tlp_hdr_t order_hdr;
  logic take;
  logic cancel_taken;

  assign order_empty = (order_count_q == '0);
  assign arrival_offer = start && sop_alloc && order_empty;
  assign offer_cls = order_empty ? parse_q.cls : tlp_class_e'(order_q[order_head_q]);

  // In-flight requests, so that the write-back of a cancelled TLP is dropped
  rx_inflight_t [InflightDepth-1:0] inflight_q;
  logic [InflightPtrWidth-1:0] inflight_head_q;
  logic [InflightPtrWidth-1:0] inflight_tail_q;
  logic [InflightPtrWidth:0] inflight_count_q;
  logic inflight_full;
  rx_inflight_t inflight_push;
  logic void_match_push;
  rx_inflight_t inflight_head;
  logic head_void;

  assign inflight_full = (inflight_count_q == (InflightPtrWidth + 1)'(InflightDepth));

  assign route_valid_o = (!order_empty || arrival_offer) && !inflight_full;
  assign route_req_o.cls = offer_cls;
  assign route_req_o.slot = order_empty ? write_slot[offer_cls] : take_slot[offer_cls];
  assign route_req_o.hdr = order_empty ? beat_q.hdr : order_hdr;

  assign take = route_valid_o && route_ready_i;
  assign class_take = take ? (NumClasses'(1) << offer_cls) : '0;
  assign cancel_taken = class_cancel_taken[info.cls];

  assign order_push = start && sop_alloc && !(arrival_offer && take);
  assign order_pop = take && !order_empty;
  assign order_unpush = cancel && !cancel_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_head_q  <= '0;
      order_tail_q  <= '0;
      order_count_q <= '0;
    end else begin
      if (order_push) begin
        order_tail_q <= (order_tail_q == OrderPtrWidth'(OrderDepth - 1)) ? '0 : order_tail_q + 1'b1;
      end else if (order_unpush) begin
        order_tail_q <= (order_tail_q == '0) ? OrderPtrWidth'(OrderDepth - 1) : order_tail_q - 1'b1;
      end
      if (order_pop) begin
        order_head_q <= (order_head_q == OrderPtrWidth'(OrderDepth - 1)) ? '0 : order_head_q + 1'b1;
      end
      order_count_q <= order_count_q + (OrderPtrWidth + 1)'(order_push) -
                       (OrderPtrWidth + 1)'(order_pop) - (OrderPtrWidth + 1)'(order_unpush);
    end
  end

  always_ff @(posedge clk_i) begin
    if (order_push) begin
      order_q[order_tail_q] <= parse_q.cls;
    end
  end

  // The headers waiting for the route pipeline sit in a register file in
  // arrival order, so the route side needs no read port of the class queues.
  cal_ram_1r1w_stream #(
      .Width($bits(tlp_hdr_t)),
      .Depth(OrderDepth)
  ) u_order_hdr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (order_push),
      .waddr_i(order_tail_q),
      .wdata_i(beat_q.hdr),
      .slot_i (order_head_q),
      .step_i (order_pop),
      .rdata_o(order_hdr)
  );

  // IN-FLIGHT ROUTE REQUESTS
  assign void_match_push = cancel && cancel_taken && (offer_cls == info.cls) &&
                           (route_req_o.slot == write_slot[info.cls]);

  always_comb begin
    inflight_push.cls = offer_cls;
    inflight_push.slot = route_req_o.slot;
    inflight_push.void_req = void_match_push;
  end

  assign inflight_head = inflight_q[inflight_head_q];
  // A write-back in the very cycle its TLP is cancelled is let through: the
  // cancel clears the slot's routed bit at the same edge, and the slot is not
  // committed, so it never reaches a head. This keeps the take off this path.
  assign head_void = inflight_head.void_req;
  assign wb_apply = route_wb_valid_i && !head_void;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_head_q  <= '0;
      inflight_tail_q  <= '0;
      inflight_count_q <= '0;
    end else begin
      if (take) begin
        inflight_tail_q <= inflight_tail_q + 1'b1;
      end
      if (route_wb_valid_i) begin
        inflight_head_q <= inflight_head_q + 1'b1;
      end
      inflight_count_q <= inflight_count_q + (InflightPtrWidth + 1)'(take) -
                          (InflightPtrWidth + 1)'(route_wb_valid_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cancel && cancel_taken) begin
      for (int i = 0; i < InflightDepth; i++) begin
        if ((inflight_q[i].cls == info.cls) && (inflight_q[i].slot == write_slot[info.cls])) begin
          inflight_q[i].void_req <= 1'b1;
        end
      end
    end
    if (take) begin
      inflight_q[inflight_tail_q] <= inflight_push;
    end
  end

  // DATA RAMS
  logic data_write;
  logic posted_write;
  logic cpl_write;
  logic [PostedBeatWidth-1:0] posted_write_addr;
  logic [CplBeatWidth-1:0] cpl_write_addr;
  logic [PostedBeatWidth-1:0] posted_write_ptr_q;
  logic [CplBeatWidth-1:0] cpl_last_beat;
  logic [CplBeatWidth-1:0] cpl_read_addr;

  assign data_write_ptr[ClassPosted] = RxDataPtrWidth'(posted_write_ptr_q);
  assign data_write_ptr[ClassNonPosted] = '0;
  assign data_write_ptr[ClassCpl] = RxDataPtrWidth'(cpl_write_addr);
  assign cpl_last_ptr = RxDataPtrWidth'(cpl_last_beat);

  assign data_write = tlp_live && alloc_now && info.has_data && !ctl_i.flush &&
                      (beat_index < info.beats);
  assign posted_write = data_write && (info.cls == ClassPosted);
  assign cpl_write = data_write && (info.cls == ClassCpl);
  assign posted_write_addr = posted_write_ptr_q + PostedBeatWidth'(beat_index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posted_write_ptr_q <= '0;
    end else if (class_commit[ClassPosted]) begin
      posted_write_ptr_q <= posted_write_ptr_q + PostedBeatWidth'(info.beats);
    end
  end

  // Completion payload beats come from a free list, because completions leave
  // in any order. A beat written in the cycle its TLP is cancelled stays free.
  cal_rx_beat_list #(
      .Beats(CplBeats)
  ) u_cpl_beats (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .take_i      (cpl_write && !cancel),
      .take_beat_o (cpl_write_addr),
      .commit_i    (class_commit[ClassCpl]),
      .cancel_i    (class_cancel[ClassCpl]),
      .last_beat_o (cpl_last_beat),
      .free_i      (cpl_release_data),
      .free_first_i(cpl_release_first[CplBeatWidth-1:0]),
      .free_last_i (cpl_release_last[CplBeatWidth-1:0]),
      .rd_i        (cpl_rd_i),
      .rd_beat_o   (cpl_read_addr)
  );

  cal_ram_1r1w #(
      .Width(DataWidth),
      .Depth(PostedBeats)
  ) u_posted_data (
      .clk_i  (clk_i),
      .we_i   (posted_write),
      .waddr_i(posted_write_addr),
      .wdata_i(beat_q.data),
      .re_i   (p_rd_i.en),
      .raddr_i(p_rd_i.addr[PostedBeatWidth-1:0]),
      .rdata_o(p_data_o)
  );

  cal_ram_1r1w #(
      .Width(DataWidth),
      .Depth(CplBeats)
  ) u_cpl_data (
      .clk_i  (clk_i),
      .we_i   (cpl_write),
      .waddr_i(cpl_write_addr),
      .wdata_i(beat_q.data),
      .re_i   (cpl_rd_i.en),
      .raddr_i(cpl_read_addr),
      .rdata_o(cpl_data_o)
  );

  // ERROR REPORT
  always_comb begin
    err_o = '0;
    err_o.valid = eop && (err_kind != ErrNone);
    err_o.port = PortIdxWidth'(PortIndex);
    err_o.err = err_kind;
    err_o.has_hdr = 1'b1;
    err_o.hdr = tlp_hdr;
  end

  // UNSUPPORTED REQUEST COMPLETIONS
  // The header credit of a non-posted TLP answered here returns when the error
  // unit takes the request, so the queue below can never overflow.
  logic syn_push;
  logic syn_full;
  logic syn_release;
  logic unanswered;

  assign doom_valid = class_doom_valid[ClassNonPosted];
  assign doom_hdr = class_doom_hdr[ClassNonPosted];
  assign syn_push = eop && (info.cls == ClassNonPosted) && (err_kind != ErrNone) &&
                    !info.reserved && !(overflow_now && syn_full);

  // A prefix or reserved type counts as non-posted for its credits, but its
  // requester and class are unknown. It is dropped without an answer, and its
  // header credit returns at the last beat.
  assign unanswered = (info.cls == ClassNonPosted) && info.reserved;

  cal_rx_syn #(
      .PortIndex(PortIndex),
      .Depth    (SynDepth)
  ) u_syn (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (syn_push),
      .push_hdr_i   (tlp_hdr),
      .push_credit_i(!overflow_now),
      .full_o       (syn_full),
      .doom_valid_i (doom_valid),
      .doom_hdr_i   (doom_hdr),
      .doom_ack_o   (doom_ack),
      .syn_valid_o  (syn_valid_o),
      .syn_ready_i  (syn_ready_i),
      .syn_o        (syn_o),
      .credit_o     (syn_release)
  );

  // CREDITS
  cal_rx_credit #(
      .PostedHdrs   (PostedHdrs),
      .NonPostedHdrs(NonPostedHdrs),
      .CplHdrs      (CplHdrs),
      .PostedBeats  (PostedBeats),
      .CplBeats     (CplBeats)
  ) u_credit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_i           (init_pulse),
      .normal_up_i      (normal_up),
      .take_i           (sop_accept && !sop_overflow),
      .take_cls_i       (parse_q.cls),
      .take_credits_i   (parse_q.data_credits),
      .eop_i            (eop && !overflow_now),
      .eop_commit_i     (commit),
      .eop_cls_i        (info.cls),
      .eop_credits_i    (info.data_credits),
      .eop_unanswered_i (unanswered),
      .p_release_i      (p_release_i),
      .release_credits_i(release_credits[ClassPosted]),
      .pop_i            (pop_i),
      .cpl_release_i    (cpl_release),
      .cpl_hdr_release_i(cpl_hdr_release),
      .cpl_credits_i    (release_credits[ClassCpl]),
      .syn_release_i    (syn_release),
      .hdr_free_o       (hdr_free),
      .data_free_o      (data_free),
      .fc_return_o      (fc_return_o)
  );

  // PTM REPORT
  // Every PTM message is consumed here and returns its credits at its last beat.
  logic ptm_last;
  logic ptm_accept;
  logic ptm_resp_last;
  logic ptm_seen_q;
  logic ptm_valid_q;
  logic ptm_resp_seen_q;
  logic [63:0] ptm_cycles_q;
  logic [TimeEpochWidth-1:0] ptm_epoch_q;

  // A PTM message whose last beat is not taken is discarded with the rest of
  // the port's traffic and not counted
  assign ptm_last = beat_q.valid && beat_q.eop && info.ptm_req && port_open;
  assign ptm_resp_last = beat_q.valid && beat_q.eop && info.ptm_resp && port_open;
  assign ptm_accept = eop && info.ptm_req && (err_kind == ErrNone) && port_open && ptm_enable_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptm_seen_q <= 1'b0;
      ptm_valid_q <= 1'b0;
      ptm_resp_seen_q <= 1'b0;
    end else begin
      ptm_seen_q <= ptm_last;
      ptm_valid_q <= ptm_accept;
      ptm_resp_seen_q <= ptm_resp_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ptm_last) begin
      ptm_cycles_q <= beat_cycles_q;
      ptm_epoch_q  <= beat_epoch_q;
    end
  end

  always_comb begin
    ptm_rx_o = '0;
    ptm_rx_o.seen = ptm_seen_q;
    ptm_rx_o.valid = ptm_valid_q;
    ptm_rx_o.cycles = ptm_cycles_q;
    ptm_rx_o.epoch = ptm_epoch_q;
    ptm_rx_o.resp_seen = ptm_resp_seen_q;
  end

  // OPEN ENTRIES
  assign busy_o = (class_live != '0) || (inflight_count_q != '0) || cur_live_q;

  // ASSERTIONS
  `CAL_ASSERT(rx_route_stable,
              route_valid_o && !route_ready_i && !cancel |=> route_valid_o && $stable(route_req_o))
  `CAL_ASSERT(rx_wb_expected, route_wb_valid_i |-> (inflight_count_q != '0))
  `CAL_ASSERT(
      rx_wb_in_order,
      route_wb_valid_i |-> (route_wb_i.cls == inflight_head.cls) && (route_wb_i.slot == inflight_head.slot))
  `CAL_ASSERT(rx_order_no_overflow,
              order_push |-> (order_count_q < (OrderPtrWidth + 1)'(OrderDepth)))
  `CAL_ASSERT(rx_one_offer_source, !(order_push && order_unpush))
  `CAL_ASSERT(rx_empty_no_head, (class_empty & head_valid_o) == '0)
  `CAL_ASSERT(rx_release_popped, p_release_i |-> !class_released[ClassPosted])
  `CAL_ASSERT(rx_release_before_init, init_pulse |-> class_released[ClassPosted])
  // Queue entries take their stamp at sop, which is the stamp at the last beat
  `CAL_ASSERT(rx_stamp_stable, cur_alloc_q |-> $stable(posted_count_q))
  `CAL_ASSERT(rx_pops_behind_commits,
              32'(StampWidth'(posted_count_q - posted_pops_q)) <= PostedHdrs)
  // The completion head lies between the oldest index and the last commit
  `CAL_ASSERT(
      rx_cpl_seq_queued,
      head_valid_o[ClassCpl] |-> (RxCplCountWidth'(head_o[ClassCpl].cpl_seq - cpl_count_q.oldest) < RxCplCountWidth'(cpl_count_q.committed - cpl_count_q.oldest)))
  // The read unit's quarantine record reads this count RxCommitLatency cycles
  // after a last beat, so the count must move exactly then
  `CAL_ASSERT(rx_cpl_commit_latency, $changed(cpl_count_q.committed)
                                     |-> $past(link_rx_i.valid && link_rx_i.eop && link_up_i,
                                               RxCommitLatency))
  `CAL_ASSERT_KNOWN(rx_err_known, err_o.valid)
  `CAL_ASSERT_KNOWN(rx_route_known, route_valid_o)
  `CAL_ASSERT_KNOWN(rx_ptm_known, {ptm_rx_o.seen, ptm_rx_o.valid, ptm_rx_o.resp_seen})
  `CAL_ASSERT(rx_ptm_valid_seen, ptm_rx_o.valid |-> ptm_rx_o.seen)
  `CAL_ASSERT(rx_ptm_not_queued, start && sop_alloc |-> !parse_q.ptm_req)
  `CAL_ASSERT(rx_reserved_malformed,
              start && parse_q.reserved |-> (parse_q.cls == ClassNonPosted) && parse_q.malformed)
  `CAL_ASSERT(rx_reserved_unanswered, eop && info.reserved |-> !syn_push && !commit)
  `CAL_COVER(rx_cover_cancel_taken, cancel && cancel_taken)
  `CAL_COVER(rx_cover_overflow, err_o.valid && (err_o.err == ErrOverflow))

  // Containment gate: nothing commits outside normal, nor a TLP that can trigger
  `CAL_ASSERT(rx_commit_normal, commit |-> (ctl_i.state == PortNormal) && !ctl_i.flush)
  `CAL_ASSERT(
      rx_trigger_not_committed,
      commit |-> !(err_kind inside {ErrMalformed, ErrOverflow, ErrPoisoned, ErrSrcValid, ErrMsgNonFatal, ErrMsgFatal}))

endmodule
