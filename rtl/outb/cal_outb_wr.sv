// CPU write path: AW decode, write transaction table, W routing and the in-order B return.
`include "cal_assert.svh"

module cal_outb_wr
  import cal_pkg::*;
  import cal_outb_pkg::*;
#(
    parameter int unsigned NumPorts = 8,
    parameter int unsigned CpuIdWidth = 8,
    parameter int unsigned PortWrites = 34,
    localparam int unsigned WrTxns = wr_txns(NumPorts, PortWrites)
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  cal_cfg_t                                      cfg_i,
    input  logic        [   NumPorts-1:0]                 port_normal_i,
    // AW, W AND B
    input  logic                                          cpu_awvalid_i,
    output logic                                          cpu_awready_o,
    input  logic        [ CpuIdWidth-1:0]                 cpu_awid_i,
    input  axi_ax_t                                       cpu_aw_i,
    input  logic                                          cpu_wvalid_i,
    output logic                                          cpu_wready_o,
    input  axi_w_t                                        cpu_w_i,
    output logic                                          cpu_bvalid_o,
    input  logic                                          cpu_bready_i,
    output logic        [ CpuIdWidth-1:0]                 cpu_bid_o,
    output axi_resp_e                                     cpu_bresp_o,
    // ROOT PORT HEADERS
    output logic                                          cfg_req_valid_o,
    output cfgbus_req_t                                   cfg_req_o,
    input  logic                                          cfg_grant_i,
    // CONFIGURATION WRITES TO PORTS
    output logic        [   NumPorts-1:0]                 cw_push_o,
    output treq_t                                         cw_req_o,
    output logic        [ AheadWidth-1:0]                 cw_ahead_o,
    input  logic        [   NumPorts-1:0]                 cw_full_i,
    input  logic        [   NumPorts-1:0]                 cw_pop_i,
    input  logic                                          wdone_valid_i,
    input  logic        [TxnIdxWidth-1:0]                 wdone_txn_i,
    input  axi_resp_e                                     wdone_resp_i,
    // POSTED TLPS
    output logic                                          push_valid_o,
    output egr_beat_t                                     push_o,
    input  logic                                          push_ready_i,
    input  logic                                          posted_sent_i,
    input  logic                                          posted_start_sent_i,
    input  logic                                          posted_bounce_i,
    output logic                                          posted_other_o,
    // ORDER BEHIND POSTED WRITES
    output logic        [   NumPorts-1:0]                 posted_done_o,
    output logic        [   NumPorts-1:0][AheadWidth-1:0] rd_ahead_o
);

  localparam int unsigned PortSelWidth = (NumPorts > 1) ? $clog2(NumPorts) : 1;

  // The small build reads only the low bits of a port number
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PortSelWidth-1:0] psel(logic [PortIdxWidth-1:0] port);
    return PortSelWidth'(port);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned TxnSelWidth = $clog2(WrTxns);

  // The small build reads only the low bits of a transaction index
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [TxnSelWidth-1:0] tsel(logic [TxnIdxWidth-1:0] txn);
    return TxnSelWidth'(txn);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned CmdDepth = 2;
  localparam int unsigned CountWidth = 32;

  typedef struct packed {
    logic [TxnIdxWidth-1:0] txn;
    dec_t                   dec;
    logic [AddrWidth-1:0]   addr;
    logic [2:0]             size;
  } wcmd_t;

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // AW REGISTER AND DECODE
  logic aw_valid_q;
  logic [CpuIdWidth-1:0] aw_id_q;
  axi_ax_t aw_q;
  dec_t dec;
  dec_t dec_now;
  dec_t dec_held_q;
  logic aw_fresh_q;
  logic dispatch;
  logic aw_take;
  logic cmd_full;

  cal_outb_decode #(
      .NumPorts(NumPorts)
  ) u_decode (
      .cfg_i        (cfg_i),
      .port_normal_i(port_normal_i),
      .ax_i         (aw_q),
      .dec_o        (dec_now)
  );

  // A write waiting in the AW register keeps its first decode. Reads accepted behind it have
  // already counted it against that port.
  assign dec = aw_fresh_q ? dec_now : dec_held_q;

  assign cpu_awready_o = active_q && (!aw_valid_q || dispatch);
  assign aw_take = cpu_awvalid_i && cpu_awready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_id_q <= '0;
      aw_q <= '0;
      aw_fresh_q <= 1'b0;
      dec_held_q <= '0;
    end else begin
      aw_fresh_q <= aw_take;
      if (aw_fresh_q) begin
        dec_held_q <= dec_now;
      end
      if (dispatch) begin
        aw_valid_q <= 1'b0;
      end
      if (aw_take) begin
        aw_valid_q <= 1'b1;
        aw_id_q <= cpu_awid_i;
        aw_q <= cpu_aw_i;
      end
    end
  end

  // TRANSACTION TABLE
  localparam int unsigned LiveWidth = $clog2(PortWrites + 1);
  localparam int unsigned OtherWidth = $clog2(WrOther + 1);
  localparam int unsigned ReserveWidth = $clog2(CfgWrDepth + 1);

  logic [WrTxns-1:0] valid_q, valid_d;
  logic [WrTxns-1:0][CpuIdWidth-1:0] id_q, id_d;
  logic [WrTxns-1:0] done_q, done_d;
  axi_resp_e [WrTxns-1:0] resp_q, resp_d;
  logic [WrTxns-1:0] tagged_q, tagged_d;
  logic [WrTxns-1:0][PortIdxWidth-1:0] port_q, port_d;
  logic [WrTxns-1:0] has_pred;

  logic free_any;
  logic [TxnIdxWidth-1:0] free_idx;
  logic [TxnSelWidth-1:0] free_sel;

  cal_outb_pick #(
      .NumReqs   (WrTxns),
      .RoundRobin(1'b0)
  ) u_free_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (~valid_q),
      .take_i (dispatch),
      .valid_o(free_any),
      .idx_o  (free_sel)
  );

  assign free_idx = TxnIdxWidth'(free_sel);

  // Configuration writes to a port count against that port only: room in its queue is
  // reserved at AW, so W never waits for it.
  logic [NumPorts-1:0][LiveWidth-1:0] port_live_q;
  logic [NumPorts-1:0][ReserveWidth-1:0] reserved_q;
  logic [OtherWidth-1:0] other_live_q;
  logic new_tagged;
  logic [PortSelWidth-1:0] new_port;
  logic room;

  assign new_tagged = (dec.kind == DecCfgTlp);
  assign new_port = psel(dec.port);
  assign room = new_tagged ?
      ((port_live_q[new_port] != LiveWidth'(PortWrites)) &&
       (reserved_q[new_port] != ReserveWidth'(CfgWrDepth))) :
      (other_live_q != OtherWidth'(WrOther));

  assign dispatch = aw_valid_q && free_any && room && !cmd_full;

  // WRITE COMMANDS
  wcmd_t cmd_new;
  wcmd_t cmd;
  logic cmd_empty;
  logic cmd_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(CmdDepth+1)-1:0] cmd_count;  // occupancy is not needed
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    cmd_new.txn  = free_idx;
    cmd_new.dec  = dec;
    cmd_new.addr = aw_q.addr;
    cmd_new.size = aw_q.size;
  end

  cal_fifo #(
      .Width($bits(wcmd_t)),
      .Depth(CmdDepth)
  ) u_cmd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (dispatch),
      .push_data_i(cmd_new),
      .full_o     (cmd_full),
      .pop_i      (cmd_pop),
      .pop_data_o (cmd),
      .empty_o    (cmd_empty),
      .count_o    (cmd_count)
  );

  // W BEATS
  logic w_first_q;
  logic [AddrWidth-1:0] w_addr_q;
  logic [AddrWidth-1:0] beat_addr;
  logic [AddrWidth-1:0] beat_aligned;
  logic [StrbWidth-1:0] lane_mask;
  logic w_take;
  logic is_mmio;
  logic seg_ready;
  logic [2:0] cfg_lane;
  logic [31:0] cfg_wdata;
  logic [3:0] cfg_be;
  logic resource_ok;
  logic wcon_done;
  axi_resp_e wcon_resp;

  assign beat_addr = w_first_q ? cmd.addr : w_addr_q;
  assign beat_aligned = beat_addr & ~((AddrWidth'(1) << cmd.size) - AddrWidth'(1));

  always_comb begin
    logic [5:0] lo;
    logic [5:0] hi;
    lo = 6'(beat_addr[4:0]);
    hi = 6'(beat_aligned[4:0]) + (6'd1 << cmd.size);
    for (int unsigned b = 0; b < StrbWidth; b++) begin
      lane_mask[b] = (6'(b) >= lo) && (6'(b) < hi);
    end
  end

  assign is_mmio = (cmd.dec.kind == DecMmio);
  assign cfg_lane = cmd.addr[4:2];
  assign cfg_wdata = cpu_w_i.data[32*cfg_lane+:32];
  assign cfg_be = cpu_w_i.strb[4*cfg_lane+:4];

  // A configuration write to a root port header leaves the W channel once the header bus takes it.
  always_comb begin
    resource_ok = 1'b1;
    if (cpu_w_i.last) begin
      if (cmd.dec.kind == DecCfgLocal) begin
        resource_ok = cfg_grant_i;
      end
    end
  end

  assign cpu_wready_o = active_q && !cmd_empty && (is_mmio ? seg_ready : resource_ok);
  assign w_take = cpu_wvalid_i && cpu_wready_o;
  assign cmd_pop = w_take && cpu_w_i.last;

  assign cfg_req_valid_o = cpu_wvalid_i && !cmd_empty && cpu_w_i.last &&
      (cmd.dec.kind == DecCfgLocal);
  always_comb begin
    cfg_req_o = '0;
    cfg_req_o.valid = 1'b1;
    cfg_req_o.write = 1'b1;
    cfg_req_o.port = cmd.dec.port;
    cfg_req_o.reg_num = cmd.dec.reg_num;
    cfg_req_o.wdata = cfg_wdata;
    cfg_req_o.be = cfg_be;
  end

  always_comb begin
    cw_req_o = '0;
    cw_req_o.write = 1'b1;
    cw_req_o.cfg = 1'b1;
    cw_req_o.txn = cmd.txn;
    cw_req_o.hdr = cfg_hdr(
      1'b1,
      cmd.dec.cfg_type1,
      port_id(
        cfg_i.port[cmd.dec.port].pri_bus, cmd.dec.port
      ),
      cmd.dec.target,
      cmd.dec.reg_num,
      cfg_be
    );
    cw_req_o.wdata = cfg_wdata;
    cw_req_o.start_dw = 5'd0;
    cw_req_o.end_dw = 6'd1;
    cw_push_o = '0;
    cw_push_o[psel(cmd.dec.port)] = w_take && cpu_w_i.last && (cmd.dec.kind == DecCfgTlp) &&
        port_normal_i[psel(cmd.dec.port)];
  end

  always_comb begin
    wcon_done = w_take && cpu_w_i.last && !is_mmio &&
        !((cmd.dec.kind == DecCfgTlp) && port_normal_i[psel(cmd.dec.port)]);
    unique case (cmd.dec.kind)
      DecDecErr: wcon_resp = AxiRespDecErr;
      DecSlvErr, DecCfgTlp: wcon_resp = AxiRespSlvErr;
      default: wcon_resp = AxiRespOkay;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_first_q <= 1'b1;
      w_addr_q  <= '0;
    end else if (w_take) begin
      w_first_q <= cpu_w_i.last;
      w_addr_q  <= beat_aligned + (AddrWidth'(1) << cmd.size);
    end
  end

  // POSTED TLPS
  logic seg_done_valid;
  logic [TxnIdxWidth-1:0] seg_done_txn;
  axi_resp_e seg_done_resp;
  logic [PortIdxWidth-1:0] seg_done_port;
  logic seg_done_held;

  cal_outb_wseg #(
      .NumPorts(NumPorts)
  ) u_wseg (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .port_normal_i (port_normal_i),
      .beat_valid_i  (cpu_wvalid_i && !cmd_empty && is_mmio),
      .beat_ready_o  (seg_ready),
      .beat_data_i   (cpu_w_i.data),
      .beat_strb_i   (cpu_w_i.strb & lane_mask),
      .beat_row_i    (beat_addr[AddrWidth-1:5]),
      .beat_last_i   (cpu_w_i.last),
      .beat_narrow_i (cmd.size != 3'd5),
      .beat_txn_i    (cmd.txn),
      .beat_port_i   (cmd.dec.port),
      .push_valid_o  (push_valid_o),
      .push_o        (push_o),
      .push_ready_i  (push_ready_i),
      .done_valid_o  (seg_done_valid),
      .done_txn_o    (seg_done_txn),
      .done_resp_o   (seg_done_resp),
      .done_port_o   (seg_done_port),
      .done_held_o   (seg_done_held),
      .start_sent_i  (posted_start_sent_i),
      .start_bounce_i(posted_bounce_i),
      .push_other_o  (posted_other_o)
  );

  // ORDER BEHIND POSTED WRITES
  logic [NumPorts-1:0][AheadWidth-1:0] cw_ahead;

  cal_outb_porder #(
      .NumPorts(NumPorts)
  ) u_porder (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .aw_posted_i      (aw_valid_q && (dec.kind == DecMmio)),
      .aw_port_i        (dec.port),
      .dispatch_i       (dispatch && (dec.kind == DecMmio)),
      .dispatch_port_i  (dec.port),
      .first_beat_i     (w_take && w_first_q && is_mmio),
      .first_beat_port_i(cmd.dec.port),
      .done_i           (seg_done_valid),
      .done_port_i      (seg_done_port),
      .done_o           (posted_done_o),
      .rd_ahead_o       (rd_ahead_o),
      .cw_ahead_o       (cw_ahead)
  );

  assign cw_ahead_o = cw_ahead[psel(cmd.dec.port)];

  // A write whose last TLP of several beats entered the push register is done once that TLP
  // leaves it. A one-beat TLP is done as it leaves.
  logic seg_beat_done;
  logic held_valid_q;
  logic [TxnIdxWidth-1:0] held_txn_q;
  axi_resp_e held_resp_q;

  assign seg_beat_done = seg_done_valid && seg_done_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_txn_q   <= '0;
      held_resp_q  <= AxiRespOkay;
    end else begin
      if (posted_sent_i) begin
        held_valid_q <= 1'b0;
      end
      if (seg_beat_done) begin
        held_valid_q <= 1'b1;
        held_txn_q   <= seg_done_txn;
        held_resp_q  <= seg_done_resp;
      end
    end
  end

  // B RETURN
  // The pick works on registered group requests, and the output queue takes a B without
  // waiting for BREADY, so neither the pick nor the table sees BREADY.
  localparam int unsigned BOutDepth = 2;

  typedef struct packed {
    logic [CpuIdWidth-1:0] id;
    axi_resp_e             resp;
  } b_item_t;

  logic [WrTxns-1:0] ready;
  logic pick_valid;
  logic [TxnSelWidth-1:0] pick_sel;
  logic [TxnIdxWidth-1:0] pick_idx;
  logic b_load;
  logic b_full;
  logic b_empty;
  b_item_t b_new;
  b_item_t b_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(BOutDepth+1)-1:0] b_count;  // only the assertions read it
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned t = 0; t < WrTxns; t++) begin
      ready[t] = valid_q[t] && done_q[t] && !has_pred[t];
    end
  end

  cal_outb_pick #(
      .NumReqs   (WrTxns),
      .RoundRobin(1'b1)
  ) u_b_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ready),
      .take_i (b_load),
      .valid_o(pick_valid),
      .idx_o  (pick_sel)
  );

  assign pick_idx = TxnIdxWidth'(pick_sel);
  assign b_load = pick_valid && !b_full;
  assign b_new.id = id_q[pick_sel];
  assign b_new.resp = resp_q[pick_sel];

  cal_fifo #(
      .Width($bits(b_item_t)),
      .Depth(BOutDepth)
  ) u_b_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (b_load),
      .push_data_i(b_new),
      .full_o     (b_full),
      .pop_i      (cpu_bvalid_o && cpu_bready_i),
      .pop_data_o (b_head),
      .empty_o    (b_empty),
      .count_o    (b_count)
  );

  assign cpu_bvalid_o = !b_empty;
  assign cpu_bid_o = b_head.id;
  assign cpu_bresp_o = b_head.resp;

  // The same-ID links and the budgets see an answered write a cycle after its B is queued.
  logic retire_q;
  logic [TxnIdxWidth-1:0] retire_idx_q;
  logic [CpuIdWidth-1:0] retire_id_q;
  logic retire_tagged_q;
  logic [PortSelWidth-1:0] retire_port_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_q <= 1'b0;
      retire_idx_q <= '0;
      retire_id_q <= '0;
      retire_tagged_q <= 1'b0;
      retire_port_q <= '0;
    end else begin
      retire_q <= b_load;
      if (b_load) begin
        retire_idx_q <= pick_idx;
        retire_id_q <= b_new.id;
        retire_tagged_q <= tagged_q[pick_sel];
        retire_port_q <= psel(port_q[pick_sel]);
      end
    end
  end

  // TABLE UPDATE
  always_comb begin
    valid_d = valid_q;
    id_d = id_q;
    done_d = done_q;
    resp_d = resp_q;
    tagged_d = tagged_q;
    port_d = port_q;

    if (wcon_done) begin
      done_d[tsel(cmd.txn)] = 1'b1;
      resp_d[tsel(cmd.txn)] = wcon_resp;
    end
    if (seg_done_valid && !seg_beat_done) begin
      done_d[tsel(seg_done_txn)] = 1'b1;
      resp_d[tsel(seg_done_txn)] = seg_done_resp;
    end
    if (held_valid_q && posted_sent_i) begin
      done_d[tsel(held_txn_q)] = 1'b1;
      resp_d[tsel(held_txn_q)] = held_resp_q;
    end
    if (wdone_valid_i) begin
      done_d[tsel(wdone_txn_i)] = 1'b1;
      resp_d[tsel(wdone_txn_i)] = wdone_resp_i;
    end

    if (b_load) begin
      valid_d[pick_sel] = 1'b0;
    end

    if (dispatch) begin
      valid_d[tsel(free_idx)] = 1'b1;
      id_d[tsel(free_idx)] = aw_id_q;
      done_d[tsel(free_idx)] = 1'b0;
      resp_d[tsel(free_idx)] = AxiRespOkay;
      tagged_d[tsel(free_idx)] = new_tagged;
      port_d[tsel(free_idx)] = dec.port;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      id_q <= '0;
      done_q <= '0;
      resp_q <= '{default: AxiRespOkay};
      tagged_q <= '0;
      port_q <= '0;
    end else begin
      valid_q <= valid_d;
      id_q <= id_d;
      done_q <= done_d;
      resp_q <= resp_d;
      tagged_q <= tagged_d;
      port_q <= port_d;
    end
  end

  // Budgets
  // A configuration write whose port left normal before its W is answered without a TLP.
  logic [PortSelWidth-1:0] cmd_port;
  logic cfg_dropped;

  assign cmd_port = psel(cmd.dec.port);
  assign cfg_dropped = cmd_pop && (cmd.dec.kind == DecCfgTlp) && !port_normal_i[cmd_port];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_live_q  <= '0;
      reserved_q   <= '0;
      other_live_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        logic add;
        logic remove;
        logic release_place;
        add = dispatch && new_tagged && (new_port == PortSelWidth'(p));
        remove = retire_q && retire_tagged_q && (retire_port_q == PortSelWidth'(p));
        release_place = cw_pop_i[p] || (cfg_dropped && (cmd_port == PortSelWidth'(p)));
        port_live_q[p] <= port_live_q[p] + LiveWidth'(add) - LiveWidth'(remove);
        reserved_q[p]  <= reserved_q[p] + ReserveWidth'(add) - ReserveWidth'(release_place);
      end
      other_live_q <= other_live_q + OtherWidth'(dispatch && !new_tagged) -
          OtherWidth'(retire_q && !retire_tagged_q);
    end
  end

  // SAME-ID ORDER
  cal_outb_idorder #(
      .NumTxns (WrTxns),
      .IdWidth (CpuIdWidth),
      .IdxWidth(TxnIdxWidth)
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alloc_i     (dispatch),
      .alloc_id_i  (aw_id_q),
      .alloc_idx_i (free_idx),
      .retire_i    (retire_q),
      .retire_id_i (retire_id_q),
      .retire_idx_i(retire_idx_q),
      .has_pred_o  (has_pred)
  );

  // RESPONSE ACCOUNTING
  logic [CountWidth-1:0] accepted_q;
  logic [CountWidth-1:0] answered_q;
  logic [CountWidth-1:0] table_count;

  always_comb begin
    table_count = '0;
    for (int unsigned t = 0; t < WrTxns; t++) begin
      table_count = table_count + CountWidth'(valid_q[t]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      answered_q <= '0;
    end else begin
      accepted_q <= accepted_q + CountWidth'(aw_take);
      answered_q <= answered_q + CountWidth'(cpu_bvalid_o && cpu_bready_i);
    end
  end

  // ASSERTIONS
  `CAL_ASSERT_HANDSHAKE(wr_aw_handshake, cpu_awvalid_i, cpu_awready_o, {cpu_awid_i, cpu_aw_i})
  `CAL_ASSERT_HANDSHAKE(wr_w_handshake, cpu_wvalid_i, cpu_wready_o, cpu_w_i)
  `CAL_ASSERT_HANDSHAKE(wr_b_handshake, cpu_bvalid_o, cpu_bready_i, {cpu_bid_o, cpu_bresp_o})
  `CAL_ASSERT(
      wr_no_lost_response,
      (accepted_q - answered_q) == (table_count + CountWidth'(aw_valid_q) + CountWidth'(b_count)))
  `CAL_ASSERT(wr_done_once_con, wcon_done |-> valid_q[tsel(cmd.txn)] && !done_q[tsel(cmd.txn)])
  `CAL_ASSERT(wr_done_once_seg, seg_done_valid |-> valid_q[tsel(seg_done_txn)] && !done_q[tsel(
                                seg_done_txn)])
  `CAL_ASSERT(wr_done_once_port, wdone_valid_i |-> valid_q[tsel(wdone_txn_i)] && !done_q[tsel(
                                 wdone_txn_i)])
  `CAL_ASSERT(wr_b_answerable,
              b_load |-> valid_q[pick_sel] && done_q[pick_sel] && !has_pred[pick_sel])
  `CAL_ASSERT(wr_retired_left, retire_q |-> !valid_q[tsel(retire_idx_q)])
  `CAL_ASSERT(wr_held_one, seg_beat_done |-> !held_valid_q || posted_sent_i)
  `CAL_ASSERT(wr_table_never_full, (aw_valid_q && room) |-> free_any)
  `CAL_ASSERT(wr_cw_reserved, (cw_push_o != '0) |-> !cw_full_i[psel(cmd.dec.port)])

endmodule
