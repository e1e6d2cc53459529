// CPU read path: AR decode, read transaction table, chunk splitter and the in-order R return.
`include "cal_assert.svh"

module cal_outb_rd
  import cal_pkg::*;
  import cal_outb_pkg::*;
#(
    parameter int unsigned NumPorts = 8,
    parameter int unsigned NumSlots = 32,
    parameter int unsigned CpuIdWidth = 8,
    localparam int unsigned SlotWidth = $clog2(NumSlots),
    localparam int unsigned RamAddrWidth = $clog2(NumSlots * ChunkRows)
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  cal_cfg_t                                        cfg_i,
    input  logic        [    NumPorts-1:0]                  port_normal_i,
    // AR AND R
    input  logic                                            cpu_arvalid_i,
    output logic                                            cpu_arready_o,
    input  logic        [  CpuIdWidth-1:0]                  cpu_arid_i,
    input  axi_ax_t                                         cpu_ar_i,
    output logic                                            cpu_rvalid_o,
    input  logic                                            cpu_rready_i,
    output logic        [  CpuIdWidth-1:0]                  cpu_rid_o,
    output axi_r_t                                          cpu_r_o,
    // ROOT PORT HEADERS
    output logic                                            cfg_req_valid_o,
    output cfgbus_req_t                                     cfg_req_o,
    input  logic                                            cfg_grant_i,
    input  cfgbus_rsp_t                                     cfgbus_rsp_i,
    // PORTS
    output logic        [    NumPorts-1:0]                  rq_push_o,
    output treq_t                                           rq_req_o,
    input  logic        [    NumPorts-1:0]                  rq_full_i,
    input  logic        [    NumPorts-1:0]                  rq_pop_i,
    input  logic        [    NumPorts-1:0][TxnIdxWidth-1:0] rq_pop_txn_i,
    output logic        [      RdTxns-1:0]                  txn_err_o,
    input  logic        [    NumPorts-1:0]                  alloc_valid_i,
    input  logic        [    NumPorts-1:0][  SlotWidth-1:0] alloc_slot_i,
    input  logic        [    NumPorts-1:0][TxnIdxWidth-1:0] alloc_txn_i,
    input  logic        [    NumPorts-1:0][   NumSlots-1:0] slot_done_i,
    input  result_t     [    NumPorts-1:0][   NumSlots-1:0] slot_result_i,
    output logic        [    NumPorts-1:0]                  free_o,
    output logic        [   SlotWidth-1:0]                  free_slot_o,
    output logic        [    NumPorts-1:0]                  ram_re_o,
    output logic        [RamAddrWidth-1:0]                  ram_raddr_o,
    input  logic        [    NumPorts-1:0][  DataWidth-1:0] ram_rdata_i
);

  localparam int unsigned PortSelWidth = (NumPorts > 1) ? $clog2(NumPorts) : 1;

  // The small build reads only the low bits of a port number
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PortSelWidth-1:0] psel(logic [PortIdxWidth-1:0] port);
    return PortSelWidth'(port);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned BeatCountWidth = 9;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutWidth = CpuIdWidth + $bits(axi_r_t);
  localparam int unsigned CountWidth = 32;

  typedef enum logic [1:0] {
    SrcSlot = 2'd0,
    SrcOnes = 2'd1,
    SrcImm  = 2'd2
  } src_e;

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // AR REGISTER AND DECODE
  logic ar_valid_q;
  logic [CpuIdWidth-1:0] ar_id_q;
  axi_ax_t ar_q;
  dec_t dec;
  logic dispatch;
  logic ar_take;

  cal_outb_decode #(
      .NumPorts(NumPorts)
  ) u_decode (
      .cfg_i        (cfg_i),
      .port_normal_i(port_normal_i),
      .ax_i         (ar_q),
      .dec_o        (dec)
  );

  assign cpu_arready_o = active_q && (!ar_valid_q || dispatch);
  assign ar_take = cpu_arvalid_i && cpu_arready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_id_q <= '0;
      ar_q <= '0;
    end else begin
      if (dispatch) begin
        ar_valid_q <= 1'b0;
      end
      if (ar_take) begin
        ar_valid_q <= 1'b1;
        ar_id_q <= cpu_arid_i;
        ar_q <= cpu_ar_i;
      end
    end
  end

  // Byte range of the burst
  logic [AddrWidth-1:0] ar_end;
  always_comb begin
    logic [AddrWidth-1:0] aligned;
    aligned = ar_q.addr & ~((AddrWidth'(1) << ar_q.size) - AddrWidth'(1));
    ar_end  = aligned + ((AddrWidth'(ar_q.len) + AddrWidth'(1)) << ar_q.size) - AddrWidth'(1);
  end

  // TRANSACTION TABLE
  logic [RdTxns-1:0] valid_q, valid_d;
  logic [RdTxns-1:0][CpuIdWidth-1:0] id_q, id_d;
  logic [RdTxns-1:0][PortIdxWidth-1:0] port_q, port_d;
  logic [RdTxns-1:0] imm_q, imm_d;
  logic [RdTxns-1:0] imm_ready_q, imm_ready_d;
  logic [RdTxns-1:0][31:0] imm_data_q, imm_data_d;
  result_t [RdTxns-1:0] imm_result_q, imm_result_d;
  logic [RdTxns-1:0] err_q, err_d;
  logic [RdTxns-1:0] cfg_q, cfg_d;
  logic [RdTxns-1:0][11:0] addr_q, addr_d;
  logic [RdTxns-1:0][2:0] size_q, size_d;
  logic [RdTxns-1:0][BeatCountWidth-1:0] beats_q, beats_d;
  logic [RdTxns-1:0] has_pred_q, has_pred_d;
  logic [RdTxns-1:0][TxnIdxWidth-1:0] pred_q, pred_d;
  logic [RdTxns-1:0] is_tail_q, is_tail_d;
  logic [RdTxns-1:0] next_valid_q, next_valid_d;
  logic [RdTxns-1:0][SlotWidth-1:0] next_slot_q, next_slot_d;
  logic [RdTxns-1:0][SlotWidth-1:0] tail_slot_q, tail_slot_d;
  logic [RdTxns-1:0][PendingWidth-1:0] pending_q, pending_d;
  logic [NumPorts-1:0][NumSlots-1:0][SlotWidth-1:0] link_q, link_d;
  logic [NumPorts-1:0][NumSlots-1:0] has_link_q, has_link_d;

  // Free entry and same-ID predecessor
  logic free_any;
  logic [TxnIdxWidth-1:0] free_idx;
  logic pred_found;
  logic [TxnIdxWidth-1:0] pred_idx;

  always_comb begin
    free_any   = 1'b0;
    free_idx   = '0;
    pred_found = 1'b0;
    pred_idx   = '0;
    for (int t = RdTxns - 1; t >= 0; t--) begin
      if (!valid_q[t]) begin
        free_any = 1'b1;
        free_idx = TxnIdxWidth'(t);
      end
      if (valid_q[t] && is_tail_q[t] && (id_q[t] == ar_id_q)) begin
        pred_found = 1'b1;
        pred_idx   = TxnIdxWidth'(t);
      end
    end
  end

  // SPLITTER
  logic split_active_q;
  logic [TxnIdxWidth-1:0] split_txn_q;
  logic [PortIdxWidth-1:0] split_port_q;
  logic split_cfg_q;
  logic split_type1_q;
  pcie_id_t split_target_q;
  logic [9:0] split_reg_q;
  logic [AddrWidth-1:0] split_cur_q;
  logic [AddrWidth-1:0] split_end_q;
  logic split_push;
  logic split_last;
  logic split_abandon;
  logic split_idle;

  always_comb begin
    logic [AddrWidth-1:0] chunk_hi;
    logic [6:0] hi;
    logic [5:0] length;
    logic [3:0] first_be;
    logic [3:0] last_be;
    pcie_id_t requester;

    chunk_hi = {split_cur_q[AddrWidth-1:ChunkShift], {ChunkShift{1'b1}}};
    split_last = (split_end_q <= chunk_hi);
    hi = split_last ? split_end_q[6:0] : chunk_hi[6:0];
    length = 6'(hi[6:2]) - 6'(split_cur_q[6:2]) + 6'd1;
    first_be = 4'b1111 << split_cur_q[1:0];
    last_be = 4'b1111 >> (2'd3 - hi[1:0]);
    if (length == 6'd1) begin
      first_be = first_be & last_be;
      last_be  = 4'b0000;
    end
    requester = port_id(cfg_i.port[split_port_q].pri_bus, split_port_q);

    rq_req_o = '0;
    rq_req_o.write = 1'b0;
    rq_req_o.cfg = split_cfg_q;
    rq_req_o.txn = split_txn_q;
    if (split_cfg_q) begin
      rq_req_o.hdr = cfg_hdr(1'b0, split_type1_q, requester, split_target_q, split_reg_q, first_be);
      rq_req_o.start_dw = 5'd0;
      rq_req_o.end_dw = 6'd1;
    end else begin
      rq_req_o.hdr = mem_hdr(1'b0, requester, split_cur_q, LengthWidth'(length), first_be, last_be);
      rq_req_o.start_dw = split_cur_q[6:2];
      rq_req_o.end_dw = 6'(hi[6:2]) + 6'd1;
    end
  end

  assign split_abandon = split_active_q && (!port_normal_i[psel(
      split_port_q
  )] || err_q[split_txn_q]);
  assign split_push = split_active_q && !split_abandon && !rq_full_i[psel(split_port_q)];
  assign split_idle = !split_active_q;

  always_comb begin
    rq_push_o = '0;
    rq_push_o[psel(split_port_q)] = split_push;
  end

  // DISPATCH
  logic cfg_pipe1_q;
  logic cfg_pipe2_q;
  logic [TxnIdxWidth-1:0] cfg_txn1_q;
  logic [TxnIdxWidth-1:0] cfg_txn2_q;

  assign cfg_req_valid_o = ar_valid_q && free_any && (dec.kind == DecCfgLocal);
  always_comb begin
    cfg_req_o = '0;
    cfg_req_o.valid = 1'b1;
    cfg_req_o.write = 1'b0;
    cfg_req_o.port = dec.port;
    cfg_req_o.reg_num = dec.reg_num;
    cfg_req_o.be = 4'b1111;
  end

  always_comb begin
    dispatch = 1'b0;
    if (ar_valid_q && free_any) begin
      unique case (dec.kind)
        DecMmio, DecCfgTlp: dispatch = split_idle;
        DecCfgLocal: dispatch = cfg_grant_i;
        default: dispatch = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_active_q <= 1'b0;
      split_txn_q <= '0;
      split_port_q <= '0;
      split_cfg_q <= 1'b0;
      split_type1_q <= 1'b0;
      split_target_q <= '0;
      split_reg_q <= '0;
      split_cur_q <= '0;
      split_end_q <= '0;
      cfg_pipe1_q <= 1'b0;
      cfg_pipe2_q <= 1'b0;
      cfg_txn1_q <= '0;
      cfg_txn2_q <= '0;
    end else begin
      if (split_abandon || (split_push && split_last)) begin
        split_active_q <= 1'b0;
      end else if (split_push) begin
        split_cur_q <= {split_cur_q[AddrWidth-1:ChunkShift] + 1'b1, {ChunkShift{1'b0}}};
      end
      if (dispatch && ((dec.kind == DecMmio) || (dec.kind == DecCfgTlp))) begin
        split_active_q <= 1'b1;
        split_txn_q <= free_idx;
        split_port_q <= dec.port;
        split_cfg_q <= (dec.kind == DecCfgTlp);
        split_type1_q <= dec.cfg_type1;
        split_target_q <= dec.target;
        split_reg_q <= dec.reg_num;
        split_cur_q <= ar_q.addr;
        split_end_q <= ar_end;
      end
      cfg_pipe1_q <= dispatch && (dec.kind == DecCfgLocal);
      cfg_txn1_q  <= free_idx;
      cfg_pipe2_q <= cfg_pipe1_q;
      cfg_txn2_q  <= cfg_txn1_q;
    end
  end

  // R ENGINE
  logic r_busy_q;
  logic [TxnIdxWidth-1:0] r_txn_q;
  logic [PortIdxWidth-1:0] r_port_q;
  src_e r_src_q;
  logic [SlotWidth-1:0] r_slot_q;
  result_t r_result_q;
  logic [31:0] r_imm_data_q;
  logic r_cfg_q;
  logic [11:0] r_addr_q;
  logic [2:0] r_size_q;
  logic [BeatCountWidth-1:0] r_beats_q;
  logic [CpuIdWidth-1:0] r_id_q;

  logic [RdTxns-1:0] src_ready;
  logic [RdTxns-1:0] ready;
  logic pick_valid;
  logic [TxnIdxWidth-1:0] pick_idx;
  logic [TxnIdxWidth-1:0] rr_q;
  logic credit;
  logic beat_issue;
  logic beat_last;
  logic chunk_end;
  logic [11:0] next_addr;
  logic retire;
  logic chunk_retire;

  always_comb begin
    for (int unsigned t = 0; t < RdTxns; t++) begin
      logic splitting;
      splitting = split_active_q && (split_txn_q == TxnIdxWidth'(t));
      if (imm_q[t]) begin
        src_ready[t] = imm_ready_q[t];
      end else if (next_valid_q[t]) begin
        src_ready[t] = slot_done_i[psel(port_q[t])][next_slot_q[t]];
      end else begin
        src_ready[t] = err_q[t] && (pending_q[t] == '0) && !splitting;
      end
      ready[t] = valid_q[t] && !has_pred_q[t] && src_ready[t];
    end
  end

  // Round robin from the entry after the last pick
  always_comb begin
    pick_valid = 1'b0;
    pick_idx   = '0;
    for (int unsigned k = 0; k < RdTxns; k++) begin
      logic [TxnIdxWidth-1:0] t;
      t = rr_q + TxnIdxWidth'(k) + 1'b1;
      if (!pick_valid && ready[t]) begin
        pick_valid = 1'b1;
        pick_idx   = t;
      end
    end
  end

  // Output pipeline
  logic b_valid_q;
  logic [CpuIdWidth-1:0] b_id_q;
  logic [PortIdxWidth-1:0] b_port_q;
  src_e b_src_q;
  result_t b_result_q;
  logic [31:0] b_imm_data_q;
  logic b_last_q;
  logic [$clog2(OutDepth+1)-1:0] out_count;
  logic out_empty;
  logic out_full;
  logic [OutWidth-1:0] out_head;
  axi_r_t b_beat;

  assign credit = (32'(out_count) + 32'(b_valid_q)) < OutDepth;
  assign beat_issue = r_busy_q && credit;
  assign beat_last = (r_beats_q == BeatCountWidth'(1));
  assign next_addr = (r_addr_q & ~((12'd1 << r_size_q) - 12'd1)) + (12'd1 << r_size_q);
  always_comb begin
    chunk_end = beat_last;
    if (r_src_q == SrcSlot) begin
      chunk_end = beat_last || r_cfg_q || (next_addr[11:ChunkShift] != r_addr_q[11:ChunkShift]);
    end
  end
  assign retire = beat_issue && beat_last;
  assign chunk_retire = beat_issue && chunk_end && (r_src_q == SrcSlot);

  always_comb begin
    ram_re_o = '0;
    ram_re_o[psel(r_port_q)] = beat_issue && (r_src_q == SrcSlot);
    ram_raddr_o = {r_slot_q, (r_cfg_q ? 2'd0 : r_addr_q[6:5])};
    free_o = '0;
    free_o[psel(r_port_q)] = chunk_retire;
    free_slot_o = r_slot_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_busy_q <= 1'b0;
      r_txn_q <= '0;
      r_port_q <= '0;
      r_src_q <= SrcOnes;
      r_slot_q <= '0;
      r_result_q <= '0;
      r_imm_data_q <= '0;
      r_cfg_q <= 1'b0;
      r_addr_q <= '0;
      r_size_q <= '0;
      r_beats_q <= '0;
      r_id_q <= '0;
      rr_q <= '0;
      b_valid_q <= 1'b0;
      b_id_q <= '0;
      b_port_q <= '0;
      b_src_q <= SrcOnes;
      b_result_q <= '0;
      b_imm_data_q <= '0;
      b_last_q <= 1'b0;
    end else begin
      b_valid_q <= beat_issue;
      if (beat_issue) begin
        b_id_q <= r_id_q;
        b_port_q <= r_port_q;
        b_src_q <= r_src_q;
        b_result_q <= r_result_q;
        b_imm_data_q <= r_imm_data_q;
        b_last_q <= beat_last;
        r_addr_q <= next_addr;
        r_beats_q <= r_beats_q - 1'b1;
        if (chunk_end) begin
          r_busy_q <= 1'b0;
        end
      end
      if (!r_busy_q && pick_valid) begin
        r_busy_q <= 1'b1;
        rr_q <= pick_idx;
        r_txn_q <= pick_idx;
        r_port_q <= port_q[pick_idx];
        r_slot_q <= next_slot_q[pick_idx];
        r_imm_data_q <= imm_data_q[pick_idx];
        r_cfg_q <= cfg_q[pick_idx];
        r_addr_q <= addr_q[pick_idx];
        r_size_q <= size_q[pick_idx];
        r_beats_q <= beats_q[pick_idx];
        r_id_q <= id_q[pick_idx];
        if (imm_q[pick_idx]) begin
          r_src_q <= SrcImm;
          r_result_q <= imm_result_q[pick_idx];
        end else if (next_valid_q[pick_idx]) begin
          r_src_q <= SrcSlot;
          r_result_q <= slot_result_i[psel(port_q[pick_idx])][next_slot_q[pick_idx]];
        end else begin
          r_src_q <= SrcOnes;
          r_result_q <= '{resp: AxiRespSlvErr, ones: 1'b1};
        end
      end
    end
  end

  always_comb begin
    b_beat.resp = b_result_q.resp;
    b_beat.last = b_last_q;
    if (b_result_q.ones || (b_src_q == SrcOnes)) begin
      b_beat.data = '1;
    end else if (b_src_q == SrcImm) begin
      b_beat.data = {BeatDwords{b_imm_data_q}};
    end else begin
      b_beat.data = ram_rdata_i[psel(b_port_q)];
    end
  end

  cal_fifo #(
      .Width(OutWidth),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (b_valid_q),
      .push_data_i({b_id_q, b_beat}),
      .full_o     (out_full),
      .pop_i      (cpu_rvalid_o && cpu_rready_i),
      .pop_data_o (out_head),
      .empty_o    (out_empty),
      .count_o    (out_count)
  );

  assign cpu_rvalid_o = !out_empty;
  assign {cpu_rid_o, cpu_r_o} = out_head;

  // TABLE UPDATE
  always_comb begin
    valid_d = valid_q;
    id_d = id_q;
    port_d = port_q;
    imm_d = imm_q;
    imm_ready_d = imm_ready_q;
    imm_data_d = imm_data_q;
    imm_result_d = imm_result_q;
    err_d = err_q;
    cfg_d = cfg_q;
    addr_d = addr_q;
    size_d = size_q;
    beats_d = beats_q;
    has_pred_d = has_pred_q;
    pred_d = pred_q;
    is_tail_d = is_tail_q;
    next_valid_d = next_valid_q;
    next_slot_d = next_slot_q;
    tail_slot_d = tail_slot_q;
    pending_d = pending_q;
    link_d = link_q;
    has_link_d = has_link_q;

    // Root port header read data
    if (cfg_pipe2_q) begin
      imm_data_d[cfg_txn2_q]  = cfgbus_rsp_i.rdata;
      imm_ready_d[cfg_txn2_q] = 1'b1;
    end

    for (int unsigned t = 0; t < RdTxns; t++) begin
      logic nv;
      logic [SlotWidth-1:0] ns;
      logic [PortSelWidth-1:0] p;
      p = psel(port_q[t]);

      // A port that leaves normal answers the rest of its reads at once
      if (valid_q[t] && !imm_q[t] && !port_normal_i[p]) begin
        err_d[t] = 1'b1;
      end

      nv = next_valid_q[t];
      ns = next_slot_q[t];
      if (chunk_retire && (r_txn_q == TxnIdxWidth'(t))) begin
        if (has_link_q[p][ns]) begin
          ns = link_q[p][ns];
        end else begin
          nv = 1'b0;
        end
      end
      if (valid_q[t] && alloc_valid_i[p] && (alloc_txn_i[p] == TxnIdxWidth'(t))) begin
        has_link_d[p][alloc_slot_i[p]] = 1'b0;
        if (nv) begin
          link_d[p][tail_slot_q[t]] = alloc_slot_i[p];
          has_link_d[p][tail_slot_q[t]] = 1'b1;
        end else begin
          ns = alloc_slot_i[p];
          nv = 1'b1;
        end
        tail_slot_d[t] = alloc_slot_i[p];
      end
      next_valid_d[t] = nv;
      next_slot_d[t] = ns;

      pending_d[t] = pending_q[t] +
          PendingWidth'(split_push && (split_txn_q == TxnIdxWidth'(t))) -
          PendingWidth'(rq_pop_i[p] && (rq_pop_txn_i[p] == TxnIdxWidth'(t)));

      if (retire && has_pred_q[t] && (pred_q[t] == r_txn_q)) begin
        has_pred_d[t] = 1'b0;
      end
    end

    // Progress of the chunk being returned
    if (beat_issue && chunk_end && !beat_last) begin
      addr_d[r_txn_q]  = next_addr;
      beats_d[r_txn_q] = r_beats_q - 1'b1;
    end
    if (retire) begin
      valid_d[r_txn_q]   = 1'b0;
      is_tail_d[r_txn_q] = 1'b0;
    end

    // New entry
    if (dispatch) begin
      valid_d[free_idx] = 1'b1;
      id_d[free_idx] = ar_id_q;
      port_d[free_idx] = dec.port;
      imm_d[free_idx] = !((dec.kind == DecMmio) || (dec.kind == DecCfgTlp));
      imm_ready_d[free_idx] = (dec.kind != DecCfgLocal);
      imm_data_d[free_idx] = '0;
      unique case (dec.kind)
        DecDecErr: imm_result_d[free_idx] = '{resp: AxiRespDecErr, ones: 1'b1};
        DecSlvErr: imm_result_d[free_idx] = '{resp: AxiRespSlvErr, ones: 1'b1};
        DecMasterAbort: imm_result_d[free_idx] = '{resp: AxiRespOkay, ones: 1'b1};
        default: imm_result_d[free_idx] = '{resp: AxiRespOkay, ones: 1'b0};
      endcase
      err_d[free_idx] = 1'b0;
      cfg_d[free_idx] = (dec.kind == DecCfgTlp);
      addr_d[free_idx] = ar_q.addr[11:0];
      size_d[free_idx] = ar_q.size;
      beats_d[free_idx] = BeatCountWidth'(ar_q.len) + 1'b1;
      has_pred_d[free_idx] = pred_found && !(retire && (r_txn_q == pred_idx));
      pred_d[free_idx] = pred_idx;
      is_tail_d[free_idx] = 1'b1;
      if (pred_found) begin
        is_tail_d[pred_idx] = 1'b0;
      end
      next_valid_d[free_idx] = 1'b0;
      pending_d[free_idx] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      id_q <= '0;
      port_q <= '0;
      imm_q <= '0;
      imm_ready_q <= '0;
      imm_data_q <= '0;
      imm_result_q <= '0;
      err_q <= '0;
      cfg_q <= '0;
      addr_q <= '0;
      size_q <= '0;
      beats_q <= '0;
      has_pred_q <= '0;
      pred_q <= '0;
      is_tail_q <= '0;
      next_valid_q <= '0;
      next_slot_q <= '0;
      tail_slot_q <= '0;
      pending_q <= '0;
      link_q <= '0;
      has_link_q <= '0;
    end else begin
      valid_q <= valid_d;
      id_q <= id_d;
      port_q <= port_d;
      imm_q <= imm_d;
      imm_ready_q <= imm_ready_d;
      imm_data_q <= imm_data_d;
      imm_result_q <= imm_result_d;
      err_q <= err_d;
      cfg_q <= cfg_d;
      addr_q <= addr_d;
      size_q <= size_d;
      beats_q <= beats_d;
      has_pred_q <= has_pred_d;
      pred_q <= pred_d;
      is_tail_q <= is_tail_d;
      next_valid_q <= next_valid_d;
      next_slot_q <= next_slot_d;
      tail_slot_q <= tail_slot_d;
      pending_q <= pending_d;
      link_q <= link_d;
      has_link_q <= has_link_d;
    end
  end

  assign txn_err_o = err_q;

  // RESPONSE ACCOUNTING
  // Every accepted AR is in the register, in the table or in the output pipeline
  // as its last beat, and leaves with exactly one last R beat.
  logic [CountWidth-1:0] accepted_q;
  logic [CountWidth-1:0] answered_q;
  logic [CountWidth-1:0] lasts_in_flight_q;
  logic [CountWidth-1:0] table_count;

  always_comb begin
    table_count = '0;
    for (int unsigned t = 0; t < RdTxns; t++) begin
      table_count = table_count + CountWidth'(valid_q[t]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      answered_q <= '0;
      lasts_in_flight_q <= '0;
    end else begin
      accepted_q <= accepted_q + CountWidth'(ar_take);
      answered_q <= answered_q + CountWidth'(cpu_rvalid_o && cpu_rready_i && cpu_r_o.last);
      lasts_in_flight_q <= lasts_in_flight_q + CountWidth'(retire) -
          CountWidth'(cpu_rvalid_o && cpu_rready_i && cpu_r_o.last);
    end
  end

  // ASSERTIONS
  `CAL_ASSERT_HANDSHAKE(rd_ar_handshake, cpu_arvalid_i, cpu_arready_o, {cpu_arid_i, cpu_ar_i})
  `CAL_ASSERT_HANDSHAKE(rd_r_handshake, cpu_rvalid_o, cpu_rready_i, {cpu_rid_o, cpu_r_o})
  `CAL_ASSERT(
      rd_no_lost_response,
      (accepted_q - answered_q) == (table_count + CountWidth'(ar_valid_q) + lasts_in_flight_q))
  `CAL_ASSERT(rd_retire_valid, retire |-> valid_q[r_txn_q])
  `CAL_ASSERT(rd_out_no_overflow, !(b_valid_q && out_full))
  `CAL_ASSERT(rd_split_push_space, split_push |-> !rq_full_i[psel(split_port_q)])
  `CAL_ASSERT(rd_pending_no_wrap, !(pending_q[split_txn_q] == '1 && split_push))
  `CAL_COVER(rd_cover_err_chunk, beat_issue && (r_src_q == SrcOnes))

endmodule
