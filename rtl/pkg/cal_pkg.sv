// Shared build parameters, TLP layouts and the structs that pass between units.
package cal_pkg;

  // BUILDS
  typedef enum logic {
    BuildLarge = 1'b0,
    BuildSmall = 1'b1
  } build_e;

  // The file list of each build sets the default; an integrator may still
  // override the top's parameter.
`ifdef CAL_SMALL_BUILD
  localparam build_e DefaultBuild = BuildSmall;
`else
  localparam build_e DefaultBuild = BuildLarge;
`endif

  localparam int unsigned MaxPorts = 8;
  localparam int unsigned MaxChannels = 6;

  localparam int unsigned PortIdxWidth = 3;
  localparam int unsigned ChanIdxWidth = 3;
  localparam int unsigned CamIdxWidth = 6;
  localparam int unsigned SlotIdxWidth = 5;

  function automatic int unsigned build_ports(build_e build);
    return (build == BuildSmall) ? 2 : 8;
  endfunction

  function automatic int unsigned build_channels(build_e build);
    return (build == BuildSmall) ? 3 : 6;
  endfunction

  function automatic int unsigned build_cam_entries(build_e build);
    return (build == BuildSmall) ? 16 : 64;
  endfunction

  function automatic int unsigned build_read_slots(build_e build);
    return (build == BuildSmall) ? 16 : 32;
  endfunction

  function automatic int unsigned build_tags(build_e build);
    return (build == BuildSmall) ? 16 : 32;
  endfunction

  // DATAPATH WIDTHS
  localparam int unsigned AddrWidth = 48;
  localparam int unsigned DataWidth = 256;
  localparam int unsigned StrbWidth = DataWidth / 8;
  localparam int unsigned BeatDwords = DataWidth / 32;
  localparam int unsigned BeatBytes = DataWidth / 8;
  localparam int unsigned HdrDwords = 4;
  localparam int unsigned PageShift = 12;
  localparam int unsigned PageWidth = AddrWidth - PageShift;
  localparam int unsigned MemIdWidth = PortIdxWidth + SlotIdxWidth;
  localparam int unsigned DoorbellDataWidth = 32;
  localparam int unsigned ApbAddrWidth = 16;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned LengthWidth = 10;
  localparam int unsigned ByteCountWidth = 12;

  // Receive queue sizes per port
  localparam int unsigned RxPostedHdrs = 64;
  localparam int unsigned RxNonPostedHdrs = 32;
  localparam int unsigned RxCplHdrs = 32;
  localparam int unsigned RxPostedBeats = 256;
  localparam int unsigned RxCplBeats = 128;
  localparam int unsigned RxDataPtrWidth = 9;
  // Completions leave their queue out of order, so a commit index stays in use
  // while later ones pass it. The queue withholds header credits before the
  // indices in use could wrap.
  localparam int unsigned RxCplCountWidth = $clog2(RxCplHdrs) + 3;
  localparam int unsigned RxCommitLatency = 2;  // last beat at link_rx to the completion commit count

  // Order stamps count posted entries modulo 2^StampWidth
  localparam int unsigned StampWidth = 8;

  // Completion timeout tick counts 250 ns periods
  localparam int unsigned TimeoutWidth = 20;

  // TLP FORMAT AND TYPE
  typedef enum logic [2:0] {
    FmtNoData3Dw = 3'b000,
    FmtNoData4Dw = 3'b001,
    FmtData3Dw   = 3'b010,
    FmtData4Dw   = 3'b011,
    FmtPrefix    = 3'b100
  } tlp_fmt_e;

  // Fmt and type together, as {fmt, type}
  typedef enum logic [7:0] {
    TlpMemRd32    = 8'h00,
    TlpMemRd64    = 8'h20,
    TlpMemRdLk32  = 8'h01,
    TlpMemRdLk64  = 8'h21,
    TlpMemWr32    = 8'h40,
    TlpMemWr64    = 8'h60,
    TlpIoRd       = 8'h02,
    TlpIoWr       = 8'h42,
    TlpCfgRd0     = 8'h04,
    TlpCfgWr0     = 8'h44,
    TlpCfgRd1     = 8'h05,
    TlpCfgWr1     = 8'h45,
    TlpMsgToRc    = 8'h30,
    TlpMsgAddr    = 8'h31,
    TlpMsgId      = 8'h32,
    TlpMsgBcast   = 8'h33,
    TlpMsgLocal   = 8'h34,
    TlpMsgGather  = 8'h35,
    TlpMsgDToRc   = 8'h70,
    TlpMsgDAddr   = 8'h71,
    TlpMsgDId     = 8'h72,
    TlpMsgDBcast  = 8'h73,
    TlpMsgDLocal  = 8'h74,
    TlpMsgDGather = 8'h75,
    TlpCpl        = 8'h0A,
    TlpCplD       = 8'h4A,
    TlpCplLk      = 8'h0B,
    TlpCplDLk     = 8'h4B,
    TlpFetchAdd32 = 8'h4C,
    TlpFetchAdd64 = 8'h6C,
    TlpSwap32     = 8'h4D,
    TlpSwap64     = 8'h6D,
    TlpCas32      = 8'h4E,
    TlpCas64      = 8'h6E
  } tlp_fmt_type_e;

  typedef enum logic [7:0] {
    MsgUnlock        = 8'h00,
    MsgInvalidateReq = 8'h01,
    MsgInvalidateCpl = 8'h02,
    MsgPageReq       = 8'h04,
    MsgPrgResp       = 8'h05,
    MsgLtr           = 8'h10,
    MsgObff          = 8'h12,
    MsgPmAsNak       = 8'h14,
    MsgPmPme         = 8'h18,
    MsgPmeTo         = 8'h19,
    MsgPmeToAck      = 8'h1A,
    MsgAssertIntA    = 8'h20,
    MsgAssertIntB    = 8'h21,
    MsgAssertIntC    = 8'h22,
    MsgAssertIntD    = 8'h23,
    MsgDeassertIntA  = 8'h24,
    MsgDeassertIntB  = 8'h25,
    MsgDeassertIntC  = 8'h26,
    MsgDeassertIntD  = 8'h27,
    MsgErrCor        = 8'h30,
    MsgErrNonFatal   = 8'h31,
    MsgErrFatal      = 8'h33,
    MsgSetSpl        = 8'h50,
    MsgPtmReq        = 8'h52,
    MsgPtmResp       = 8'h53,
    MsgVendor0       = 8'h7E,
    MsgVendor1       = 8'h7F
  } msg_code_e;

  typedef enum logic [2:0] {
    CplSc  = 3'b000,
    CplUr  = 3'b001,
    CplCrs = 3'b010,
    CplCa  = 3'b100
  } cpl_status_e;

  typedef struct packed {
    logic [7:0] bus;
    logic [4:0] dev;
    logic [2:0] func;
  } pcie_id_t;

  // HEADER DWORDS
  // Bit layouts follow cocotbext-pcie's Tlp.pack_header, each dword read big-endian.
  typedef struct packed {
    tlp_fmt_e               fmt;
    logic [4:0]             tlp_type;
    logic                   tag9;
    logic [2:0]             tc;
    logic                   tag8;
    logic                   attr_ido;
    logic                   ln;
    logic                   th;
    logic                   td;
    logic                   ep;
    logic [1:0]             attr;      // bit 1 relaxed ordering, bit 0 no snoop
    logic [1:0]             at;
    logic [LengthWidth-1:0] length;
  } tlp_dw0_t;

  typedef struct packed {
    pcie_id_t   requester_id;
    logic [7:0] tag;
    logic [3:0] last_be;
    logic [3:0] first_be;
  } tlp_req_dw1_t;

  typedef struct packed {
    pcie_id_t   requester_id;
    logic [7:0] tag;
    msg_code_e  msg_code;
  } tlp_msg_dw1_t;

  typedef struct packed {
    pcie_id_t                  completer_id;
    cpl_status_e               status;
    logic                      bcm;
    logic [ByteCountWidth-1:0] byte_count;
  } tlp_cpl_dw1_t;

  typedef struct packed {
    pcie_id_t   requester_id;
    logic [7:0] tag;
    logic       reserved;
    logic [6:0] lower_addr;
  } tlp_cpl_dw2_t;

  typedef struct packed {
    pcie_id_t   completer_id;
    logic [3:0] reserved_hi;
    logic [3:0] ext_reg;
    logic [5:0] reg_num;
    logic [1:0] reserved_lo;
  } tlp_cfg_dw2_t;

  // Header side channel: dword 0 in bits [31:0], dword 3 in [127:96]
  typedef logic [HdrDwords-1:0][31:0] tlp_hdr_t;

  typedef enum logic [1:0] {
    ClassPosted    = 2'd0,
    ClassNonPosted = 2'd1,
    ClassCpl       = 2'd2
  } tlp_class_e;

  // LINK STREAM
  typedef struct packed {
    logic                  valid;
    logic                  sop;
    logic                  eop;
    logic [BeatDwords-1:0] dw_valid;
    tlp_hdr_t              hdr;
    logic [DataWidth-1:0]  data;
  } tlp_beat_t;

  // FLOW CONTROL
  // Header counters are 8 bits and data counters 12 bits, modulo, as on the link.
  typedef struct packed {
    logic [7:0]  ph;
    logic [11:0] pd;
    logic [7:0]  nph;
    logic [11:0] npd;
    logic [7:0]  cplh;
    logic [11:0] cpld;
  } fc_counts_t;

  typedef enum int unsigned {
    FcPh   = 0,
    FcPd   = 1,
    FcNph  = 2,
    FcNpd  = 3,
    FcCplh = 4,
    FcCpld = 5
  } fc_field_e;

  // Partner credit limits, with one infinite flag per field (index fc_field_e)
  typedef struct packed {
    logic [5:0] infinite;
    fc_counts_t limit;
  } fc_limit_t;

  // Credit return: with init set, count is the initial advertisement (zero means
  // infinite); otherwise count holds the credits released in this cycle.
  typedef struct packed {
    logic       init;
    fc_counts_t count;
  } fc_return_t;

  // AXI4
  typedef enum logic [1:0] {
    AxiRespOkay   = 2'b00,
    AxiRespExOkay = 2'b01,
    AxiRespSlvErr = 2'b10,
    AxiRespDecErr = 2'b11
  } axi_resp_e;

  typedef enum logic [1:0] {
    AxiBurstFixed = 2'b00,
    AxiBurstIncr  = 2'b01,
    AxiBurstWrap  = 2'b10
  } axi_burst_e;

  // Address channel without ID, shared by every AXI port of the block
  typedef struct packed {
    logic [AddrWidth-1:0] addr;
    logic [7:0]           len;
    logic [2:0]           size;
    axi_burst_e           burst;
    logic                 lock;
    logic [3:0]           cache;
    logic [2:0]           prot;
    logic [3:0]           qos;
  } axi_ax_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [StrbWidth-1:0] strb;
    logic                 last;
  } axi_w_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    axi_resp_e            resp;
    logic                 last;
  } axi_r_t;

  typedef struct packed {
    logic [DoorbellDataWidth-1:0]   data;
    logic [DoorbellDataWidth/8-1:0] strb;
    logic                           last;
  } axi_w32_t;

  // APB4
  typedef struct packed {
    logic [ApbAddrWidth-1:0] paddr;
    logic                    psel;
    logic                    penable;
    logic                    pwrite;
    logic [ApbDataWidth-1:0] pwdata;
    logic [3:0]              pstrb;
    logic [2:0]              pprot;
  } apb_req_t;

  typedef struct packed {
    logic [ApbDataWidth-1:0] prdata;
    logic                    pready;
    logic                    pslverr;
  } apb_rsp_t;

  // ERRORS
  typedef enum logic [4:0] {
    ErrNone        = 5'd0,
    ErrMalformed   = 5'd1,
    ErrOverflow    = 5'd2,
    ErrPoisoned    = 5'd3,
    ErrSrcValid    = 5'd4,
    ErrUnsupported = 5'd5,
    ErrCamDeny     = 5'd6,
    ErrUnexpCpl    = 5'd7,
    ErrCplTimeout  = 5'd8,
    ErrAxiB        = 5'd9,
    ErrAxiR        = 5'd10,
    ErrMsgCor      = 5'd11,
    ErrMsgNonFatal = 5'd12,
    ErrMsgFatal    = 5'd13,
    ErrLinkDown    = 5'd14,
    ErrEgressStall = 5'd15,
    ErrCplAbort    = 5'd16,
    ErrCplUr       = 5'd17
  } err_type_e;

  localparam int unsigned NumErrTypes = 18;

  // One error seen by a unit. The header is logged when has_hdr is set.
  typedef struct packed {
    logic                    valid;
    logic [PortIdxWidth-1:0] port;
    err_type_e               err;
    logic                    has_hdr;
    tlp_hdr_t                hdr;
  } err_report_t;

  // CONTAINMENT
  typedef enum logic [1:0] {
    PortNormal    = 2'd0,
    PortContained = 2'd1,
    PortDrained   = 2'd2,
    PortDown      = 2'd3
  } port_state_e;

  // flush pulses for one cycle when a port leaves normal. Units discard the
  // port's traffic from that edge on.
  typedef struct packed {
    port_state_e state;
    logic        flush;
  } port_ctl_t;

  // ROUTING
  typedef enum logic [2:0] {
    RouteUr    = 3'd0,   // answer UR (non-posted) or drop and log (posted)
    RouteHost  = 3'd1,
    RouteMsi   = 3'd2,
    RoutePeer  = 3'd3,   // peer request, or completion for a peer slot
    RouteCpu   = 3'd4,   // completion for a CPU tag of this port
    RouteDrop  = 3'd5,   // drop and log with err
    RouteLocal = 3'd6,   // message handled in the receive unit
    RouteDiscard = 3'd7  // peer write routed while its target was not normal, popped unlogged
  } route_dest_e;

  typedef struct packed {
    route_dest_e             dest;
    logic [ChanIdxWidth-1:0] chan;
    logic [AddrWidth-1:0]    chan_addr;    // {page / channels, address[11:0]}
    logic [PortIdxWidth-1:0] egress_port;  // peer target, or the requester's port of a completion
    logic                    cam_version;  // table version of the decision
    err_type_e               err;          // reason for RouteUr and RouteDrop
  } route_t;

  // One receive queue head, as cal_rx presents it to the issue logic
  typedef struct packed {
    tlp_hdr_t                   hdr;
    route_t                     route;
    logic [RxDataPtrWidth-1:0]  data_ptr;      // first beat in the class data RAM
    logic [StampWidth-1:0]      p_stamp;       // posted commits ahead of this entry
    logic                       posted_clear;  // every posted entry ahead of it has popped
    logic                       stale;         // queued while its peer requester was not normal
    logic [RxCplCountWidth-1:0] cpl_seq;       // commit index in its completion queue
  } rx_entry_t;

  // Commit indices of a port's completion queue: the next one to be given, and
  // the oldest still queued (every earlier one has left). The oldest steps by
  // one a cycle, so a count taken at one time can be waited for.
  typedef struct packed {
    logic [RxCplCountWidth-1:0] committed;
    logic [RxCplCountWidth-1:0] oldest;
  } rx_cpl_count_t;

  // Completions of a port as the read slots and CPU tags count them: one that
  // committed to the receive queue, and one that left it. cpu is set for a
  // completion whose requester ID is the port's own and whose tag the CPU path
  // can match (Cpl or CplD, tag bits 8 and 9 clear). Both are registered once
  // more at the slot tables, so a completion whose last beat is on link_rx_i in
  // cycle t is counted in its slot from cycle t + RxReceiptLatency.
  localparam int unsigned RxReceiptLatency = 4;

  typedef struct packed {
    logic       valid;
    logic       cpu;
    pcie_id_t   requester_id;
    logic [7:0] tag;
  } rx_cpl_key_t;

  typedef struct packed {
    rx_cpl_key_t received;
    rx_cpl_key_t left;
  } rx_cpl_note_t;

  // Completions received and not yet checked, per read slot or CPU tag. A
  // port's queue holds at most RxCplHdrs, and the count saturates.
  localparam int unsigned CplPendWidth = $clog2(RxCplHdrs) + 1;

  // Completion fence of a port. done[j] is set once every completion whose
  // first beat reached link_rx_i by the cycle after the tick j ticks ago is
  // counted in its slot. A request that timed out at a tick waits for that
  // tick's fence, and for no more than CplFenceTicks further ticks, and then
  // for the completions counted in its slot.
  localparam int unsigned CplFenceTicks = 2;

  typedef struct packed {logic [CplFenceTicks-1:0] done;} rx_cpl_fence_t;

  // Receive data RAM read: data returns one cycle after en
  typedef struct packed {
    logic                      en;
    logic [RxDataPtrWidth-1:0] addr;
  } rx_data_rd_t;

  // Completion RAM read. Payload beats are linked, so every beat after the
  // first follows the link of the beat read before it, and addr is not used.
  typedef struct packed {
    logic                      en;
    logic                      follow;
    logic [RxDataPtrWidth-1:0] addr;
  } rx_cpl_rd_t;

  // CAM LOOKUP
  typedef struct packed {
    logic                 valid;
    pcie_id_t             requester_id;
    logic [PageWidth-1:0] page;
    logic                 write;
  } cam_req_t;

  typedef struct packed {
    logic                    valid;
    logic                    hit;
    logic                    permit;
    logic [PortIdxWidth-1:0] egress_port;
    logic [CamIdxWidth-1:0]  entry;
    logic                    version;
  } cam_rsp_t;

  // ISSUE TO READ AND PEER PATHS
  typedef struct packed {
    logic [PortIdxWidth-1:0] port;          // requester's port
    pcie_id_t                requester_id;
    logic [7:0]              tag;
    logic [2:0]              tc;
    logic [2:0]              attr;          // {ido, ro, ns}
    logic                    peer;
    logic [PortIdxWidth-1:0] target_port;   // peer target
    logic [ChanIdxWidth-1:0] chan;
    logic [AddrWidth-1:0]    chan_addr;
    logic [AddrWidth-1:0]    addr;
    logic [LengthWidth-1:0]  length;
    logic [3:0]              first_be;
    logic [3:0]              last_be;
    logic [StampWidth-1:0]   p_stamp;
  } rd_req_t;

  // A completion from port q offered for a peer slot, checked in the slot update stage
  typedef struct packed {
    logic [PortIdxWidth-1:0]    ingress_port;
    logic [PortIdxWidth-1:0]    requester_port;
    pcie_id_t                   requester_id;
    logic [7:0]                 tag;
    cpl_status_e                status;
    logic [ByteCountWidth-1:0]  byte_count;
    logic [LengthWidth-1:0]     length;
    logic [RxCplCountWidth-1:0] seq;             // completions committed ahead of it at q
  } peer_cpl_chk_t;

  // A peer read slot of the requester's port, with its allocation count. The
  // count tells a completion of an earlier read in the same slot from the
  // current read's.
  localparam int unsigned PeerGenWidth = 3;

  typedef struct packed {
    logic                    valid;
    logic [SlotIdxWidth-1:0] slot;
    logic [PeerGenWidth-1:0] gen;
  } peer_ref_t;

  typedef struct packed {
    logic      accept;
    logic      last;
    peer_ref_t peer;    // slot of the accepted completion
  } peer_cpl_rsp_t;

  // A peer read closed early: its completions still queued are cancelled
  typedef struct packed {
    logic                    valid;
    logic [PeerGenWidth-1:0] gen;
  } peer_cancel_t;

  // A peer completion that the transmit unit started, for the read's sent count,
  // and one that left the queue, sent or cancelled
  typedef struct packed {
    peer_ref_t                 peer;
    logic [ByteCountWidth-1:0] byte_count;
    logic [6:0]                lower_addr;
    logic [LengthWidth-1:0]    length;
    peer_ref_t                 popped;
  } peer_sent_t;

  // An accepted peer completion starting into its requester's egress queue, or a
  // peer read joining its target's
  typedef struct packed {
    logic [PortIdxWidth-1:0] port;  // requester
    peer_ref_t               peer;
  } peer_push_t;

  // A peer read offered to its target's egress queue, to be found among its
  // requester's read slots
  typedef struct packed {
    logic                    valid;
    logic [PortIdxWidth-1:0] target;
    pcie_id_t                requester_id;
    logic [7:0]              tag;
  } peer_find_t;

  // NON-POSTED REQUESTS AT THE TRANSMIT UNIT
  // A CPU request is named by its tag value, a peer read by its requester port and
  // its read slot as {gen, slot}.
  typedef struct packed {
    logic                    valid;
    logic                    peer;
    logic [PortIdxWidth-1:0] port;   // requester of a peer read
    logic [7:0]              tag;
  } np_ref_t;

  // Reported one cycle after the event. A request leaves its queue head either
  // taken (credits consumed, it will be sent) or dropped unsent. Its first beat
  // moves on the link later. Lost: every request taken and not yet moved was
  // dropped with the output queue.
  typedef struct packed {
    np_ref_t left;
    logic    taken;
    np_ref_t moved;
    logic    lost;
  } np_report_t;

  // The valid bit is not part of the name
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [7:0] peer_tag(peer_ref_t peer);
    return {peer.gen, peer.slot};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // EGRESS PUSH
  // One beat of a TLP pushed into an egress port's queues. hdr is valid at sop.
  typedef struct packed {
    logic [PortIdxWidth-1:0] dest_port;
    tlp_class_e              cls;
    logic                    sop;
    logic                    eop;
    logic [BeatDwords-1:0]   dw_valid;
    tlp_hdr_t                hdr;
    logic [DataWidth-1:0]    data;
  } egr_beat_t;

  // A completion without data made inside the block
  typedef struct packed {
    logic [PortIdxWidth-1:0]   port;          // egress port of the requester
    pcie_id_t                  requester_id;
    logic [7:0]                tag;
    logic [2:0]                tc;
    logic [2:0]                attr;
    cpl_status_e               status;
    logic [ByteCountWidth-1:0] byte_count;
    logic [6:0]                lower_addr;
  } syn_cpl_t;

  // REGISTER BUSES
  // Units that own registers answer one cycle after valid.
  typedef struct packed {
    logic                    valid;
    logic                    write;
    logic [ApbAddrWidth-1:0] addr;
    logic [ApbDataWidth-1:0] wdata;
    logic [3:0]              strb;
  } regbus_req_t;

  typedef struct packed {
    logic [ApbDataWidth-1:0] rdata;
    logic                    error;
  } regbus_rsp_t;

  // Type 1 header access from ECAM; reg_num is the dword index
  typedef struct packed {
    logic                    valid;
    logic                    write;
    logic [PortIdxWidth-1:0] port;
    logic [9:0]              reg_num;
    logic [31:0]             wdata;
    logic [3:0]              be;
  } cfgbus_req_t;

  typedef struct packed {logic [31:0] rdata;} cfgbus_rsp_t;

  // EVENTS
  typedef enum logic [1:0] {
    EventMsi     = 2'd0,
    EventError   = 2'd1,
    EventContain = 2'd2,
    EventRelease = 2'd3
  } event_type_e;

  typedef struct packed {
    logic                    valid;
    event_type_e             kind;
    logic [PortIdxWidth-1:0] port;
    logic [15:0]             detail;
  } event_t;

  // Events of one port in one cycle, from cal_err to the event log
  typedef struct packed {
    logic [NumErrTypes-1:0] errors;    // types reported, bit per err_type_e
    logic                   contain;   // entered contained
    logic                   released;  // released by software
    err_type_e              cause;     // containment cause, with contain
  } port_event_t;

  // CONFIGURATION
  typedef enum logic [1:0] {
    Mps128 = 2'd0,
    Mps256 = 2'd1,
    Mps512 = 2'd2
  } mps_e;

  // Containment trigger enables, one bit each
  typedef struct packed {
    logic egress_stall;
    logic link_down;
    logic err_fatal;
    logic err_nonfatal;
    logic src_valid;
    logic poisoned;
    logic overflow;
    logic malformed;
  } contain_en_t;

  typedef struct packed {
    // Type 1 header
    logic         mem_space_en;
    logic         bus_master_en;
    logic [7:0]   pri_bus;
    logic [7:0]   sec_bus;
    logic [7:0]   sub_bus;
    logic [31:20] mem_base;
    logic [31:20] mem_limit;
    logic [63:20] pref_base;
    logic [63:20] pref_limit;
    // APB block
    mps_e         mps;
    logic         src_valid_en;
    contain_en_t  contain_en;
    logic [3:0]   wrr_weight;
  } port_cfg_t;

  typedef struct packed {
    logic [AddrWidth-1:PageShift] host_base;           // first page of the host window
    logic [AddrWidth-1:PageShift] host_limit;          // last page of the host window
    logic [AddrWidth-1:PageShift] msi_base;
    logic [15:0]                  msi_pages;           // window size in 4 KB pages
    logic [AddrWidth-1:0]         doorbell_base;
    logic [AddrWidth-1:28]        ecam_base;
    logic [TimeoutWidth-1:0]      cpl_timeout;         // in 250 ns ticks
    logic [23:0]                  egress_stall_limit;  // in cycles
    port_cfg_t [MaxPorts-1:0]     port;
  } cal_cfg_t;


  // RECEIVE TO ROUTE
  localparam int unsigned RxSlotWidth = 6;

  typedef struct packed {
    tlp_hdr_t               hdr;
    tlp_class_e             cls;
    logic [RxSlotWidth-1:0] slot;
  } rx_route_req_t;

  typedef struct packed {
    tlp_class_e             cls;
    logic [RxSlotWidth-1:0] slot;
    route_t                 route;
  } rx_route_wb_t;

  // HOST WRITES
  // Destinations of a port's posted writes for completion tracking: the
  // channels, then the doorbell.
  localparam int unsigned NumWriteDest = MaxChannels + 1;
  localparam int unsigned DoorbellDest = MaxChannels;

  typedef struct packed {
    logic [PortIdxWidth-1:0]   port;
    logic [ChanIdxWidth-1:0]   chan;
    logic [AddrWidth-1:0]      chan_addr;  // dword-aligned channel address of the first dword
    logic [LengthWidth-1:0]    length;     // dwords, 0 means 1024
    logic [3:0]                first_be;
    logic [3:0]                last_be;
    logic                      ro;
    logic [RxDataPtrWidth-1:0] data_ptr;
  } host_wr_t;

  typedef struct packed {
    logic [PortIdxWidth-1:0] port;
    pcie_id_t                requester_id;
    logic [AddrWidth-1:0]    offset;        // byte offset in the MSI window
    logic [31:0]             data;
  } msi_req_t;

  typedef struct packed {
    logic       assert_level;
    logic [1:0] pin;           // 0 INTA .. 3 INTD
  } intx_update_t;

  // EGRESS QUEUE HEAD
  // One entry at the head of an egress class queue, as the transmit unit sees it.
  // A read completion descriptor (from the host read path) has read_cpl set and
  // hdr holding a CplD template for the whole request, which the transmit unit
  // splits at the read completion boundary.
  localparam int unsigned EgrPtrWidth = 7;
  localparam int unsigned EgrSeqWidth = 12;

  typedef struct packed {
    tlp_hdr_t                hdr;
    logic                    read_cpl;
    logic                    eligible;   // order stamp satisfied
    logic [EgrSeqWidth-1:0]  seq;        // arrival order across the classes
    logic [EgrPtrWidth-1:0]  data_ptr;
    peer_ref_t               peer;       // peer completion or peer read, and its read slot
    logic                    orphan;     // peer completion or read whose read slot is gone
    logic [PortIdxWidth-1:0] peer_port;  // requester port of a peer read
  } egr_entry_t;

  typedef struct packed {
    logic                   en;
    logic [EgrPtrWidth-1:0] addr;
  } egr_data_rd_t;

  // PRECISION TIME MEASUREMENT
  localparam int unsigned TimeEpochWidth = 8;
  localparam int unsigned PtmGenWidth = 8;
  localparam int unsigned PtmDelayWidth = 16;
  localparam int unsigned PtmCountWidth = 16;

  // PTM messages at a port's receive interface, reported after the last beat.
  // cycles and epoch are the counter and load epoch of the last beat's cycle.
  typedef struct packed {
    logic                      seen;       // a PTM Request's last beat was taken
    logic                      valid;      // and it goes on to cal_ptm
    logic [63:0]               cycles;
    logic [TimeEpochWidth-1:0] epoch;
    logic                      resp_seen;  // a PTM Response or ResponseD reached the root
  } ptm_rx_t;

  // A PTM Response's start beat accepted at the transmit interface
  typedef struct packed {
    logic                      valid;
    logic [63:0]               cycles;
    logic [TimeEpochWidth-1:0] epoch;
  } ptm_tx_t;

  typedef struct packed {
    logic [PortIdxWidth-1:0] port;
    logic [PtmGenWidth-1:0]  gen;
    logic                    t3;    // conversion of c3, otherwise of c2
  } ptm_conv_tag_t;

  // Nanosecond conversion for cal_ptm, through the converter that cal_time shares
  typedef struct packed {
    logic [63:0]               cycles;
    logic [TimeEpochWidth-1:0] epoch;
    ptm_conv_tag_t             tag;
  } ptm_conv_req_t;

  typedef struct packed {
    logic                      valid;
    logic [63:0]               ns;     // floor(cycles x 25 / 9) modulo 2^64
    logic [TimeEpochWidth-1:0] epoch;  // as requested
    ptm_conv_tag_t             tag;
  } ptm_conv_rsp_t;

  // HELPERS
  // The helpers take the whole header for the callers' convenience and read
  // dword 0 only.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tlp_fmt_type_e hdr_fmt_type(tlp_hdr_t hdr);
    return tlp_fmt_type_e'(hdr[0][31:24]);
  endfunction

  function automatic logic hdr_has_data(tlp_hdr_t hdr);
    return hdr[0][30];
  endfunction

  function automatic logic hdr_is_4dw(tlp_hdr_t hdr);
    return hdr[0][29];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A register write: the byte lanes whose strobe is set take the new value
  function automatic logic [31:0] byte_merge(logic [31:0] old_value, logic [31:0] new_value,
                                             logic [3:0] strb);
    logic [31:0] result;
    for (int unsigned lane = 0; lane < 4; lane++) begin
      result[lane*8+:8] = strb[lane] ? new_value[lane*8+:8] : old_value[lane*8+:8];
    end
    return result;
  endfunction

endpackage
