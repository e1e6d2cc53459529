// Types and helpers shared by the CPU path's submodules.
package cal_outb_pkg;
  import cal_pkg::*;

  // SIZES
  localparam int unsigned QueueDepth = 4;  // AXI reads of a port waiting for tags
  localparam int unsigned CfgWrDepth = 2;
  localparam int unsigned ImmTxns = 16;  // reads answered without a TLP
  localparam int unsigned WrOther = 32;  // writes that hold no tag
  localparam int unsigned TxnIdxWidth = 9;
  localparam int unsigned LocalIdxWidth = 6;
  localparam int unsigned SlotFieldWidth = 5;
  localparam int unsigned TickWidth = TimeoutWidth + 1;
  localparam int unsigned ChunkShift = 7;
  localparam int unsigned ChunkRows = 4;
  localparam int unsigned RingRows = 16;
  localparam int unsigned RingPtrWidth = 5;
  localparam int unsigned BeatCountWidth = 9;
  localparam int unsigned AheadWidth = $clog2(WrOther + 2);  // posted writes of a port ahead

  // Reads of one port that may be accepted and not yet answered
  function automatic int unsigned port_rd_txns(int unsigned tags);
    return tags + QueueDepth;
  endfunction

  function automatic int unsigned rd_txns(int unsigned ports, int unsigned port_txns);
    return ports * port_txns + ImmTxns;
  endfunction

  // Configuration writes of one port that may be accepted and not yet answered
  function automatic int unsigned port_cfg_writes(int unsigned tags);
    return tags + CfgWrDepth;
  endfunction

  function automatic int unsigned wr_txns(int unsigned ports, int unsigned port_writes);
    return ports * port_writes + WrOther;
  endfunction

  // A posted write of a port done in this cycle is one of those ahead, when any are
  function automatic logic [AheadWidth-1:0] ahead_after(logic [AheadWidth-1:0] ahead,
                                                        logic posted_done);
    return (posted_done && (ahead != '0)) ? ahead - 1'b1 : ahead;
  endfunction

  // ADDRESS DECODE
  typedef enum logic [2:0] {
    DecDecErr      = 3'd0,
    DecSlvErr      = 3'd1,
    DecMmio        = 3'd2,
    DecCfgLocal    = 3'd3,
    DecMasterAbort = 3'd4,
    DecCfgTlp      = 3'd5
  } dec_kind_e;

  typedef struct packed {
    dec_kind_e               kind;
    logic [PortIdxWidth-1:0] port;
    logic                    cfg_type1;
    pcie_id_t                target;     // completer of a configuration TLP
    logic [9:0]              reg_num;
  } dec_t;

  // TAGGED REQUESTS
  // hdr has a zero tag; the port inserts the tag value when it issues the request.
  typedef struct packed {
    logic                   write;
    logic                   cfg;
    logic [TxnIdxWidth-1:0] txn;
    tlp_hdr_t               hdr;
    logic [31:0]            wdata;
    logic [4:0]             start_dw;  // first dword within the 128-byte chunk
    logic [5:0]             end_dw;    // one past the last dword
  } treq_t;

  // A tagged request that the push register handed back, kept beside its port
  typedef struct packed {
    tlp_hdr_t                  hdr;    // tag value inserted
    logic                      write;
    logic [31:0]               wdata;
    logic [SlotFieldWidth-1:0] slot;
  } parked_t;

  typedef struct packed {
    axi_resp_e resp;
    logic      ones;  // data replaced by all ones
  } result_t;

  // An AXI read handed to a port
  typedef struct packed {
    logic                      cfg;
    logic                      cfg_type1;
    pcie_id_t                  target;
    logic [9:0]                reg_num;
    logic [AddrWidth-1:0]      addr;
    logic [AddrWidth-1:0]      last;       // last byte of the burst
    logic [2:0]                size;
    logic [BeatCountWidth-1:0] beats;
  } cpu_rd_t;

  // A read ready to return its next chunk on R
  typedef struct packed {
    logic [TxnIdxWidth-1:0]    txn;
    logic [LocalIdxWidth-1:0]  local_idx;
    logic                      cfg;
    logic [11:0]               addr;
    logic [2:0]                size;
    logic [BeatCountWidth-1:0] beats;
    logic                      from_slot;
    logic [SlotFieldWidth-1:0] slot;
    result_t                   result;
  } r_offer_t;

  // Progress of the chunk returned on R
  typedef struct packed {
    logic                      valid;
    logic [LocalIdxWidth-1:0]  local_idx;
    logic                      last;       // the read is answered
    logic                      from_slot;
    logic [SlotFieldWidth-1:0] slot;
    logic [11:0]               addr;
    logic [BeatCountWidth-1:0] beats;
  } r_done_t;

  // Header dword 0 of a request
  function automatic logic [31:0] req_dw0(tlp_fmt_type_e fmt_type, logic [LengthWidth-1:0] length);
    tlp_dw0_t dw0;
    dw0 = '0;
    dw0.fmt = tlp_fmt_e'(fmt_type[7:5]);
    dw0.tlp_type = fmt_type[4:0];
    dw0.length = length;
    return dw0;
  endfunction

  function automatic logic [31:0] req_dw1(pcie_id_t requester, logic [3:0] last_be,
                                          logic [3:0] first_be);
    tlp_req_dw1_t dw1;
    dw1.requester_id = requester;
    dw1.tag = '0;
    dw1.last_be = last_be;
    dw1.first_be = first_be;
    return dw1;
  endfunction

  // Memory request header, 4 DW only where the address needs it
  // The address is dword aligned in the header, so addr[1:0] is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tlp_hdr_t mem_hdr(logic write, pcie_id_t requester, logic [AddrWidth-1:0] addr,
                                       logic [LengthWidth-1:0] length, logic [3:0] first_be,
                                       logic [3:0] last_be);
    tlp_hdr_t hdr;
    logic wide;
    wide = (addr[AddrWidth-1:32] != '0);
    hdr  = '0;
    if (write) begin
      hdr[0] = req_dw0(wide ? TlpMemWr64 : TlpMemWr32, length);
    end else begin
      hdr[0] = req_dw0(wide ? TlpMemRd64 : TlpMemRd32, length);
    end
    hdr[1] = req_dw1(requester, last_be, first_be);
    if (wide) begin
      hdr[2] = 32'(addr[AddrWidth-1:32]);
      hdr[3] = {addr[31:2], 2'b00};
    end else begin
      hdr[2] = {addr[31:2], 2'b00};
    end
    return hdr;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic tlp_hdr_t cfg_hdr(logic write, logic type1, pcie_id_t requester,
                                       pcie_id_t target, logic [9:0] reg_num, logic [3:0] first_be);
    tlp_hdr_t hdr;
    tlp_cfg_dw2_t dw2;
    tlp_fmt_type_e fmt_type;
    if (write) begin
      fmt_type = type1 ? TlpCfgWr1 : TlpCfgWr0;
    end else begin
      fmt_type = type1 ? TlpCfgRd1 : TlpCfgRd0;
    end
    dw2 = '0;
    dw2.completer_id = target;
    dw2.ext_reg = reg_num[9:6];
    dw2.reg_num = reg_num[5:0];
    hdr = '0;
    hdr[0] = req_dw0(fmt_type, LengthWidth'(1));
    hdr[1] = req_dw1(requester, 4'b0000, first_be);
    hdr[2] = dw2;
    return hdr;
  endfunction

  // Root port's own requester ID
  function automatic pcie_id_t port_id(logic [7:0] pri_bus, logic [PortIdxWidth-1:0] port);
    pcie_id_t id;
    id.bus  = pri_bus;
    id.dev  = 5'(port);
    id.func = 3'd0;
    return id;
  endfunction

endpackage
