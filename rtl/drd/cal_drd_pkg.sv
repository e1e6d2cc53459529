// Types and helpers shared by the host read unit's submodules.
package cal_drd_pkg;
  import cal_pkg::*;

  // SIZES
  localparam int unsigned RingAddrWidth = 10;
  localparam int unsigned BlockIdxWidth = 6;
  localparam int unsigned BlockBeats = 17;  // longest read: 512 bytes from any dword
  localparam int unsigned BeatCountWidth = 5;
  localparam int unsigned DwOffsetWidth = 3;
  localparam int unsigned RemainWidth = ByteCountWidth + 1;
  localparam int unsigned MaxReadBytes = 512;
  localparam int unsigned MaxReadDwords = MaxReadBytes / 4;
  localparam int unsigned RingMacroDepth = 128;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned StageBeats = 32;  // read data held per port towards its egress queue
  localparam int unsigned StageHdrs = 4;
  localparam int unsigned StageCountWidth = $clog2(StageBeats + 1);
  localparam int unsigned StageHdrWidth = $clog2(StageHdrs + 1);
  localparam int unsigned InflightWidth = 4;  // accepted peer completions not yet queued
  localparam int unsigned QueuedWidth = 5;  // peer completions in the requester's egress queue
  localparam int unsigned FenceTickWidth = 2;  // ticks waited for a completion fence

  // Beats pushed for a host read of length dwords
  function automatic logic [BeatCountWidth-1:0] read_out_beats(logic [LengthWidth-1:0] length);
    return BeatCountWidth'(((LengthWidth + 1)'(length) + (LengthWidth + 1)'(BeatDwords - 1)) >> 3);
  endfunction

  // Completion RAM depth of one channel in beats: the block's share of
  // ports x slots x 512 B, rounded up to whole macro rows. It holds at least
  // one block for every slot of a port and one for each other port, so that a
  // port can have all its reads in flight on one channel.
  function automatic int unsigned ring_beats(build_e build);
    int unsigned total;
    int unsigned share;
    int unsigned least;
    total = build_ports(build) * build_read_slots(build) * (MaxReadBytes / BeatBytes);
    share = (total + build_channels(build) - 1) / build_channels(build);
    least = (build_read_slots(build) + build_ports(build) - 1) * BlockBeats;
    if (share < least) begin
      share = least;
    end
    return ((share + RingMacroDepth - 1) / RingMacroDepth) * RingMacroDepth;
  endfunction

  // SLOT TABLE
  typedef enum logic [2:0] {
    SlotFree    = 3'd0,
    SlotWait    = 3'd1,  // host read waiting for AR issue
    SlotIssued  = 3'd2,  // AR sent, beats landing
    SlotLanded  = 3'd3,  // every beat in the completion RAM
    SlotPushing = 3'd4,  // being read out to the egress queue
    SlotPeer    = 3'd5,  // open peer read
    SlotSyn     = 3'd6,  // closed, synthesized completion pending
    SlotClosing = 3'd7   // peer read closed early, sent count still settling
  } slot_state_e;

  typedef struct packed {
    slot_state_e               state;
    logic                      drop;          // requester flushed
    logic                      rerr;          // R error on an earlier beat
    logic                      expired;       // deadline passed, closure not yet made
    logic [FenceTickWidth-1:0] fence_ticks;   // ticks since expiry while the fence is waited for
    logic [ChanIdxWidth-1:0]   chan;
    logic [RingAddrWidth-1:0]  base;
    logic [BeatCountWidth-1:0] count;         // beats landed
    logic [BlockIdxWidth-1:0]  block;         // completion RAM block
    logic [BeatCountWidth-1:0] beats;
    logic [DwOffsetWidth-1:0]  offset;        // dword of the first byte in its beat
    logic [LengthWidth-1:0]    length;
    pcie_id_t                  requester_id;
    logic [7:0]                tag;
    logic [2:0]                tc;
    logic [2:0]                attr;
    logic [RemainWidth-1:0]    remain;        // bytes not yet accepted
    logic [6:0]                lower_addr;
    logic [RemainWidth-1:0]    unsent;        // bytes not yet sent to the requester
    logic [6:0]                unsent_addr;   // lower address of the first unsent byte
    logic [PeerGenWidth-1:0]   gen;           // allocation count
    logic [PortIdxWidth-1:0]   target;
    logic [TimeoutWidth-1:0]   deadline;
    cpl_status_e               status;
    err_type_e                 err;
    logic                      cancel;        // closed early, queued completions are dropped
    logic [InflightWidth-1:0]  inflight;      // accepted, not yet in the egress queue
    logic [QueuedWidth-1:0]    queued;        // in the egress queue, not yet popped
    logic                      req_queued;    // peer read not yet taken or dropped at its target
    logic                      req_joined;    // peer read in its target's egress queue
    logic                      req_taken;     // started at its target, first beat not yet moved
    logic                      req_sent;      // first beat moved at its target
    logic [1:0]                withdraw;      // cycles the closure at the wait bound is held
    logic [CplPendWidth-1:0]   pending;       // completions received at the target, not yet checked
  } slot_t;

  typedef struct packed {
    logic valid;
    logic held;  // expired, target's queue still holds older completions
    pcie_id_t requester_id;
    logic [7:0] tag;
    logic [PortIdxWidth-1:0] target;
    logic [TimeoutWidth-1:0] deadline;
    logic [RxCplCountWidth-1:0] mark;  // target's commit count at expiry
    logic deferred;  // expired while the read's request still waits at its target
  } quarantine_t;

  // SLOT EVENTS
  typedef struct packed {
    logic                    valid;
    logic [SlotIdxWidth-1:0] slot;
    slot_t                   init;
  } alloc_evt_t;

  typedef struct packed {
    logic                     valid;
    logic [PortIdxWidth-1:0]  port;
    logic [SlotIdxWidth-1:0]  slot;
    logic [RingAddrWidth-1:0] base;
    logic [BlockIdxWidth-1:0] block;
  } issue_evt_t;

  typedef enum logic [1:0] {
    LandMore    = 2'd0,
    LandReady   = 2'd1,
    LandAbort   = 2'd2,
    LandDiscard = 2'd3
  } land_outcome_e;

  typedef struct packed {
    logic                    valid;
    logic [PortIdxWidth-1:0] port;
    logic [SlotIdxWidth-1:0] slot;
    logic                    err;
    land_outcome_e           outcome;
  } land_evt_t;

  typedef struct packed {
    logic                    valid;
    logic [PortIdxWidth-1:0] port;
    logic [SlotIdxWidth-1:0] slot;
    logic                    drop;
  } start_evt_t;

  typedef struct packed {
    logic                    valid;
    logic [PortIdxWidth-1:0] port;
    logic [SlotIdxWidth-1:0] slot;
  } slot_ref_t;

  // Matched peer completion, applied one cycle after its check when the slot
  // still holds the same open read
  typedef struct packed {
    logic                    valid;
    logic [PortIdxWidth-1:0] port;
    logic [SlotIdxWidth-1:0] slot;
    logic [PeerGenWidth-1:0] gen;
    logic                    last;
    logic [RemainWidth-1:0]  remain;
    logic [6:0]              lower_addr;
  } peer_evt_t;

  // Host read waiting for AR issue
  typedef struct packed {
    logic [SlotIdxWidth-1:0]   slot;
    logic [ChanIdxWidth-1:0]   chan;
    logic [AddrWidth-1:5]      line;   // first 32-byte line
    logic [BeatCountWidth-1:0] beats;
  } pending_t;

  typedef struct packed {
    logic [SlotIdxWidth-1:0] slot;
    egr_beat_t               beat;
  } out_beat_t;

  // Staging buffer entries: data beats in RAM, one header per read in flops
  typedef struct packed {
    logic                  sop;
    logic                  eop;
    logic [BeatDwords-1:0] dw_valid;
    logic [DataWidth-1:0]  data;
  } stage_beat_t;

  typedef struct packed {
    logic [SlotIdxWidth-1:0] slot;
    tlp_hdr_t                hdr;
  } stage_hdr_t;

  // HELPERS
  function automatic logic [1:0] first_enabled(logic [3:0] be);
    if (be[0]) return 2'd0;
    if (be[1]) return 2'd1;
    if (be[2]) return 2'd2;
    if (be[3]) return 2'd3;
    return 2'd0;
  endfunction

  // Bit 0 gives index 0 whether or not it is set.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] last_enabled(logic [3:0] be);
    if (be[3]) return 2'd3;
    if (be[2]) return 2'd2;
    if (be[1]) return 2'd1;
    return 2'd0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Byte count of a whole read request from its length and byte enables
  function automatic logic [RemainWidth-1:0] request_bytes(
      logic [LengthWidth-1:0] length, logic [3:0] first_be, logic [3:0] last_be);
    logic [RemainWidth-1:0] dwords;
    dwords = (length == '0) ? RemainWidth'(1024) : RemainWidth'(length);
    if (dwords == RemainWidth'(1)) begin
      if (first_be == 4'b0000) begin
        return RemainWidth'(1);
      end
      return RemainWidth'(last_enabled(
          first_be
      )) - RemainWidth'(first_enabled(
          first_be
      )) + RemainWidth'(1);
    end
    return (dwords << 2) - RemainWidth'(first_enabled(
        first_be
    )) - RemainWidth'(2'd3 - last_enabled(
        last_be
    ));
  endfunction

  // Bytes carried by a completion: the whole length, less the first
  // completion's lead-in below its lower address
  function automatic logic [RemainWidth-1:0] carried_bytes(logic [LengthWidth-1:0] length,
                                                           logic [1:0] lower_addr);
    logic [RemainWidth-1:0] bytes;
    bytes = (length == '0) ? RemainWidth'(4096) : RemainWidth'({length, 2'b00});
    return bytes - RemainWidth'(lower_addr);
  endfunction

  // CplD header for a whole host read; the transmit unit splits it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tlp_hdr_t cpld_header(pcie_id_t completer, slot_t slot);
    tlp_dw0_t dw0;
    tlp_cpl_dw1_t dw1;
    tlp_cpl_dw2_t dw2;
    tlp_hdr_t hdr;
    dw0 = '0;
    dw0.fmt = FmtData3Dw;
    dw0.tlp_type = 5'b01010;
    dw0.tc = slot.tc;
    dw0.attr_ido = slot.attr[2];
    dw0.attr = slot.attr[1:0];
    dw0.length = slot.length;
    dw1 = '0;
    dw1.completer_id = completer;
    dw1.status = CplSc;
    dw1.byte_count = slot.remain[ByteCountWidth-1:0];
    dw2 = '0;
    dw2.requester_id = slot.requester_id;
    dw2.tag = slot.tag;
    dw2.lower_addr = slot.lower_addr;
    hdr = '0;
    hdr[0] = dw0;
    hdr[1] = dw1;
    hdr[2] = dw2;
    return hdr;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
