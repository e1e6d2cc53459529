// Unit test of the host read unit against memory models and a testbench model of its completions.

module tb_drd;
  import cal_pkg::*;

  localparam build_e Build = BuildLarge;
  localparam int unsigned NumPorts = build_ports(Build);
  localparam int unsigned NumChannels = build_channels(Build);
  localparam int unsigned NumSlots = build_read_slots(Build);
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned TickPeriod = 10;
  localparam int unsigned TimeoutTicks = 30;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned ErrorAddrBit = 40;  // the read gets an R error
  localparam int unsigned ErrorEveryBit = 41;  // on every beat, not only one
  localparam int unsigned ErrorDecBit = 42;  // DECERR instead of SLVERR

  // CLOCK, RESET, WATCHDOG
  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog: test still running after %0d cycles", cycle);
      $fatal(1, "tb_drd watchdog");
    end
  end

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors >= MaxErrors) begin
      $fatal(1, "tb_drd: too many errors");
    end
  endtask

  // RANDOM SOURCE
  // xorshift64 keeps the stimulus identical in every simulator for a seed.
  logic [63:0] rng_state;

  function automatic logic [63:0] next_random();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  function automatic int unsigned urand(int unsigned range);
    logic [63:0] value;
    value = next_random();
    return int'(value[31:0] % 32'(range));
  endfunction

  // MEMORY IMAGE
  // Each channel's memory holds a fixed pseudo-random dword at every dword address.
  function automatic logic [31:0] mem_dword(int unsigned chan, logic [AddrWidth-1:0] dw_addr);
    logic [63:0] x;
    x = {16'h0, dw_addr} ^ (64'(chan + 1) * 64'h9E37_79B9_7F4A_7C15);
    x = x ^ (x >> 31);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    x = x ^ (x >> 27);
    x = x * 64'h94D0_49BB_1331_11EB;
    x = x ^ (x >> 29);
    return x[31:0];
  endfunction

  // DEVICE UNDER TEST
  cal_cfg_t cfg;
  port_ctl_t [NumPorts-1:0] ctl;
  logic tick;
  logic [NumPorts-1:0] rd_req_valid;
  logic [NumPorts-1:0] rd_req_ready;
  logic [NumPorts-1:0] rd_req_open;
  rd_req_t [NumPorts-1:0] rd_req;
  logic [NumPorts-1:0] peer_chk_valid;
  logic [NumPorts-1:0] peer_chk_ready;
  peer_cpl_chk_t [NumPorts-1:0] peer_chk;
  logic [NumPorts-1:0] peer_rsp_valid;
  peer_cpl_rsp_t [NumPorts-1:0] peer_rsp;
  peer_sent_t [NumPorts-1:0] peer_sent;  // start reports, driven by the phases
  peer_sent_t [NumPorts-1:0] peer_sent_dut;  // with the egress model's pop reports
  peer_push_t [NumPorts-1:0] peer_push;
  peer_cancel_t [NumPorts-1:0][build_read_slots(Build)-1:0] peer_cancel;
  rx_cpl_count_t [NumPorts-1:0] cpl_count;  // completions queued at each target, driven by the phases
  rx_cpl_fence_t [NumPorts-1:0] cpl_fence;  // completion fences of the targets, driven by the phases
  rx_cpl_note_t [NumPorts-1:0] cpl_note;  // completions received and left at each target
  logic [NumChannels-1:0] arvalid;
  logic [NumChannels-1:0] arready;
  logic [NumChannels-1:0][MemIdWidth-1:0] arid;
  axi_ax_t [NumChannels-1:0] ar;
  logic [NumChannels-1:0] rvalid;
  logic [NumChannels-1:0] rready;
  logic [NumChannels-1:0][MemIdWidth-1:0] rid;
  axi_r_t [NumChannels-1:0] r;
  logic [NumPorts-1:0] push_valid;
  logic [NumPorts-1:0] push_ready;
  egr_beat_t [NumPorts-1:0] push;
  logic syn_valid;
  logic syn_ready;
  syn_cpl_t syn;
  err_report_t err;
  peer_find_t [NumPorts-1:0] peer_find;
  peer_ref_t [NumPorts-1:0] peer_found;
  peer_push_t [NumPorts-1:0] peer_join;
  np_ref_t [NumPorts-1:0] np_head;
  logic [NumPorts-1:0] np_live;
  np_report_t [NumPorts-1:0] np_report;

  cal_drd #(
      .Build(Build)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .ctl_i           (ctl),
      .tick_i          (tick),
      .rd_req_valid_i  (rd_req_valid),
      .rd_req_ready_o  (rd_req_ready),
      .rd_req_open_o   (rd_req_open),
      .rd_req_i        (rd_req),
      .peer_chk_valid_i(peer_chk_valid),
      .peer_chk_ready_o(peer_chk_ready),
      .peer_chk_i      (peer_chk),
      .peer_rsp_valid_o(peer_rsp_valid),
      .peer_rsp_o      (peer_rsp),
      .peer_push_i     (peer_push),
      .peer_sent_i     (peer_sent_dut),
      .peer_cancel_o   (peer_cancel),
      .peer_find_i     (peer_find),
      .peer_found_o    (peer_found),
      .peer_join_i     (peer_join),
      .np_head_i       (np_head),
      .np_live_o       (np_live),
      .np_report_i     (np_report),
      .cpl_count_i     (cpl_count),
      .cpl_fence_i     (cpl_fence),
      .cpl_note_i      (cpl_note),
      .mem_arvalid_o   (arvalid),
      .mem_arready_i   (arready),
      .mem_arid_o      (arid),
      .mem_ar_o        (ar),
      .mem_rvalid_i    (rvalid),
      .mem_rready_o    (rready),
      .mem_rid_i       (rid),
      .mem_r_i         (r),
      .push_valid_o    (push_valid),
      .push_ready_i    (push_ready),
      .push_o          (push),
      .syn_valid_o     (syn_valid),
      .syn_ready_i     (syn_ready),
      .syn_o           (syn),
      .err_o           (err)
  );

  // TICK
  int unsigned tick_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      tick <= 1'b0;
      tick_count <= 0;
    end else begin
      tick_count <= (tick_count == TickPeriod - 1) ? 0 : tick_count + 1;
      tick <= (tick_count == TickPeriod - 1);
    end
  end

  // MEMORY SLAVES
  typedef struct {
    logic [MemIdWidth-1:0] id;
    logic [AddrWidth-1:0]  addr;
    int unsigned           beats;
    int unsigned           sent;
    int unsigned           ready_cycle;
    bit                    error;
    bit                    error_every;
    axi_resp_e             error_resp;
  } mem_req_t;

  mem_req_t mem_q[NumChannels][$];
  int unsigned mem_latency;
  bit mem_reorder;
  bit mem_interleave;
  int unsigned arready_pct;
  int unsigned rvalid_pct;
  int mem_sel[NumChannels];
  bit rready_checked;
  longint unsigned ar_count;
  int unsigned in_flight[NumPorts];
  int unsigned in_flight_max[NumPorts];

  function automatic axi_r_t mem_beat(int unsigned chan, mem_req_t req);
    axi_r_t beat;
    logic [AddrWidth-1:0] line;
    line = req.addr + AddrWidth'(32 * req.sent);
    beat = '0;
    for (int unsigned i = 0; i < BeatDwords; i++) begin
      beat.data[32*i+:32] = mem_dword(chan, (line >> 2) + AddrWidth'(i));
    end
    beat.resp = (req.error && (req.error_every || (req.sent == ((req.beats > 1) ? 1 : 0)))) ?
        req.error_resp : AxiRespOkay;
    beat.last = (req.sent == req.beats - 1);
    return beat;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= '0;
      rvalid <= '0;
      rid <= '0;
      r <= '0;
      for (int c = 0; c < NumChannels; c++) begin
        mem_q[c].delete();
        mem_sel[c] = -1;
      end
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        // Address accept
        if (arvalid[c] && arready[c]) begin
          mem_req_t req;
          req.id = arid[c];
          req.addr = ar[c].addr;
          req.beats = int'(ar[c].len) + 1;
          req.sent = 0;
          req.ready_cycle = cycle + mem_latency;
          req.error = ar[c].addr[ErrorAddrBit];
          req.error_every = ar[c].addr[ErrorEveryBit];
          req.error_resp = ar[c].addr[ErrorDecBit] ? AxiRespDecErr : AxiRespSlvErr;
          ar_count++;
          in_flight[arid[c][MemIdWidth-1-:PortIdxWidth]]++;
          if (in_flight[arid[c][MemIdWidth-1-:PortIdxWidth]] >
              in_flight_max[arid[c][MemIdWidth-1-:PortIdxWidth]]) begin
            in_flight_max[arid[c][MemIdWidth-1-:PortIdxWidth]] =
                in_flight[arid[c][MemIdWidth-1-:PortIdxWidth]];
          end
          if (ar[c].size != 3'd5 || ar[c].burst != AxiBurstIncr || ar[c].addr[4:0] != 5'd0) begin
            fail($sformatf("channel %0d: bad AR size, burst or alignment", c));
          end
          if ((ar[c].addr[11:0] + 12'(32 * req.beats - 1)) < ar[c].addr[11:0]) begin
            fail($sformatf("channel %0d: AR crosses 4 KB", c));
          end
          mem_q[c].push_back(req);
          check_slot_unused(int'(arid[c][MemIdWidth-1-:PortIdxWidth]),
                            int'(arid[c][SlotIdxWidth-1:0]), "a host read");
        end
        arready[c] <= (urand(100) < arready_pct);

        // Data beat taken
        if (rvalid[c] && rready[c]) begin
          mem_q[c][mem_sel[c]].sent++;
          if (mem_q[c][mem_sel[c]].sent == mem_q[c][mem_sel[c]].beats) begin
            in_flight[mem_q[c][mem_sel[c]].id[MemIdWidth-1-:PortIdxWidth]]--;
            mem_q[c].delete(mem_sel[c]);
            mem_sel[c] = -1;
          end else if (mem_interleave) begin
            mem_sel[c] = -1;
          end
        end

        // Next data beat; a beat offered stays until taken
        if (!(rvalid[c] && !rready[c])) begin
          if (mem_sel[c] < 0) begin
            int ready_list[$];
            ready_list.delete();
            for (int i = 0; i < mem_q[c].size(); i++) begin
              if (mem_q[c][i].ready_cycle <= cycle) begin
                ready_list.push_back(i);
              end
              if (!mem_reorder) begin
                break;
              end
            end
            if (ready_list.size() > 0) begin
              mem_sel[c] = ready_list[urand(ready_list.size())];
            end
          end
          if (mem_sel[c] >= 0 && urand(100) < rvalid_pct) begin
            rvalid[c] <= 1'b1;
            rid[c] <= mem_q[c][mem_sel[c]].id;
            r[c] <= mem_beat(c, mem_q[c][mem_sel[c]]);
          end else begin
            rvalid[c] <= 1'b0;
          end
        end
      end
    end
  end

  // R is never back-pressured once out of reset
  always @(posedge clk) begin
    if (rst_n && rready_checked && (rready != '1)) begin
      fail("RREADY dropped");
    end
  end

  // EXPECTED HOST COMPLETIONS
  typedef struct {
    bit                   valid;
    bit                   error;
    int unsigned          chan;
    logic [AddrWidth-1:0] start;         // channel address of the first byte
    int unsigned          size;
    pcie_id_t             requester_id;
    logic [2:0]           tc;
    logic [2:0]           attr;
    int unsigned          length;
  } host_exp_t;

  host_exp_t host_exp[NumPorts][256];
  int unsigned host_open[NumPorts];
  int unsigned tag_next[NumPorts];
  rd_req_t req_q[NumPorts][$];
  bit open_want[NumPorts][$];  // one per queued peer read
  longint unsigned port_bytes[NumPorts];
  int unsigned port_first_push[NumPorts];
  int unsigned port_last_push[NumPorts];
  int unsigned port_tlps[NumPorts];
  int unsigned push_pct;
  bit push_stop[NumPorts];  // the port's egress queue takes nothing

  // Expected synthesized completions, checked by port and tag
  typedef struct {
    bit          valid;
    pcie_id_t    requester_id;
    cpl_status_e status;
    int unsigned byte_count;
    logic [6:0]  lower_addr;
    int unsigned earliest;
    int unsigned latest;
  } syn_exp_t;

  syn_exp_t syn_exp[NumPorts][256];
  int unsigned syn_open;
  int unsigned err_seen[NumErrTypes];
  int unsigned err_expected[NumErrTypes];

  function automatic pcie_id_t requester_of(int unsigned port, int unsigned tag);
    return '{bus: 8'(16 + port), dev: 5'(tag % 3), func: 3'(tag % 2)};
  endfunction

  // Build a memory read for size bytes from channel address start
  function automatic rd_req_t make_read(int unsigned port, int unsigned tag, int unsigned chan,
                                        logic [AddrWidth-1:0] start, int unsigned size);
    rd_req_t req;
    logic [AddrWidth-1:0] last;
    int unsigned length;
    logic [3:0] first_be;
    logic [3:0] last_be;
    last = start + AddrWidth'(size - 1);
    length = int'((last >> 2) - (start >> 2)) + 1;
    first_be = 4'((4'hF << start[1:0]) & 4'hF);
    last_be = 4'(4'hF >> (2'd3 - last[1:0]));
    if (length == 1) begin
      first_be = first_be & last_be;
      last_be  = 4'h0;
    end
    req = '0;
    req.port = 3'(port);
    req.requester_id = requester_of(port, tag);
    req.tag = 8'(tag);
    req.tc = 3'(tag % 8);
    req.attr = 3'(tag % 5);
    req.chan = 3'(chan);
    req.chan_addr = {start[AddrWidth-1:2], 2'b00};
    req.addr = {8'hA5, 4'(chan), start[AddrWidth-13:2], 2'b00};
    req.length = 10'(length);
    req.first_be = first_be;
    req.last_be = last_be;
    return req;
  endfunction

  task automatic queue_host_read(int unsigned port, int unsigned chan, logic [AddrWidth-1:0] start,
                                 int unsigned size, bit error);
    int unsigned tag;
    rd_req_t req;
    tag = tag_next[port];
    tag_next[port] = (tag_next[port] + 1) % 256;
    if (host_exp[port][tag].valid || syn_exp[port][tag].valid) begin
      fail($sformatf("port %0d: testbench reused open tag %0d", port, tag));
    end
    if (error) begin
      start[ErrorAddrBit] = 1'b1;
    end
    req = make_read(port, tag, chan, start, size);
    if (error) begin
      syn_exp[port][tag] = '{
          valid: 1'b1,
          requester_id: req.requester_id,
          status: CplCa,
          byte_count: size,
          lower_addr: start[6:0],
          earliest: 0,
          latest: '1
      };
      syn_open++;
      err_expected[ErrAxiR]++;
    end else begin
      host_exp[port][tag] = '{
          valid: 1'b1,
          error: 1'b0,
          chan: chan,
          start: start,
          size: size,
          requester_id: req.requester_id,
          tc: req.tc,
          attr: req.attr,
          length: int'(req.length)
      };
      host_open[port]++;
    end
    req_q[port].push_back(req);
  endtask

  // Random size and alignment inside one 4 KB page
  task automatic queue_random_read(int unsigned port, int unsigned chan, int unsigned max_size);
    int unsigned size;
    logic [AddrWidth-1:0] start;
    // A read of at most 128 dwords: an unaligned start leaves room for fewer bytes
    start = {20'h0, 16'(urand(65536)), 12'h0};
    start[1:0] = 2'(urand(4));
    size = 1 + urand(max_size - ((max_size == 512) ? int'(start[1:0]) : 0));
    start[11:2] = 10'(urand((4096 - size - int'(start[1:0])) / 4 + 1));
    queue_host_read(port, chan, start, size, 1'b0);
  endtask

  // READ REQUEST DRIVERS
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_valid <= '0;
      rd_req <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (rd_req_valid[p] && rd_req_ready[p]) begin
          void'(req_q[p].pop_front());
        end
      end

      // Only an opened peer read may be forwarded to its target
      for (int p = 0; p < NumPorts; p++) begin
        if (rd_req_valid[p] && rd_req_ready[p] && rd_req[p].peer) begin
          bit want;
          want = open_want[p].pop_front();
          if ((ctl[p].state == PortNormal) && !ctl[p].flush && (rd_req_open[p] != want)) begin
            fail($sformatf("port %0d: peer read tag %0d taken with open %0d, expected %0d", p,
                           rd_req[p].tag, rd_req_open[p], want));
          end
          if ((ctl[p].state == PortNormal) && !ctl[p].flush && rd_req_open[p]) begin
            offer_q[p].push_back('{port: p, target: int'(rd_req[p].target_port),
                                   tag: int'(rd_req[p].tag), peer: '0, orphan: 1'b0});
          end
        end
      end
      for (int p = 0; p < NumPorts; p++) begin
        rd_req_valid[p] <= (req_q[p].size() > 0);
        rd_req[p] <= (req_q[p].size() > 0) ? req_q[p][0] : '0;
      end
    end
  end

  // EGRESS MONITORS
  int unsigned cur_tag[NumPorts];
  int unsigned cur_beat[NumPorts];
  bit in_tlp[NumPorts];

  always @(posedge clk) begin
    if (!rst_n) begin
      push_ready <= '0;
      for (int p = 0; p < NumPorts; p++) begin
        in_tlp[p] = 1'b0;
      end
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (push_valid[p] && push_ready[p]) begin
          check_push(p, push[p]);
        end
        push_ready[p] <= (urand(100) < push_pct) && !push_stop[p];
      end
    end
  end

  task automatic check_push(int unsigned p, egr_beat_t beat);
    host_exp_t exp;
    tlp_dw0_t dw0;
    tlp_cpl_dw1_t dw1;
    tlp_cpl_dw2_t dw2;
    int unsigned rest;
    logic [BeatDwords-1:0] want_valid;
    if (beat.dest_port != 3'(p) || beat.cls != ClassCpl) begin
      fail($sformatf("port %0d: push with dest %0d class %0d", p, beat.dest_port, beat.cls));
    end
    if (beat.sop) begin
      if (in_tlp[p]) begin
        fail($sformatf("port %0d: start of completion inside another", p));
      end
      dw0 = beat.hdr[0];
      dw1 = beat.hdr[1];
      dw2 = beat.hdr[2];
      cur_tag[p] = int'(dw2.tag);
      cur_beat[p] = 0;
      in_tlp[p] = 1'b1;
      exp = host_exp[p][cur_tag[p]];
      if (!exp.valid) begin
        fail($sformatf("port %0d: completion for tag %0d not expected", p, cur_tag[p]));
        return;
      end
      if (beat.hdr[0][31:24] != 8'h4A || dw0.length != 10'(exp.length) || dw0.tc != exp.tc ||
          {dw0.attr_ido, dw0.attr} != exp.attr || dw0.ep || dw0.td) begin
        fail($sformatf(
             "port %0d tag %0d: dword 0 %h, length %0d expected",
             p,
             cur_tag[p],
             beat.hdr[0],
             exp.length
             ));
      end
      if (dw1.completer_id != pcie_id_t
'{bus: cfg.port[p].pri_bus, dev: 5'(p), func: 3'd0}
          || dw1.status != CplSc || dw1.byte_count != 12'(exp.size) || dw1.bcm) begin
        fail($sformatf(
             "port %0d tag %0d: dword 1 %h, byte count %0d expected",
             p,
             cur_tag[p],
             beat.hdr[1],
             exp.size
             ));
      end
      if (dw2.requester_id != exp.requester_id || dw2.lower_addr != exp.start[6:0]) begin
        fail($sformatf(
             "port %0d tag %0d: dword 2 %h, lower address %h expected",
             p,
             cur_tag[p],
             beat.hdr[2],
             exp.start[6:0]
             ));
      end
      if (port_tlps[p] == 0) begin
        port_first_push[p] = cycle;
      end
    end else if (!in_tlp[p]) begin
      fail($sformatf("port %0d: data beat outside a completion", p));
      return;
    end
    exp = host_exp[p][cur_tag[p]];
    if (!exp.valid) begin
      if (beat.eop) begin
        in_tlp[p] = 1'b0;
      end
      return;
    end
    rest = exp.length - 8 * cur_beat[p];
    want_valid = (rest >= 8) ? '1 : BeatDwords'((1 << rest) - 1);
    if (beat.dw_valid != want_valid) begin
      fail($sformatf(
           "port %0d tag %0d beat %0d: dword valid %b", p, cur_tag[p], cur_beat[p], beat.dw_valid));
    end
    for (int unsigned i = 0; i < BeatDwords; i++) begin
      if (want_valid[i]) begin
        logic [31:0] want;
        want = mem_dword(exp.chan, (exp.start >> 2) + AddrWidth'(8 * cur_beat[p] + i));
        if (beat.data[32*i+:32] != want) begin
          fail($sformatf(
               "port %0d tag %0d beat %0d dword %0d: %h, %h expected",
               p,
               cur_tag[p],
               cur_beat[p],
               i,
               beat.data[32*i+:32],
               want
               ));
        end
      end
    end
    port_bytes[p] += 4 * $countones(beat.dw_valid);
    port_last_push[p] = cycle;
    if (beat.eop != (rest <= 8)) begin
      fail($sformatf("port %0d tag %0d: end of completion at beat %0d", p, cur_tag[p], cur_beat[p]
           ));
    end
    cur_beat[p]++;
    if (beat.eop) begin
      host_exp[p][cur_tag[p]].valid = 1'b0;
      host_open[p]--;
      port_tlps[p]++;
      in_tlp[p] = 1'b0;
    end
  endtask

  // SYNTHESIZED COMPLETION AND ERROR MONITORS
  // A requester whose synthesized completion queue is full refuses every offer
  // for it, as cal_err does, and takes those of other requesters.
  int unsigned syn_pct;
  logic syn_ready_pick;
  bit syn_full[NumPorts];

  always_comb begin
    syn_ready = syn_ready_pick && !(syn_valid && syn_full[syn.port]);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      syn_ready_pick <= 1'b0;
    end else begin
      if (syn_valid && syn_ready) begin
        syn_exp_t exp;
        exp = syn_exp[syn.port][syn.tag];
        if (!exp.valid) begin
          fail($sformatf(
               "port %0d: synthesized completion for tag %0d not expected", syn.port, syn.tag));
        end else begin
          if (syn.requester_id != exp.requester_id || syn.status != exp.status ||
              syn.byte_count != 12'(exp.byte_count) || syn.lower_addr != exp.lower_addr) begin
            fail($sformatf(
                 "port %0d tag %0d: status %0d byte count %0d lower %h, expected %0d %0d %h",
                 syn.port,
                 syn.tag,
                 syn.status,
                 syn.byte_count,
                 syn.lower_addr,
                 exp.status,
                 exp.byte_count,
                 exp.lower_addr
                 ));
          end
          if (cycle < exp.earliest || cycle > exp.latest) begin
            fail($sformatf(
                 "port %0d tag %0d: synthesized at cycle %0d, window %0d to %0d",
                 syn.port,
                 syn.tag,
                 cycle,
                 exp.earliest,
                 exp.latest
                 ));
          end
          syn_exp[syn.port][syn.tag].valid = 1'b0;
          syn_open--;
          answered[syn.port][syn.tag] = 1'b1;
        end
      end
      syn_ready_pick <= (urand(100) < syn_pct);
      if (err.valid) begin
        err_seen[err.err]++;
      end
    end
  end

  // EGRESS QUEUE MODEL
  // Every accepted completion starts into its requester's egress queue two
  // cycles after its answer and leaves it six cycles later, unless a phase holds
  // the pushes of its target or the pops of its requester. A target flush drops
  // the completions not yet pushed, a requester that is not normal all of them.
  typedef struct {
    peer_ref_t   peer;
    int unsigned port;
    int unsigned at;
  } transit_t;

  transit_t push_wait[NumPorts][$];  // per target
  transit_t pop_wait[NumPorts][$];  // per requester
  bit push_hold[NumPorts];
  bit pop_hold[NumPorts];
  peer_ref_t [NumPorts-1:0] popped;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      peer_sent_dut[p] = peer_sent[p];
      peer_sent_dut[p].popped = popped[p];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      peer_push <= '0;
      popped <= '0;
      for (int p = 0; p < NumPorts; p++) begin
        push_wait[p].delete();
        pop_wait[p].delete();
        push_hold[p] = 1'b0;
        pop_hold[p] = 1'b0;
      end
    end else begin
      for (int q = 0; q < NumPorts; q++) begin
        peer_push[q] <= '0;
        if (ctl[q].flush) begin
          push_wait[q].delete();
        end else if (!push_hold[q] && push_wait[q].size() != 0 && push_wait[q][0].at <= cycle) begin
          transit_t entry;
          entry = push_wait[q].pop_front();
          peer_push[q] <= '{port: PortIdxWidth'(entry.port), peer: entry.peer};
          entry.at = cycle + 6;
          pop_wait[entry.port].push_back(entry);
        end
      end
      for (int p = 0; p < NumPorts; p++) begin
        popped[p] <= '0;
        if (ctl[p].flush || ctl[p].state != PortNormal) begin
          pop_wait[p].delete();
        end else if (!pop_hold[p] && pop_wait[p].size() != 0 && pop_wait[p][0].at <= cycle) begin
          popped[p] <= pop_wait[p].pop_front().peer;
        end
      end
    end
  end

  function automatic bit transit_empty();
    for (int p = 0; p < NumPorts; p++) begin
      if (push_wait[p].size() != 0 || pop_wait[p].size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // TARGET QUEUE MODEL
  // An opened peer read is offered to its target's egress queue, looked up among its
  // requester's read slots and joins the target's non-posted queue with the answer two
  // cycles later, as the egress queues do. The target's transmit unit shows its head and
  // takes it with the answer of the next cycle unless the phase holds the target, or drops it
  // unsent once its slot is no longer live. Its reports follow one cycle later, and the move
  // one cycle after the take. A flush of the target drops its queue, one of the requester the
  // reads it has not yet offered.
  typedef struct {
    int unsigned port;
    int unsigned target;
    int unsigned tag;
    peer_ref_t peer;
    bit orphan;
  } req_item_t;

  req_item_t offer_q[NumPorts][$];  // by requester
  req_item_t target_q[NumPorts][$];  // by target
  req_item_t moving_q[NumPorts][$];  // by target
  int unsigned offer_age[NumPorts];
  int unsigned head_age[NumPorts];
  bit target_hold[NumPorts];
  int unsigned req_withdrawn;
  int unsigned req_moved;
  int unsigned move_cycle[NumPorts][256];  // cycle the unit sees the move, by requester and tag
  bit answered[NumPorts][256];  // synthesized completion taken, by requester and tag

  function automatic np_ref_t item_ref(req_item_t item);
    return '{valid: 1'b1, peer: 1'b1, port: PortIdxWidth'(item.port), tag: peer_tag(item.peer)};
  endfunction

  function automatic peer_find_t item_key(req_item_t item);
    return '{valid: 1'b1, target: PortIdxWidth'(item.target),
             requester_id: requester_of(item.port, item.tag), tag: 8'(item.tag)};
  endfunction

  function automatic bit port_normal(int unsigned port);
    return (ctl[port].state == PortNormal) && !ctl[port].flush;
  endfunction

  // A read slot is never given to a read while an earlier peer read of the slot is still
  // queued at its target
  task automatic check_slot_unused(int unsigned port, int unsigned slot, string what);
    for (int q = 0; q < NumPorts; q++) begin
      foreach (target_q[q][i]) begin
        if (!target_q[q][i].orphan && target_q[q][i].port == port &&
            target_q[q][i].peer.slot == slot) begin
          fail($sformatf("port %0d: read slot %0d given to %s while peer read tag %0d waits at port %0d",
                         port, slot, what, target_q[q][i].tag, q));
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      peer_find <= '0;
      peer_join <= '0;
      np_head <= '0;
      np_report <= '0;
      for (int p = 0; p < NumPorts; p++) begin
        offer_q[p].delete();
        target_q[p].delete();
        moving_q[p].delete();
        offer_age[p] = 0;
        head_age[p] = 0;
      end
    end else begin
      // Requesters
      for (int p = 0; p < NumPorts; p++) begin
        if (!port_normal(p)) begin
          offer_q[p].delete();
          offer_age[p] = 0;
        end
        peer_join[p] <= '0;
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (offer_q[p].size() != 0 && !port_normal(offer_q[p][0].target)) begin
          void'(offer_q[p].pop_front());
          offer_age[p] = 0;
        end else if (offer_q[p].size() != 0 && offer_age[p] == 3) begin
          req_item_t item;
          item = offer_q[p].pop_front();
          offer_age[p] = 0;
          item.peer = peer_found[p];
          item.orphan = !peer_found[p].valid;
          if (!item.orphan) begin
            check_slot_unused(p, item.peer.slot, $sformatf("peer read tag %0d", item.tag));
            peer_join[item.target] <= '{port: PortIdxWidth'(p), peer: item.peer};
          end
          target_q[item.target].push_back(item);
        end
        if (offer_q[p].size() != 0) begin
          peer_find[p] <= item_key(offer_q[p][0]);
          offer_age[p]++;
        end else begin
          peer_find[p] <= '0;
        end
      end

      // Targets
      for (int q = 0; q < NumPorts; q++) begin
        np_report_t report;
        report = '0;
        if (moving_q[q].size() != 0) begin
          req_item_t item;
          item = moving_q[q].pop_front();
          report.moved = item_ref(item);
          req_moved++;
          move_cycle[item.port][item.tag] = cycle + 1;
          if (answered[item.port][item.tag]) begin
            fail($sformatf("port %0d: peer read tag %0d sent to port %0d after its requester was answered",
                           item.port, item.tag, q));
          end
        end
        if (!port_normal(q)) begin
          target_q[q].delete();
          head_age[q] = 0;
        end else if (target_q[q].size() != 0) begin
          if (target_q[q][0].orphan) begin
            void'(target_q[q].pop_front());
            head_age[q] = 0;
          end else if (head_age[q] >= 2 && !np_live[q]) begin
            report.left = item_ref(target_q[q][0]);
            req_withdrawn++;
            void'(target_q[q].pop_front());
            head_age[q] = 0;
          end else if (head_age[q] >= 2 && !target_hold[q]) begin
            report.left = item_ref(target_q[q][0]);
            report.taken = 1'b1;
            moving_q[q].push_back(target_q[q].pop_front());
            head_age[q] = 0;
          end
        end
        if (target_q[q].size() != 0 && !target_q[q][0].orphan) begin
          np_head[q] <= item_ref(target_q[q][0]);
          head_age[q]++;
        end else begin
          np_head[q] <= '0;
          head_age[q] = 0;
        end
        np_report[q] <= report;
      end
    end
  end

  // PEER COMPLETION DRIVERS
  // Each target gives one received note and one left note a cycle, as its
  // receive unit does. A completion is received when it is queued for its check,
  // unless a phase gave its received note before, and it leaves the cycle after
  // its answer. A phase can hold the left notes of a target.
  rx_cpl_key_t received_q[NumPorts][$];
  rx_cpl_key_t left_q[NumPorts][$];
  rx_cpl_key_t chk_key_pipe[NumPorts][$];
  bit left_hold[NumPorts];
  peer_cpl_chk_t chk_q  [NumPorts][$];
  int unsigned chk_ahead[NumPorts][$];  // commits between the target's pop count and the completion
  peer_cpl_rsp_t rsp_exp[NumPorts][$];
  peer_ref_t last_ref[NumPorts];  // slot of the last accepted completion, per requester
  int unsigned chk_port_pipe[NumPorts][$];
  int unsigned peer_chk_port[NumPorts];

  always @(posedge clk) begin
    if (!rst_n) begin
      peer_chk_valid <= '0;
      peer_chk <= '0;
      cpl_note <= '0;
      for (int q = 0; q < NumPorts; q++) begin
        received_q[q].delete();
        left_q[q].delete();
        chk_key_pipe[q].delete();
        left_hold[q] = 1'b0;
      end
    end else begin
      for (int q = 0; q < NumPorts; q++) begin
        if (peer_chk_valid[q] && peer_chk_ready[q]) begin
          void'(chk_q[q].pop_front());
          void'(chk_ahead[q].pop_front());
          chk_port_pipe[q].push_back(int'(peer_chk[q].requester_port));
          chk_key_pipe[q].push_back(cpl_key(peer_chk[q].requester_id, peer_chk[q].tag));
        end
        if (peer_rsp_valid[q] && chk_port_pipe[q].size() != 0) begin
          peer_chk_port[q] = chk_port_pipe[q].pop_front();
          left_q[q].push_back(chk_key_pipe[q].pop_front());
        end
        cpl_note[q].received <= (received_q[q].size() != 0) ? received_q[q].pop_front() : '0;
        cpl_note[q].left <= (!left_hold[q] && left_q[q].size() != 0) ? left_q[q].pop_front() : '0;
        peer_chk_valid[q] <= (chk_q[q].size() > 0);
        if (chk_q[q].size() > 0) begin
          drive_chk(q);
        end else begin
          peer_chk[q] <= '0;
        end
        if (peer_rsp_valid[q]) begin
          if (rsp_exp[q].size() == 0) begin
            fail($sformatf("port %0d: peer answer without a completion", q));
          end else begin
            peer_cpl_rsp_t want;
            want = rsp_exp[q].pop_front();
            if (peer_rsp[q].accept) begin
              last_ref[peer_chk_port[q]] = peer_rsp[q].peer;
              push_wait[q].push_back('{peer: peer_rsp[q].peer, port: peer_chk_port[q], at: cycle + 2});
              if (!peer_rsp[q].peer.valid) begin
                fail($sformatf("port %0d: accepted completion without a slot", q));
              end
            end
            if (peer_rsp[q].accept != want.accept || peer_rsp[q].last != want.last) begin
              fail($sformatf(
                   "port %0d: peer answer accept %0d last %0d, expected %0d %0d",
                   q,
                   peer_rsp[q].accept,
                   peer_rsp[q].last,
                   want.accept,
                   want.last
                   ));
            end
          end
        end
      end
    end
  end

  // A completion's commit index is its target's pop count at the check, plus the
  // commits of the completions that it passed
  function automatic void drive_chk(int unsigned q);
    peer_cpl_chk_t chk;
    chk = chk_q[q][0];
    chk.seq = cpl_count[q].oldest + RxCplCountWidth'(chk_ahead[q][0]);
    peer_chk[q] <= chk;
  endfunction

  task automatic queue_peer_read(int unsigned port, int unsigned target, int unsigned tag,
                                 logic [AddrWidth-1:0] start, int unsigned size, bit open = 1'b1);
    rd_req_t req;
    req = make_read(port, tag, 0, start, size);
    req.peer = 1'b1;
    req.target_port = 3'(target);
    req_q[port].push_back(req);
    open_want[port].push_back(open);
    answered[port][tag] = 1'b0;
    move_cycle[port][tag] = 0;
  endtask

  function automatic rx_cpl_key_t cpl_key(pcie_id_t requester_id, logic [7:0] tag);
    return '{valid: 1'b1, cpu: 1'b0, requester_id: requester_id, tag: tag};
  endfunction

  // A completion of port's read with tag is received at the target ingress
  task automatic receive_cpl(int unsigned ingress, int unsigned port, int unsigned tag);
    received_q[ingress].push_back(cpl_key(requester_of(port, tag), 8'(tag)));
  endtask

  task automatic queue_chk(int unsigned ingress, int unsigned port, int unsigned tag,
                           int unsigned dwords, bit accept, bit last, int unsigned ahead = 0,
                           bit received = 1'b1);
    peer_cpl_chk_t chk;
    if (received) begin
      receive_cpl(ingress, port, tag);
    end
    chk = '0;
    chk.ingress_port = 3'(ingress);
    chk.requester_port = 3'(port);
    chk.requester_id = requester_of(port, tag);
    chk.tag = 8'(tag);
    chk.status = CplSc;
    chk.length = 10'(dwords);
    chk_q[ingress].push_back(chk);
    chk_ahead[ingress].push_back(ahead);
    rsp_exp[ingress].push_back('{accept: accept, last: last, peer: '0});
  endtask

  task automatic expect_syn(int unsigned port, int unsigned tag, cpl_status_e status,
                            int unsigned byte_count, logic [6:0] lower_addr, int unsigned earliest,
                            int unsigned latest);
    syn_exp[port][tag] = '{
        valid: 1'b1,
        requester_id: requester_of(port, tag),
        status: status,
        byte_count: byte_count,
        lower_addr: lower_addr,
        earliest: earliest,
        latest: latest
    };
    syn_open++;
  endtask

  // PHASE HELPERS
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  function automatic int unsigned host_open_total();
    int unsigned total;
    total = 0;
    for (int p = 0; p < NumPorts; p++) begin
      total += host_open[p] + req_q[p].size();
    end
    return total;
  endfunction

  task automatic wait_idle(string phase);
    int unsigned start;
    start = cycle;
    while (host_open_total() != 0 || syn_open != 0 || mem_busy()) begin
      @(posedge clk);
      if (cycle - start > 100000) begin
        fail($sformatf(
             "%s: %0d host reads and %0d synthesized completions still open",
             phase,
             host_open_total(),
             syn_open
             ));
        $fatal(1, "tb_drd: phase did not finish");
      end
    end
    wait_cycles(20);
    for (int q = 0; q < NumPorts; q++) begin
      if (rsp_exp[q].size() != 0 || chk_q[q].size() != 0) begin
        fail($sformatf("%s: port %0d has %0d peer answers missing", phase, q, rsp_exp[q].size()));
      end
    end
    for (int e = 0; e < NumErrTypes; e++) begin
      if (err_seen[e] != err_expected[e]) begin
        fail($sformatf(
             "%s: %0d error reports of type %0d, %0d expected",
             phase,
             err_seen[e],
             e,
             err_expected[e]
             ));
      end
    end
  endtask

  function automatic bit mem_busy();
    for (int c = 0; c < NumChannels; c++) begin
      if (mem_q[c].size() != 0 || arvalid[c]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void clear_measure();
    for (int p = 0; p < NumPorts; p++) begin
      in_flight_max[p] = 0;
      port_bytes[p] = 0;
      port_tlps[p] = 0;
      port_first_push[p] = 0;
      port_last_push[p] = 0;
    end
  endfunction

  // TEST SEQUENCE
  int unsigned seed;
  int unsigned phase_start;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = 64'h2545_F491_4F6C_DD1D ^ 64'(seed);
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    rready_checked = 1'b0;
    ar_count = 0;
    syn_open = 0;
    mem_latency = 30;
    mem_reorder = 1'b1;
    mem_interleave = 1'b1;
    arready_pct = 80;
    rvalid_pct = 90;
    push_pct = 80;
    syn_pct = 70;
    cfg = '0;
    cfg.cpl_timeout = TimeoutWidth'(TimeoutTicks);
    for (int p = 0; p < MaxPorts; p++) begin
      cfg.port[p].pri_bus = 8'(3 * p + 1);
      cfg.port[p].wrr_weight = 4'(1 + p % 3);
    end
    ctl = '0;
    peer_sent = '0;
    cpl_count = '0;
    cpl_fence = '1;
    for (int p = 0; p < NumPorts; p++) begin
      tag_next[p] = 0;
      in_flight[p] = 0;
      in_flight_max[p] = 0;
      host_open[p] = 0;
      in_tlp[p] = 1'b0;
      syn_full[p] = 1'b0;
      push_stop[p] = 1'b0;
      for (int t = 0; t < 256; t++) begin
        host_exp[p][t].valid = 1'b0;
        syn_exp[p][t].valid  = 1'b0;
      end
    end
    for (int e = 0; e < NumErrTypes; e++) begin
      err_seen[e] = 0;
      err_expected[e] = 0;
    end
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(3);
    rready_checked = 1'b1;

    // Random host reads from every port
    phase_start = cycle;
    for (int i = 0; i < 48; i++) begin
      for (int p = 0; p < NumPorts; p++) begin
        queue_random_read(p, urand(NumChannels), 512);
      end
    end
    wait_idle("random reads");
    $display("random reads: %0d reads in %0d cycles", 48 * NumPorts, cycle - phase_start);

    // Small reads, in-order memory, full back-pressure mix
    mem_reorder = 1'b0;
    mem_interleave = 1'b0;
    push_pct = 40;
    for (int i = 0; i < 40; i++) begin
      for (int p = 0; p < NumPorts; p++) begin
        queue_random_read(p, urand(NumChannels), 64);
      end
    end
    wait_idle("small reads");
    mem_reorder = 1'b1;
    mem_interleave = 1'b1;

    // One port's reads over every channel with equal latency
    mem_latency = 40;
    arready_pct = 100;
    rvalid_pct = 100;
    push_pct = 100;
    clear_measure();
    phase_start = cycle;
    for (int i = 0; i < 60; i++) begin
      queue_host_read(2, i % NumChannels, {20'h0, 16'(i), 12'h0}, 512, 1'b0);
    end
    wait_idle("one port on every channel");
    $display("one port on every channel: %0d bytes in %0d cycles, %0.2f bytes per cycle",
             port_bytes[2], port_last_push[2] - port_first_push[2] + 1,
             real'(port_bytes[2]) / real'(port_last_push[2] - port_first_push[2] + 1));

    // Throughput with every port keeping its slots busy, R interleaved and not
    mem_latency = 100;
    for (int mode = 0; mode < 2; mode++) begin
      mem_interleave = (mode == 0);
      clear_measure();
      for (int i = 0; i < 96; i++) begin
        for (int p = 0; p < NumPorts; p++) begin
          queue_host_read(p, (p + i) % NumChannels, {20'h0, 16'(256 * p + i), 12'h0}, 512, 1'b0);
        end
      end
      wait_idle("throughput");
      for (int p = 0; p < NumPorts; p++) begin
        $display(
            "throughput, R %s: port %0d %0d bytes in %0d cycles, %0.2f bytes per cycle, %0d in flight",
            (mode == 0) ? "interleaved" : "whole bursts", p, port_bytes[p],
            port_last_push[p] - port_first_push[p] + 1,
            real'(port_bytes[p]) / real'(port_last_push[p] - port_first_push[p] + 1),
            in_flight_max[p]);
        if (in_flight_max[p] != NumSlots) begin
          fail($sformatf(
               "throughput: port %0d reached %0d reads in flight, %0d expected",
               p,
               in_flight_max[p],
               NumSlots
               ));
        end
      end
    end
    mem_interleave = 1'b1;

    // R errors end the request with a Completer Abort
    mem_latency = 20;
    arready_pct = 80;
    rvalid_pct = 90;
    push_pct = 80;
    for (int i = 0; i < 12; i++) begin
      queue_host_read(5, i % NumChannels, {20'h0, 16'(i + 7), 12'h0 + 12'(i * 37)}, 1 + urand(
                      512 - i * 37), (i % 3) == 0);
    end
    wait_idle("R errors");

    run_stalled_port();

    run_peer_basic();
    run_peer_timeout();
    run_peer_send_wait();
    run_target_containment();
    run_syn_full_requester();
    run_requester_flush();
    run_requester_flush_reread();
    run_flush_mid_push();
    run_early_close();
    run_quarantined_slots();
    run_late_cancel();
    run_dropped_last();
    run_requester_flush_in_transit();
    run_sent_at_target_flush();
    run_held_quarantine();
    run_held_quarantine_passed();
    run_quarantine_end();
    run_requester_flush_rerr();
    run_fence_wait();
    run_fence_requester_flush();
    run_pending_in_time();
    run_pending_silent_read();
    run_pending_late_receipt();
    run_pending_part_received();
    run_pending_flushes();
    check_report_headers();

    if (errors != 0) begin
      $fatal(1, "tb_drd: %0d errors", errors);
    end
    $display("ARs issued: %0d", ar_count);
    $display("TEST PASSED");
    $finish;
  end

  // ONE PORT'S EGRESS QUEUE STOPPED
  // R6-14: port 1's egress queue takes nothing while 32 of its reads land on
  // channel 0. Port 0's reads on the same channel are read out and release
  // their RAM space around the data that port 1 leaves in it.
  task automatic run_stalled_port();
    int unsigned start;
    mem_latency = 30;
    arready_pct = 100;
    rvalid_pct = 100;
    push_pct = 100;
    push_stop[1] <= 1'b1;
    for (int i = 0; i < NumSlots; i++) begin
      queue_host_read(1, 0, {20'h0, 16'(1200 + i), 12'h0}, 512, 1'b0);
    end
    wait_cycles(600);
    start = cycle;
    for (int i = 0; i < 48; i++) begin
      queue_host_read(0, 0, {20'h0, 16'(1300 + i), 12'h0 + 12'(4 * i)}, 512 - 4 * i, 1'b0);
    end
    while ((host_open[0] != 0 || req_q[0].size() != 0) && (cycle - start < 4000)) begin
      @(posedge clk);
    end
    $display("stalled port: 48 reads of port 0 on its channel done in %0d cycles", cycle - start);
    if (host_open[0] != 0 || req_q[0].size() != 0) begin
      fail($sformatf("stalled port: %0d reads of port 0 still open after %0d cycles",
                     host_open[0], cycle - start));
    end
    push_stop[1] <= 1'b0;
    wait_idle("stalled port");
    arready_pct = 80;
    rvalid_pct = 90;
    push_pct = 80;
  endtask

  // PEER SLOT: ACCEPT, LAST, UNEXPECTED
  task automatic run_peer_basic();
    // Port 4 reads 128 bytes from port 7 at offset 5: 59 bytes, then 69
    queue_peer_read(4, 7, 200, 48'h0000_0123_4005, 128);
    wait_cycles(10);
    queue_chk(6, 4, 200, 15, 1'b0, 1'b0);
    queue_chk(7, 4, 201, 15, 1'b0, 1'b0);
    wait_cycles(5);
    queue_chk(7, 4, 200, 15, 1'b1, 1'b0);
    wait_cycles(5);
    queue_chk(7, 4, 200, 18, 1'b1, 1'b1);
    wait_cycles(5);
    queue_chk(7, 4, 200, 1, 1'b0, 1'b0);
    wait_idle("peer accept and last");
  endtask

  // PEER SLOT: TIMEOUT AND QUARANTINE
  task automatic run_peer_timeout();
    int unsigned opened;
    int unsigned period;
    period = TimeoutTicks * TickPeriod;
    // 256 bytes from 0x40: one 64-byte completion, then silence
    queue_peer_read(0, 2, 210, 48'h0000_0555_0040, 256);
    wait_cycles(4);
    opened = cycle;
    queue_chk(2, 0, 210, 16, 1'b1, 1'b0);
    wait_cycles(6);
    send_report(0, last_ref[0], 256, 7'h40, 16);
    expect_syn(0, 210, CplCa, 192, 7'h00, opened + period - TickPeriod,
               opened + period + 2 * TickPeriod + 10);
    err_expected[ErrCplTimeout]++;
    wait_idle("peer timeout");

    // Same tag to another target opens a slot; the late completion is dropped
    queue_peer_read(0, 3, 210, 48'h0000_0555_0040, 64);
    wait_cycles(10);
    queue_chk(2, 0, 210, 16, 1'b0, 1'b0);
    wait_cycles(5);
    queue_chk(3, 0, 210, 16, 1'b1, 1'b1);
    wait_idle("late completion dropped");

    // Same triple again while quarantined: answered at once
    opened = cycle;
    queue_peer_read(0, 2, 210, 48'h0000_0555_0044, 60, 1'b0);
    expect_syn(0, 210, CplCa, 60, 7'h44, opened, opened + 20);
    wait_idle("quarantined read");

    // After the quarantine period the triple opens normally again
    wait_cycles(period + 2 * TickPeriod);
    queue_peer_read(0, 2, 210, 48'h0000_0555_0000, 32);
    wait_cycles(10);
    queue_chk(2, 0, 210, 8, 1'b1, 1'b1);
    wait_idle("quarantine expiry");
  endtask

  // PEER READ TIMEOUT FROM THE SEND
  // A peer read held at its target for half the timeout ends one timeout after it was
  // sent. Two held past the timeout get their Completer Aborts at the wait bound and are
  // never sent, and their slots are given out again only after they left the queue.
  task automatic run_peer_send_wait();
    localparam int unsigned Requester = 6;
    localparam int unsigned Target = 1;
    int unsigned period;
    int unsigned opened;
    int unsigned withdrawn_before;
    int unsigned moved_before;
    period = TimeoutTicks * TickPeriod;

    target_hold[Target] = 1'b1;
    queue_peer_read(Requester, Target, 240, 48'h0000_0999_0000, 64);
    wait_cycles(period / 2);
    target_hold[Target] = 1'b0;
    wait_cycles(10);
    $display("peer read held %0d cycles: sent at cycle %0d", period / 2,
             move_cycle[Requester][240]);
    expect_syn(Requester, 240, CplCa, 64, 7'h00, move_cycle[Requester][240] + period,
               move_cycle[Requester][240] + period + 2 * TickPeriod + 10);
    err_expected[ErrCplTimeout]++;
    wait_idle("peer read held for half the timeout");

    withdrawn_before = req_withdrawn;
    moved_before = req_moved;
    target_hold[Target] = 1'b1;
    opened = cycle;
    queue_peer_read(Requester, Target, 241, 48'h0000_0999_1000, 64);
    queue_peer_read(Requester, Target, 242, 48'h0000_0999_2000, 64);
    expect_syn(Requester, 241, CplCa, 64, 7'h00, opened + period - TickPeriod,
               opened + period + 2 * TickPeriod + 20);
    expect_syn(Requester, 242, CplCa, 64, 7'h00, opened + period - TickPeriod,
               opened + period + 2 * TickPeriod + 20);
    err_expected[ErrCplTimeout] += 2;
    wait_idle("peer reads held past the wait bound");
    if (req_withdrawn != withdrawn_before + 2) begin
      fail($sformatf("%0d of the 2 answered peer reads withdrawn", req_withdrawn -
                                                                  withdrawn_before));
    end

    for (int i = 0; i < 4; i++) begin
      queue_host_read(Requester, i % NumChannels, {20'h0, 16'(1300 + i), 12'h080}, 64, 1'b0);
      queue_peer_read(Requester, Target, 243 + i, 48'h0000_0999_3000 + 48'(4096 * i), 64);
    end
    wait_cycles(50);
    target_hold[Target] = 1'b0;
    wait_cycles(20);
    for (int i = 0; i < 4; i++) begin
      queue_chk(Target, Requester, 243 + i, 16, 1'b1, 1'b1);
    end
    wait_idle("peer reads after the withdrawn ones");
    if (req_moved != moved_before + 4) begin
      fail($sformatf("%0d peer reads sent, expected the 4 later ones", req_moved - moved_before));
    end
  endtask

  // CONTAINMENT OF THE TARGET
  task automatic run_target_containment();
    queue_peer_read(1, 6, 220, 48'h0000_0777_0010, 200);
    queue_peer_read(1, 6, 221, 48'h0000_0777_1000, 100);
    queue_peer_read(1, 4, 222, 48'h0000_0777_2000, 16);
    queue_peer_read(3, 6, 223, 48'h0000_0777_3000, 8);
    wait_cycles(10);
    // 48 bytes up to the 64-byte boundary, 152 still owed
    queue_chk(6, 1, 220, 12, 1'b1, 1'b0);
    wait_cycles(6);
    send_report(1, last_ref[1], 200, 7'h10, 12);
    wait_cycles(4);
    expect_syn(1, 220, CplUr, 152, 7'h40, cycle, cycle + 40);
    expect_syn(1, 221, CplUr, 100, 7'h00, cycle, cycle + 40);
    expect_syn(3, 223, CplUr, 8, 7'h00, cycle, cycle + 40);
    @(posedge clk);
    ctl[6] <= '{state: PortContained, flush: 1'b1};
    @(posedge clk);
    ctl[6] <= '{state: PortContained, flush: 1'b0};
    queue_chk(6, 1, 220, 16, 1'b0, 1'b0);
    wait_cycles(30);
    ctl[6] <= '{state: PortNormal, flush: 1'b0};
    queue_chk(6, 1, 221, 16, 1'b0, 1'b0);
    queue_chk(4, 1, 222, 4, 1'b1, 1'b1);
    wait_idle("target containment");
  endtask

  // FULL SYNTHESIZED COMPLETION QUEUE OF ONE REQUESTER
  // R6-15: port 3's queue in cal_err stays full while a target flush closes
  // its peer read. The UR of port 1's read to the contained target and the
  // Completer Abort of port 5's host read still come at once.
  task automatic run_syn_full_requester();
    int unsigned abort_tag;
    syn_full[3] <= 1'b1;
    queue_peer_read(3, 6, 240, 48'h0000_0999_0000, 64);
    wait_cycles(10);
    expect_syn(3, 240, CplUr, 64, 7'h00, cycle, '1);
    @(posedge clk);
    ctl[6] <= '{state: PortContained, flush: 1'b1};
    @(posedge clk);
    ctl[6] <= '{state: PortContained, flush: 1'b0};
    wait_cycles(20);
    expect_syn(1, 241, CplUr, 32, 7'h20, cycle, cycle + 40);
    queue_peer_read(1, 6, 241, 48'h0000_0999_1020, 32, 1'b0);
    abort_tag = tag_next[5];
    queue_host_read(5, 2, {20'h0, 16'h0999, 12'h200}, 100, 1'b1);
    wait_cycles(200);
    if (syn_exp[1][241].valid || syn_exp[5][abort_tag].valid) begin
      fail("synthesized completions of other ports held behind a full queue");
    end
    if (!syn_exp[3][240].valid) begin
      fail("port 3: synthesized completion taken while its queue was full");
    end
    ctl[6] <= '{state: PortNormal, flush: 1'b0};
    syn_full[3] <= 1'b0;
    wait_idle("full synthesized queue");
  endtask

  // EARLY CLOSURE WITH COMPLETIONS NOT YET SENT
  // The transmit unit's sent reports move the start of the synthesized
  // completion; accepted but unsent bytes are covered by it.
  task automatic send_report(int unsigned port, peer_ref_t peer, int unsigned byte_count,
                             logic [6:0] lower_addr, int unsigned dwords);
    peer_sent[port] <= '{
        peer: peer,
        byte_count: 12'(byte_count),
        lower_addr: lower_addr,
        length: 10'(dwords),
        popped: '0
    };
    @(posedge clk);
    peer_sent[port] <= '0;
  endtask

  task automatic check_cancel(int unsigned port, peer_ref_t peer, bit want, string what);
    peer_cancel_t record;
    record = peer_cancel[port][peer.slot];
    if ((record.valid && record.gen == peer.gen) != want) begin
      fail($sformatf("%s: port %0d slot %0d gen %0d cancel record %0d/%0d, expected %0d", what,
                     port, peer.slot, peer.gen, record.valid, record.gen, want));
    end
  endtask

  task automatic run_early_close();
    peer_ref_t first;
    peer_ref_t second;
    peer_ref_t normal;

    // A read that closes normally leaves no cancel record
    queue_peer_read(2, 4, 239, 48'h0000_0999_0000, 64);
    wait_cycles(10);
    queue_chk(4, 2, 239, 16, 1'b1, 1'b1);
    wait_idle("normal closure");
    normal = last_ref[2];
    check_cancel(2, normal, 1'b0, "normal closure");

    // 256 bytes from 0x20: 32 bytes, then 64 and 64, all accepted. The third is
    // never sent, so it is cancelled and its bytes go to the synthesized UR.
    queue_peer_read(2, 5, 240, 48'h0000_0999_1020, 256);
    wait_cycles(10);
    queue_chk(5, 2, 240, 8, 1'b1, 1'b0);
    wait_cycles(6);
    first = last_ref[2];
    queue_chk(5, 2, 240, 16, 1'b1, 1'b0);
    wait_cycles(6);
    second = last_ref[2];
    queue_chk(5, 2, 240, 16, 1'b1, 1'b0);
    wait_cycles(6);
    if (first.slot != second.slot || first.gen != second.gen) begin
      fail("completions of one read named different slots");
    end
    if (normal.slot == first.slot && normal.gen == first.gen) begin
      fail("a reused slot kept its allocation count");
    end
    send_report(2, first, 256, 7'h20, 8);
    wait_cycles(3);
    check_cancel(2, first, 1'b0, "open read");
    // The second completion starts in the cycle of the flush, so its report
    // arrives one cycle later and still counts. 160 bytes from 0x80 stay unsent.
    expect_syn(2, 240, CplUr, 160, 7'h00, cycle, cycle + 40);
    ctl[5] <= '{state: PortContained, flush: 1'b1};
    @(posedge clk);
    ctl[5] <= '{state: PortContained, flush: 1'b0};
    send_report(2, second, 224, 7'h40, 16);
    check_cancel(2, first, 1'b1, "read closed by the target flush");
    wait_cycles(30);
    ctl[5] <= '{state: PortNormal, flush: 1'b0};
    wait_idle("early closure after sent completions");

    // A timeout with one completion accepted and none sent covers the whole read
    queue_peer_read(6, 1, 241, 48'h0000_0999_2000, 128);
    wait_cycles(10);
    queue_chk(1, 6, 241, 16, 1'b1, 1'b0);
    wait_cycles(6);
    first = last_ref[6];
    expect_syn(6, 241, CplCa, 128, 7'h00, cycle + TimeoutTicks * TickPeriod - 2 * TickPeriod,
               cycle + TimeoutTicks * TickPeriod + 2 * TickPeriod + 10);
    err_expected[ErrCplTimeout]++;
    wait_idle("timeout with unsent completion");
    check_cancel(6, first, 1'b1, "read closed by its timeout");
    $display("early closure: synthesized completions cover the accepted but unsent bytes");
  endtask

  // FLUSH OF THE REQUESTER
  task automatic run_requester_flush();
    int unsigned flush_tags[$];
    mem_latency = 300;
    push_pct = 100;
    for (int i = 0; i < 20; i++) begin
      flush_tags.push_back(tag_next[3]);
      queue_host_read(3, i % NumChannels, {20'h0, 16'(900 + i), 12'h100}, 256, 1'b0);
    end
    queue_peer_read(3, 5, 230, 48'h0000_0888_0000, 64);
    queue_peer_read(3, 6, 231, 48'h0000_0888_1000, 64);
    // Port 0 keeps reading through the flush
    for (int i = 0; i < 20; i++) begin
      queue_host_read(0, i % NumChannels, {20'h0, 16'(950 + i), 12'h0}, 128, 1'b0);
    end
    wait_cycles(100);
    // Nothing may come back for port 3
    for (int i = 0; i < flush_tags.size(); i++) begin
      host_exp[3][flush_tags[i]].valid = 1'b0;
      host_open[3]--;
    end
    @(posedge clk);
    ctl[3] <= '{state: PortContained, flush: 1'b1};
    @(posedge clk);
    ctl[3] <= '{state: PortContained, flush: 1'b0};
    queue_chk(5, 3, 230, 16, 1'b0, 1'b0);
    wait_idle("requester flush");
    ctl[3] <= '{state: PortNormal, flush: 1'b0};
    mem_latency = 30;
    for (int i = 0; i < 16; i++) begin
      queue_random_read(3, urand(NumChannels), 512);
    end
    wait_idle("after release");
  endtask

  // NEW READ INSIDE THE QUARANTINE OF A REQUESTER FLUSH
  // Port 5's peer read to port 2 is open with no completion checked when port 5
  // is flushed. Once port 5 is normal again, a read with the same triple is
  // refused: one Completer Abort for its full byte count, and not opened, so it
  // is never forwarded to the target. The old completion is refused too. After
  // the quarantine the triple opens again.
  task automatic run_requester_flush_reread();
    localparam int unsigned Requester = 5;
    localparam int unsigned Target = 2;
    int unsigned flushed;
    int unsigned period;
    period = TimeoutTicks * TickPeriod;
    queue_peer_read(Requester, Target, 232, 48'h0000_0888_2400, 128);
    wait_cycles(10);
    @(posedge clk);
    ctl[Requester] <= '{state: PortContained, flush: 1'b1};
    flushed = cycle;
    @(posedge clk);
    ctl[Requester] <= '{state: PortContained, flush: 1'b0};
    wait_cycles(30);
    ctl[Requester] <= '{state: PortNormal, flush: 1'b0};
    wait_cycles(4);

    queue_peer_read(Requester, Target, 232, 48'h0000_0888_2400, 128, 1'b0);
    expect_syn(Requester, 232, CplCa, 128, 7'h00, cycle, cycle + 20);
    wait_cycles(20);
    queue_chk(Target, Requester, 232, 32, 1'b0, 1'b0);
    wait_idle("read inside the quarantine of a requester flush");
    if (cycle - flushed >= period) begin
      fail($sformatf("requester flush reread: checked %0d cycles after the flush, past the quarantine",
                     cycle - flushed));
    end

    while (cycle < flushed + period + 2 * TickPeriod) @(posedge clk);
    queue_peer_read(Requester, Target, 232, 48'h0000_0888_2400, 128);
    wait_cycles(10);
    queue_chk(Target, Requester, 232, 32, 1'b1, 1'b1);
    wait_idle("read after the quarantine of a requester flush");
  endtask

  // FLUSH OF A REQUESTER HALF-WAY THROUGH A PUSH
  // The egress queue stays bound to a completion from its first beat to its last,
  // so the rest of it must still be pushed after the flush.
  task automatic run_flush_mid_push();
    int unsigned tag;
    int unsigned waited;
    mem_latency = 30;
    push_pct = 30;
    tag = tag_next[3];
    queue_host_read(3, 0, {20'h0, 16'd990, 12'h0}, 256, 1'b0);
    waited = 0;
    while (!in_tlp[3] && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (!in_tlp[3]) begin
      fail("flush mid push: no completion started on port 3");
    end
    host_exp[3][tag].valid = 1'b0;
    host_open[3]--;
    @(posedge clk);
    ctl[3] <= '{state: PortContained, flush: 1'b1};
    @(posedge clk);
    ctl[3] <= '{state: PortContained, flush: 1'b0};
    waited = 0;
    while (in_tlp[3] && waited < 400) begin
      @(posedge clk);
      waited++;
    end
    if (in_tlp[3]) begin
      fail("flush mid push: port 3's completion was cut at the flush");
    end
    wait_idle("flush mid push");
    ctl[3] <= '{state: PortNormal, flush: 1'b0};
    push_pct = 100;
    for (int i = 0; i < 4; i++) begin
      queue_random_read(3, urand(NumChannels), 512);
    end
    wait_idle("after the flush mid push");
  endtask

  // A COMPLETION QUEUED LONGER THAN THE QUARANTINE
  // The requester's queue stops with an accepted completion of a timed-out read
  // in it. The cancellation must outlast the quarantine, the slot must stay out
  // of reuse while the completion waits, and be free again once it has left.
  task automatic run_late_cancel();
    localparam int unsigned Requester = 7;
    localparam int unsigned Target = 1;
    peer_ref_t stale;
    peer_ref_t fresh;
    int unsigned period;
    period = TimeoutTicks * TickPeriod;
    pop_hold[Requester] = 1'b1;
    queue_peer_read(Requester, Target, 250, 48'h0000_0aaa_0000, 128);
    wait_cycles(10);
    queue_chk(Target, Requester, 250, 16, 1'b1, 1'b0);
    wait_cycles(6);
    stale = last_ref[Requester];
    expect_syn(Requester, 250, CplCa, 128, 7'h00, cycle + period - 2 * TickPeriod,
               cycle + period + 2 * TickPeriod + 10);
    err_expected[ErrCplTimeout]++;
    wait_idle("timeout with a queued completion");
    wait_cycles(2 * period);
    check_cancel(Requester, stale, 1'b1, "completion queued past the quarantine");

    // The same triple opens again, in another slot
    queue_peer_read(Requester, Target, 250, 48'h0000_0aaa_0000, 64);
    wait_cycles(10);
    queue_chk(Target, Requester, 250, 16, 1'b1, 1'b1);
    wait_cycles(6);
    fresh = last_ref[Requester];
    if (fresh.slot == stale.slot) begin
      fail("a slot was reused while a completion of it was queued");
    end
    check_cancel(Requester, stale, 1'b1, "after a new read with the same tag");
    check_cancel(Requester, fresh, 1'b0, "the new read");
    pop_hold[Requester] = 1'b0;
    while (!transit_empty()) @(posedge clk);
    wait_cycles(4);
    if (u_dut.slot[Requester][stale.slot].queued != '0 ||
        u_dut.slot[Requester][stale.slot].inflight != '0) begin
      fail("the slot of the cancelled completion is still held after it left");
    end
    wait_idle("late cancellation");
    $display("late cancellation: a completion queued for three timeout periods stayed cancelled");
  endtask

  // A LAST COMPLETION DROPPED BY THE TARGET'S FLUSH
  // The read is closed by its last completion, which the target's flush then
  // drops before it reaches the egress queue. The requester gets a UR instead.
  task automatic run_dropped_last();
    localparam int unsigned Requester = 7;
    localparam int unsigned Target = 1;
    push_hold[Target] = 1'b1;
    queue_peer_read(Requester, Target, 251, 48'h0000_0aaa_1000, 64);
    wait_cycles(10);
    queue_chk(Target, Requester, 251, 16, 1'b1, 1'b1);
    wait_cycles(6);
    expect_syn(Requester, 251, CplUr, 64, 7'h00, cycle, cycle + 40);
    @(posedge clk);
    ctl[Target] <= '{state: PortContained, flush: 1'b1};
    @(posedge clk);
    ctl[Target] <= '{state: PortContained, flush: 1'b0};
    wait_cycles(30);
    ctl[Target] <= '{state: PortNormal, flush: 1'b0};
    push_hold[Target] = 1'b0;
    wait_idle("last completion dropped by the target flush");
  endtask

  // SENT REPORT IN THE CYCLE OF THE TARGET FLUSH
  // 128 bytes in two completions. The last one is accepted and held at the target,
  // so the slot is free when the target is flushed, and the first one's sent
  // report lands in the flush cycle. The UR covers only the second half.
  task automatic run_sent_at_target_flush();
    localparam int unsigned Requester = 6;
    localparam int unsigned Target = 2;
    peer_ref_t first;
    queue_peer_read(Requester, Target, 252, 48'h0000_0aaa_2000, 128);
    wait_cycles(10);
    queue_chk(Target, Requester, 252, 16, 1'b1, 1'b0);
    wait_cycles(8);
    first = last_ref[Requester];
    push_hold[Target] = 1'b1;
    queue_chk(Target, Requester, 252, 16, 1'b1, 1'b1);
    wait_cycles(6);
    expect_syn(Requester, 252, CplUr, 64, 7'h40, cycle, cycle + 40);
    @(posedge clk);
    ctl[Target] <= '{state: PortContained, flush: 1'b1};
    peer_sent[Requester] <= '{
        peer: first,
        byte_count: 12'd128,
        lower_addr: 7'h00,
        length: 10'd16,
        popped: '0
    };
    @(posedge clk);
    ctl[Target] <= '{state: PortContained, flush: 1'b0};
    peer_sent[Requester] <= '0;
    wait_cycles(30);
    ctl[Target] <= '{state: PortNormal, flush: 1'b0};
    push_hold[Target] = 1'b0;
    wait_idle("sent report in the cycle of the target flush");
  endtask

  // QUARANTINE HELD FOR COMPLETIONS QUEUED AT THE TARGET
  // A read times out while a completion for it waits in the target's completion
  // queue. The record expires with that completion still queued, and a new read
  // of the same triple opens. The old completion must still be refused when it
  // reaches the head, and the new read's completion, queued behind it, accepted.
  task automatic run_held_quarantine();
    localparam int unsigned Requester = 5;
    localparam int unsigned Target = 3;
    int unsigned period;
    int unsigned opened;
    period = TimeoutTicks * TickPeriod;
    opened = cycle;
    queue_peer_read(Requester, Target, 253, 48'h0000_0aaa_3000, 64);
    expect_syn(Requester, 253, CplCa, 64, 7'h00, opened + period - TickPeriod,
               opened + period + 2 * TickPeriod + 10);
    err_expected[ErrCplTimeout]++;
    wait_idle("read closed by its timeout");

    // The late completion arrives and waits past the end of the quarantine
    cpl_count[Target].committed <= cpl_count[Target].committed + 1'b1;
    wait_cycles(period + 2 * TickPeriod);
    queue_peer_read(Requester, Target, 253, 48'h0000_0aaa_3000, 64);
    wait_cycles(10);
    cpl_count[Target].committed <= cpl_count[Target].committed + 1'b1;
    queue_chk(Target, Requester, 253, 16, 1'b0, 1'b0);
    wait_cycles(8);
    cpl_count[Target].oldest <= cpl_count[Target].oldest + 1'b1;
    @(posedge clk);
    queue_chk(Target, Requester, 253, 16, 1'b1, 1'b1);
    wait_cycles(8);
    cpl_count[Target].oldest <= cpl_count[Target].oldest + 1'b1;
    wait_idle("completion queued through the end of the quarantine");
    $display("held quarantine: the old completion was refused and the new read's accepted");
  endtask

  // QUARANTINE HELD WHILE A LATER COMPLETION PASSES
  // As above, but the old completion waits in the target's queue while the new
  // read's completion, committed after the end of the quarantine, passes it. The
  // new one must be accepted although the oldest index has not reached the mark,
  // and the old one refused when it leaves after it.
  task automatic run_held_quarantine_passed();
    localparam int unsigned Requester = 5;
    localparam int unsigned Target = 3;
    int unsigned period;
    int unsigned opened;
    period = TimeoutTicks * TickPeriod;
    opened = cycle;
    queue_peer_read(Requester, Target, 252, 48'h0000_0aaa_4000, 64);
    expect_syn(Requester, 252, CplCa, 64, 7'h00, opened + period - TickPeriod,
               opened + period + 2 * TickPeriod + 10);
    err_expected[ErrCplTimeout]++;
    wait_idle("read closed by its timeout");

    cpl_count[Target].committed <= cpl_count[Target].committed + 1'b1;
    wait_cycles(period + 2 * TickPeriod);
    queue_peer_read(Requester, Target, 252, 48'h0000_0aaa_4000, 64);
    wait_cycles(10);
    cpl_count[Target].committed <= cpl_count[Target].committed + 1'b1;
    queue_chk(Target, Requester, 252, 16, 1'b1, 1'b1, 1);
    wait_cycles(8);
    queue_chk(Target, Requester, 252, 16, 1'b0, 1'b0);
    wait_cycles(8);
    // Both completions have left, and the oldest index steps by one a cycle
    cpl_count[Target].oldest <= cpl_count[Target].oldest + 1'b1;
    @(posedge clk);
    cpl_count[Target].oldest <= cpl_count[Target].oldest + 1'b1;
    wait_idle("completion passing one queued through the end of the quarantine");
    $display("held quarantine: a later completion passed the refused one and was accepted");
  endtask

  // QUARANTINE END
  // The receive unit counts a completion as committed two cycles after its last
  // beat at the port, so each case moves the target's commit count two cycles
  // after the beat it stands for. The ticks are periodic, and the move of the
  // peer read on its target's link gives its timeout and the end of its quarantine.
  int unsigned tick_cycle;

  always @(posedge clk) begin
    if (tick) begin
      tick_cycle <= cycle;
    end
  end

  // The read expires at the first tick at least one period after its request
  // moved on its target's link. Its target's fence is done, so it closes in the
  // cycle after that tick, and its quarantine ends at the first tick at least one
  // period after the closure.
  function automatic int unsigned expiry_tick(int unsigned moved);
    int unsigned period;
    int unsigned since_tick;
    period = TimeoutTicks * TickPeriod;
    since_tick = (moved + TickPeriod - (tick_cycle % TickPeriod)) % TickPeriod;
    return (since_tick == 0) ? moved + period : moved + period + TickPeriod - since_tick;
  endfunction

  function automatic int unsigned quarantine_end(int unsigned moved);
    int unsigned closed;
    closed = expiry_tick(moved) + 1;
    return closed + TimeoutTicks * TickPeriod + TickPeriod - 1;
  endfunction

  // A read times out, and a late completion's last beat reaches the target's
  // port two cycles before to one cycle after the end of its quarantine. A new
  // read of the same triple then opens. The old completion must be refused when
  // its beat was in the cycle of the end or earlier, and taken by the new read
  // when it was later.
  task automatic run_quarantine_end();
    localparam int unsigned Requester = 7;
    localparam int unsigned Target = 2;
    localparam int unsigned FirstTag = 120;
    int unsigned period;
    period = TimeoutTicks * TickPeriod;
    for (int offset = -2; offset <= 1; offset++) begin
      int unsigned tag;
      int unsigned opened;
      int unsigned ends;
      int unsigned beat;
      bit dropped;
      tag = FirstTag + 32'(offset + 2);
      dropped = (offset <= 0);
      opened = cycle;
      queue_peer_read(Requester, Target, tag, {20'h0, 16'h0ddd, 4'(offset + 2), 8'h00}, 64);
      expect_syn(Requester, tag, CplCa, 64, 7'h00, opened + period - TickPeriod,
                 opened + period + 2 * TickPeriod + 10);
      err_expected[ErrCplTimeout]++;
      while (move_cycle[Requester][tag] == 0) @(posedge clk);
      wait_cycles(2);
      ends = quarantine_end(move_cycle[Requester][tag]);
      beat = 32'(int'(ends) + offset);

      // Last beat of the old read's completion at the target's port
      while (cycle < beat + 1) @(posedge clk);
      if (cycle != beat + 1) begin
        fail($sformatf("quarantine end: late completion missed cycle %0d", beat));
      end
      cpl_count[Target].committed <= cpl_count[Target].committed + 1'b1;
      wait_cycles(10);

      queue_peer_read(Requester, Target, tag, {20'h0, 16'h0ddd, 4'(offset + 2), 8'h00}, 64);
      wait_cycles(10);
      cpl_count[Target].committed <= cpl_count[Target].committed + 1'b1;
      queue_chk(Target, Requester, tag, 16, !dropped, !dropped);
      wait_cycles(8);
      cpl_count[Target].oldest <= cpl_count[Target].oldest + 1'b1;
      @(posedge clk);
      queue_chk(Target, Requester, tag, 16, dropped, dropped);
      wait_cycles(8);
      cpl_count[Target].oldest <= cpl_count[Target].oldest + 1'b1;
      wait_idle($sformatf("late completion %0d cycles from the end of the quarantine", offset));
    end
    $display("quarantine end: completions up to the ending tick refused, later ones taken");
  endtask

  // COMPLETIONS HELD AT THE TARGET THROUGH A FLUSH OF THE REQUESTER
  // Two reads of port 4 to port 6 have completions accepted and held at the
  // target: the first of two for tag 244, the only one for tag 245. Port 4 is
  // flushed and normal again before the target pushes them. Both reads must be
  // closed without a completion, both slots must cancel what arrives later and
  // stay out of reuse until it has left, the open read's triple must be
  // quarantined, and new reads with the same tags must take other slots.
  task automatic run_requester_flush_in_transit();
    localparam int unsigned Requester = 4;
    localparam int unsigned Target = 6;
    localparam int unsigned Other = 5;
    peer_ref_t open_ref;
    peer_ref_t done_ref;
    peer_ref_t fresh_ref;
    int unsigned opened;
    push_hold[Target] = 1'b1;
    queue_peer_read(Requester, Target, 244, 48'h0000_0bbb_0000, 128);
    queue_peer_read(Requester, Target, 245, 48'h0000_0bbb_1000, 64);
    wait_cycles(10);
    queue_chk(Target, Requester, 244, 16, 1'b1, 1'b0);
    wait_cycles(6);
    open_ref = last_ref[Requester];
    queue_chk(Target, Requester, 245, 16, 1'b1, 1'b1);
    wait_cycles(6);
    done_ref = last_ref[Requester];
    check_cancel(Requester, done_ref, 1'b0, "read closed by its last completion");

    @(posedge clk);
    ctl[Requester] <= '{state: PortContained, flush: 1'b1};
    @(posedge clk);
    ctl[Requester] <= '{state: PortContained, flush: 1'b0};
    wait_cycles(30);
    ctl[Requester] <= '{state: PortNormal, flush: 1'b0};
    wait_cycles(4);
    check_cancel(Requester, open_ref, 1'b1, "open read closed by the requester flush");
    check_cancel(Requester, done_ref, 1'b1, "finished read whose last completion is held");
    if (u_dut.slot[Requester][open_ref.slot].inflight == '0 ||
        u_dut.slot[Requester][done_ref.slot].inflight == '0) begin
      fail("the requester flush forgot completions held at the target");
    end

    // The open read's triple is quarantined, and a late completion for it is refused
    opened = cycle;
    queue_peer_read(Requester, Target, 244, 48'h0000_0bbb_2000, 32, 1'b0);
    expect_syn(Requester, 244, CplCa, 32, 7'h00, opened, opened + 20);
    wait_cycles(10);
    queue_chk(Target, Requester, 244, 8, 1'b0, 1'b0);
    wait_idle("read quarantined after the requester flush");

    // The finished read left no record, so its tag opens again, in another slot.
    // So does the open read's tag towards another target.
    queue_peer_read(Requester, Target, 245, 48'h0000_0bbb_3000, 64);
    wait_cycles(10);
    queue_chk(Target, Requester, 245, 16, 1'b1, 1'b1);
    wait_cycles(6);
    fresh_ref = last_ref[Requester];
    if (fresh_ref.slot == done_ref.slot || fresh_ref.slot == open_ref.slot) begin
      fail("a slot was reused while a completion of it was held at the target");
    end
    check_cancel(Requester, fresh_ref, 1'b0, "the new read with a reused tag");
    queue_peer_read(Requester, Other, 244, 48'h0000_0bbb_4000, 16);
    wait_cycles(10);
    queue_chk(Other, Requester, 244, 4, 1'b1, 1'b1);
    wait_cycles(6);
    fresh_ref = last_ref[Requester];
    if (fresh_ref.slot == done_ref.slot || fresh_ref.slot == open_ref.slot) begin
      fail("a slot was reused while a completion of it was held at the target");
    end

    // The target pushes the held completions, which the transmit unit drops on
    // the cancel records, and only then are the slots free
    push_hold[Target] = 1'b0;
    while (push_wait[Target].size() != 0) @(posedge clk);
    check_cancel(Requester, open_ref, 1'b1, "held completion pushed after the flush");
    check_cancel(Requester, done_ref, 1'b1, "held last completion pushed after the flush");
    while (!transit_empty()) @(posedge clk);
    wait_cycles(4);
    if (u_dut.slot[Requester][open_ref.slot].inflight != '0 ||
        u_dut.slot[Requester][open_ref.slot].queued != '0 ||
        u_dut.slot[Requester][done_ref.slot].inflight != '0 ||
        u_dut.slot[Requester][done_ref.slot].queued != '0) begin
      fail("a slot is still held after its cancelled completions left");
    end
    wait_idle("completions held at the target through a requester flush");
    $display("requester flush: completions held at the target stayed cancelled");
  endtask

  // HEADER FLAG OF ERROR REPORTS
  // The unit keeps no TLP header of a read, so its reports carry none.
  int unsigned report_headers_checked;

  initial report_headers_checked = 0;

  always @(posedge clk) begin
    if (rst_n && err.valid) begin
      report_headers_checked++;
      if (err.has_hdr || err.hdr != '0) begin
        fail($sformatf(
             "port %0d: error report of type %0d claims a header (has_hdr %0d)",
             err.port,
             err.err,
             err.has_hdr
             ));
      end
    end
  end

  // R ERRORS OF A FLUSHED REQUESTER
  // Port 4's reads with R errors (SLVERR or DECERR, on one beat or on every
  // beat) are still in flight when port 4 is flushed, and in a second round
  // they have landed and wait with their Completer Aborts behind port 4's full
  // completion queue. No completion may come for them, and each must be
  // reported once as ErrAxiR, without a header.
  task automatic run_requester_flush_rerr();
    localparam int unsigned Requester = 4;
    int unsigned tags[$];
    int unsigned waited;
    longint unsigned ar_start;
    mem_latency = 300;
    push_pct = 100;
    for (int round = 0; round < 2; round++) begin
      tags.delete();
      if (round == 1) begin
        mem_latency = 20;
        syn_full[Requester] = 1'b1;
      end
      ar_start = ar_count;
      for (int i = 0; i < 4; i++) begin
        logic [AddrWidth-1:0] start;
        start = {20'h0, 16'(1200 + 8 * round + i), 12'h40};
        start[ErrorEveryBit] = (i % 2 == 0);
        start[ErrorDecBit] = (i >= 2);
        tags.push_back(tag_next[Requester]);
        queue_host_read(Requester, (i + round) % NumChannels, start, 32 + 140 * i, 1'b1);
      end
      // Round 0 flushes once every AR is out and before any R, round 1 once
      // every R has landed
      waited = 0;
      while (waited < 2000 && (ar_count - ar_start < 4 || (round == 1 && mem_busy()))) begin
        @(posedge clk);
        waited++;
      end
      if (round == 1) begin
        wait_cycles(20);
      end
      if (waited >= 2000) begin
        fail($sformatf("flushed R errors: round %0d reads not issued", round));
      end
      for (int i = 0; i < tags.size(); i++) begin
        syn_exp[Requester][tags[i]].valid = 1'b0;
        syn_open--;
      end
      @(posedge clk);
      ctl[Requester] <= '{state: PortContained, flush: 1'b1};
      @(posedge clk);
      ctl[Requester] <= '{state: PortContained, flush: 1'b0};
      @(posedge clk);
      syn_full[Requester] = 1'b0;
      wait_idle($sformatf("R errors of a flushed requester, round %0d", round));
      ctl[Requester] <= '{state: PortNormal, flush: 1'b0};
      @(posedge clk);
    end
    mem_latency = 30;
  endtask

  // COMPLETION FENCE OF AN EXPIRED READ
  // A sent peer read that expires stays open until its target's fence of the
  // expiry tick is done: done[0] up to the next tick, done[1] up to the tick
  // after it, at which the read closes without the fence. A completion is still
  // taken while it waits.
  task automatic wait_move(int unsigned port, int unsigned tag);
    while (move_cycle[port][tag] == 0) @(posedge clk);
    wait_cycles(2);
  endtask

  task automatic wait_until(int unsigned at);
    while (cycle < at) @(posedge clk);
  endtask

  task automatic run_fence_wait();
    localparam int unsigned Requester = 1;
    localparam int unsigned Target = 3;
    localparam int unsigned FirstTag = 100;
    int unsigned expiry;
    int unsigned set_at;

    // The fence of the expiry tick is done four cycles after it, then four
    // cycles after the next tick
    for (int unsigned round = 0; round < 2; round++) begin
      cpl_fence[Target] <= '0;
      queue_peer_read(Requester, Target, FirstTag + round, 48'h0000_0eee_0000, 64);
      wait_move(Requester, FirstTag + round);
      expiry = expiry_tick(move_cycle[Requester][FirstTag+round]);
      set_at = expiry + round * TickPeriod + 4;
      expect_syn(Requester, FirstTag + round, CplCa, 64, 7'h00, set_at + 1, set_at + 15);
      err_expected[ErrCplTimeout]++;
      wait_until(set_at - 1);
      cpl_fence[Target] <= (round == 0) ? 2'b01 : 2'b10;
      wait_idle($sformatf("fence done %0d ticks after the expiry", round));
    end

    // No fence: the read closes at the second tick after its expiry
    cpl_fence[Target] <= '0;
    queue_peer_read(Requester, Target, FirstTag + 2, 48'h0000_0eee_1000, 64);
    wait_move(Requester, FirstTag + 2);
    expiry = expiry_tick(move_cycle[Requester][FirstTag+2]);
    expect_syn(Requester, FirstTag + 2, CplCa, 64, 7'h00, expiry + 2 * TickPeriod,
               expiry + 2 * TickPeriod + 15);
    err_expected[ErrCplTimeout]++;
    wait_idle("fence never done");

    // A completion taken while the read waits, then its last one
    queue_peer_read(Requester, Target, FirstTag + 3, 48'h0000_0eee_2000, 128);
    wait_move(Requester, FirstTag + 3);
    expiry = expiry_tick(move_cycle[Requester][FirstTag+3]);
    wait_until(expiry + 3);
    queue_chk(Target, Requester, FirstTag + 3, 16, 1'b1, 1'b0);
    wait_until(expiry + TickPeriod + 3);
    queue_chk(Target, Requester, FirstTag + 3, 16, 1'b1, 1'b1);
    wait_idle("last completion taken while the fence is waited for");

    // A completion taken while the read waits, and none after it. Nothing was
    // sent, so the Completer Abort covers the whole read.
    queue_peer_read(Requester, Target, FirstTag + 4, 48'h0000_0eee_3000, 128);
    wait_move(Requester, FirstTag + 4);
    expiry = expiry_tick(move_cycle[Requester][FirstTag+4]);
    expect_syn(Requester, FirstTag + 4, CplCa, 128, 7'h00, expiry + 2 * TickPeriod,
               expiry + 2 * TickPeriod + 15);
    err_expected[ErrCplTimeout]++;
    wait_until(expiry + 5);
    queue_chk(Target, Requester, FirstTag + 4, 16, 1'b1, 1'b0);
    wait_idle("completion taken while the fence is waited for");
    cpl_fence[Target] <= '1;
    $display("completion fence: expired reads wait for it up to the second tick");
  endtask

  // TIMEOUTS OF A FLUSHED REQUESTER
  // Port 5's closures wait behind its full synthesized completion queue when
  // port 5 is flushed. Three reads go to a target whose fence is done, and one
  // to a target whose fence never is. A read answered as timed out before the
  // flush is reported once as ErrCplTimeout and gets no completion, also when
  // its closure is still settling at the flush. One still open, or waiting for
  // its fence, closes with the flush and is not reported.
  localparam int unsigned FlushedRequester = 5;
  int unsigned closing_seen;
  int unsigned pending_seen;

  // Closures of the requester in the cycle of its flush, sampled between edges
  always @(negedge clk) begin
    if (rst_n && ctl[FlushedRequester].flush) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (u_dut.slot[FlushedRequester][s].state == cal_drd_pkg::SlotClosing) begin
          closing_seen++;
        end
        if (u_dut.slot[FlushedRequester][s].state == cal_drd_pkg::SlotSyn) begin
          pending_seen++;
        end
      end
    end
  end

  task automatic run_fence_requester_flush();
    localparam int unsigned Requester = FlushedRequester;
    localparam int unsigned Done = 2;
    localparam int unsigned Never = 7;
    localparam int unsigned FirstTag = 60;
    int unsigned delays[4] = '{1, 2, 3, 15};
    closing_seen = 0;
    pending_seen = 0;
    for (int unsigned round = 0; round < 4; round++) begin
      int unsigned tags[4];
      int unsigned expiry[4];
      int unsigned flush_at;
      int unsigned reported;
      for (int unsigned i = 0; i < 4; i++) begin
        tags[i] = FirstTag + 4 * round + i;
      end
      syn_full[Requester] = 1'b1;
      cpl_fence[Never] <= '0;
      for (int unsigned i = 0; i < 4; i++) begin
        queue_peer_read(Requester, (i == 3) ? Never : Done, tags[i],
                        {20'h0, 16'h0fff, 4'(i), 8'h00}, 32);
      end
      for (int unsigned i = 0; i < 4; i++) begin
        wait_move(Requester, tags[i]);
        expiry[i] = expiry_tick(move_cycle[Requester][tags[i]]);
      end

      // A read is answered as timed out in the cycle after its expiry tick, or
      // at the second tick without its fence, and the flush wins in that cycle
      flush_at = expiry[0] + delays[round];
      reported = 0;
      for (int unsigned i = 0; i < 4; i++) begin
        int unsigned closed;
        closed = (i == 3) ? expiry[i] + 2 * TickPeriod : expiry[i] + 1;
        if (flush_at > closed) begin
          reported++;
        end
      end
      err_expected[ErrCplTimeout] += reported;

      wait_until(flush_at - 1);
      ctl[Requester] <= '{state: PortContained, flush: 1'b1};
      @(posedge clk);
      ctl[Requester] <= '{state: PortContained, flush: 1'b0};
      wait_cycles(4);
      syn_full[Requester] = 1'b0;
      cpl_fence[Never] <= '1;
      wait_idle($sformatf("timeouts of a flushed requester, %0d cycles after the expiry",
                          delays[round]));
      $display("flush %0d cycles after the expiry: %0d timeouts reported", delays[round],
               reported);
      ctl[Requester] <= '{state: PortNormal, flush: 1'b0};
      @(posedge clk);
    end
    if (closing_seen == 0 || pending_seen == 0) begin
      fail($sformatf("flushed timeouts: %0d settling and %0d waiting closures seen at a flush",
                     closing_seen, pending_seen));
    end
  endtask

  // COMPLETIONS RECEIVED BY THE EXPIRY
  // Port 3's reads to port 6. A completion that the target received before the
  // read's expiry tick completes the read however long it waits before its
  // check, here past the second tick after the expiry with the fence done four
  // cycles after the expiry. A completion received after the fence was done is
  // not counted, and a read without a completion received in time still times
  // out at its fence or at the second tick.
  localparam int unsigned PendRequester = 3;
  localparam int unsigned PendTarget = 6;

  // Open a sent read and return its expiry tick, with the fence of the target not done
  task automatic open_sent_read(int unsigned tag, logic [AddrWidth-1:0] start, int unsigned size,
                                output int unsigned expiry);
    cpl_fence[PendTarget] <= '0;
    queue_peer_read(PendRequester, PendTarget, tag, start, size);
    wait_move(PendRequester, tag);
    expiry = expiry_tick(move_cycle[PendRequester][tag]);
  endtask

  // A sent read whose first completion is received 20 cycles before its expiry,
  // with its fence done 3 cycles after the expiry
  task automatic open_received_read(int unsigned tag, logic [AddrWidth-1:0] start,
                                    int unsigned size, output int unsigned expiry);
    open_sent_read(tag, start, size, expiry);
    wait_until(expiry - 20);
    receive_cpl(PendTarget, PendRequester, tag);
    wait_until(expiry + 3);
    cpl_fence[PendTarget] <= '1;
  endtask

  task automatic run_pending_in_time();
    int unsigned expiry;
    open_received_read(130, 48'h0000_0f00_0000, 64, expiry);
    wait_until(expiry + 2 * TickPeriod + 30);
    queue_chk(PendTarget, PendRequester, 130, 16, 1'b1, 1'b1, 0, 1'b0);
    wait_idle("completion received in time, checked past the second tick");
    $display("pending completions: one received in time was checked %0d cycles after the expiry",
             2 * TickPeriod + 30);
  endtask

  // Two reads expire together: one has a completion received in time, the
  // other none. The silent one closes at its fence in the first round and at
  // the second tick in the second, and the other stays open for its completion.
  task automatic run_pending_silent_read();
    for (int unsigned round = 0; round < 2; round++) begin
      int unsigned held_tag;
      int unsigned silent_tag;
      int unsigned held_expiry;
      int unsigned silent_expiry;
      int unsigned fence_at;
      held_tag = 131 + 2 * round;
      silent_tag = 132 + 2 * round;
      cpl_fence[PendTarget] <= '0;
      queue_peer_read(PendRequester, PendTarget, held_tag, 48'h0000_0f01_0000 + 48'(4096 * round),
                      64);
      queue_peer_read(PendRequester, PendTarget, silent_tag,
                      48'h0000_0f02_0000 + 48'(4096 * round), 64);
      wait_move(PendRequester, held_tag);
      wait_move(PendRequester, silent_tag);
      held_expiry = expiry_tick(move_cycle[PendRequester][held_tag]);
      silent_expiry = expiry_tick(move_cycle[PendRequester][silent_tag]);
      wait_until(held_expiry - 20);
      receive_cpl(PendTarget, PendRequester, held_tag);
      if (round == 0) begin
        fence_at = silent_expiry + 4;
        expect_syn(PendRequester, silent_tag, CplCa, 64, 7'h00, fence_at + 1, fence_at + 15);
        wait_until(fence_at - 1);
        cpl_fence[PendTarget] <= '1;
      end else begin
        expect_syn(PendRequester, silent_tag, CplCa, 64, 7'h00, silent_expiry + 2 * TickPeriod,
                   silent_expiry + 2 * TickPeriod + 15);
      end
      err_expected[ErrCplTimeout]++;
      wait_until(held_expiry + 2 * TickPeriod + 30);
      queue_chk(PendTarget, PendRequester, held_tag, 16, 1'b1, 1'b1, 0, 1'b0);
      wait_idle($sformatf("silent read closed at its %s, the other kept open",
                          (round == 0) ? "fence" : "second tick"));
    end
    cpl_fence[PendTarget] <= '1;
  endtask

  // 128 bytes in two completions. The first is received in time, the second
  // after the fence was done. The first is checked and sent, and once it has
  // left the read times out with a Completer Abort for the last 64 bytes, by
  // the second tick. The second is checked after that and refused.
  task automatic run_pending_late_receipt();
    int unsigned expiry;
    int unsigned released;
    open_received_read(135, 48'h0000_0f03_0000, 128, expiry);
    wait_until(expiry + 8);
    receive_cpl(PendTarget, PendRequester, 135);
    wait_until(expiry + 10);
    left_hold[PendTarget] = 1'b1;
    queue_chk(PendTarget, PendRequester, 135, 16, 1'b1, 1'b0, 0, 1'b0);
    wait_cycles(6);
    send_report(PendRequester, last_ref[PendRequester], 128, 7'h00, 16);
    wait_cycles(2);
    released = cycle;
    left_hold[PendTarget] = 1'b0;
    expect_syn(PendRequester, 135, CplCa, 64, 7'h40, released + 1,
               expiry + 2 * TickPeriod + 15);
    err_expected[ErrCplTimeout]++;
    wait_until(expiry + 2 * TickPeriod + 30);
    queue_chk(PendTarget, PendRequester, 135, 16, 1'b0, 1'b0, 0, 1'b0);
    wait_idle("completion received after the fence not counted");
  endtask

  // 128 bytes in two completions, only the first received in time. It is
  // checked and sent, and stays in the target's queue past the second tick. The
  // Completer Abort for the last 64 bytes comes only after it has left.
  task automatic run_pending_part_received();
    int unsigned expiry;
    int unsigned released;
    open_received_read(137, 48'h0000_0f04_0000, 128, expiry);
    wait_until(expiry + 10);
    left_hold[PendTarget] = 1'b1;
    queue_chk(PendTarget, PendRequester, 137, 16, 1'b1, 1'b0, 0, 1'b0);
    wait_cycles(6);
    send_report(PendRequester, last_ref[PendRequester], 128, 7'h00, 16);
    wait_until(expiry + 2 * TickPeriod + 30);
    released = cycle;
    expect_syn(PendRequester, 137, CplCa, 64, 7'h40, released + 1, released + 20);
    err_expected[ErrCplTimeout]++;
    left_hold[PendTarget] = 1'b0;
    wait_idle("Completer Abort for the rest after the first completion left");
  endtask

  // A flush of the requester and one of the target close a read whose fence is
  // done while its completion received in time is still counted. The requester
  // flush ends it without a completion or report, the target flush with a UR.
  task automatic run_pending_flushes();
    int unsigned expiry;
    open_received_read(138, 48'h0000_0f05_0000, 64, expiry);
    wait_until(expiry + 20);
    ctl[PendRequester] <= '{state: PortContained, flush: 1'b1};
    @(posedge clk);
    ctl[PendRequester] <= '{state: PortContained, flush: 1'b0};
    wait_cycles(30);
    ctl[PendRequester] <= '{state: PortNormal, flush: 1'b0};
    queue_chk(PendTarget, PendRequester, 138, 16, 1'b0, 1'b0, 0, 1'b0);
    wait_idle("requester flush with a completion counted");

    open_received_read(139, 48'h0000_0f06_0000, 64, expiry);
    wait_until(expiry + 20);
    expect_syn(PendRequester, 139, CplUr, 64, 7'h00, cycle, cycle + 40);
    ctl[PendTarget] <= '{state: PortContained, flush: 1'b1};
    @(posedge clk);
    ctl[PendTarget] <= '{state: PortContained, flush: 1'b0};
    wait_cycles(30);
    ctl[PendTarget] <= '{state: PortNormal, flush: 1'b0};
    wait_idle("target flush with a completion counted");
    $display("pending completions: flushes close the read as before");
  endtask

  task automatic check_report_headers();
    if (report_headers_checked == 0) begin
      fail("no error report came, so the header flag was never checked");
    end
  endtask

  // EVERY FREE SLOT QUARANTINED
  // Port 2 fills its slots: the first and the last read go to port 5 and stay
  // open, the others go to port 6, which is then contained. Every free slot
  // then holds a live quarantine record, and a new read must take a free one
  // and leave both open reads alone until they time out. A new peer read then
  // waits until a record expires.
  task automatic run_quarantined_slots();
    localparam int unsigned Requester = 2;
    localparam int unsigned FirstTag = 160;
    int unsigned period;
    int unsigned opened;
    int unsigned flushed;
    period = TimeoutTicks * TickPeriod;
    // Records left by earlier phases expire first, so that every slot is clean
    wait_cycles(period + 2 * TickPeriod + 10);
    opened = cycle;
    for (int unsigned index = 0; index < NumSlots; index++) begin
      int unsigned target;
      target = (index == 0 || index == NumSlots - 1) ? 5 : 6;
      queue_peer_read(Requester, target, FirstTag + index,
                      {20'h0, 16'(index), 12'h000}, 16);
    end
    err_expected[ErrCplTimeout] += 2;
    while (req_q[Requester].size() != 0) @(posedge clk);
    wait_cycles(4);

    for (int unsigned index = 1; index < NumSlots - 1; index++) begin
      expect_syn(Requester, FirstTag + index, CplUr, 16, 7'h00, cycle, cycle + 200);
    end
    @(posedge clk);
    ctl[6] <= '{state: PortContained, flush: 1'b1};
    @(posedge clk);
    ctl[6] <= '{state: PortContained, flush: 1'b0};
    wait_cycles(4);
    for (int unsigned index = 0; index < 4; index++) begin
      queue_host_read(Requester, index % NumChannels, {20'h0, 16'(1200 + index), 12'h040}, 64,
                      1'b0);
    end
    flushed = cycle;
    wait_cycles(30);
    ctl[6] <= '{state: PortNormal, flush: 1'b0};

    // The two reads to port 5 time out one period after they moved on its link
    while (move_cycle[Requester][FirstTag+NumSlots-1] == 0) @(posedge clk);
    expect_syn(Requester, FirstTag, CplCa, 16, 7'h00, move_cycle[Requester][FirstTag] + period,
               move_cycle[Requester][FirstTag] + period + 2 * TickPeriod + 10);
    expect_syn(Requester, FirstTag + NumSlots - 1, CplCa, 16, 7'h00,
               move_cycle[Requester][FirstTag+NumSlots-1] + period,
               move_cycle[Requester][FirstTag+NumSlots-1] + period + 2 * TickPeriod + 10);

    // Every free slot holds a live record, so a read with a quarantined triple
    // still gets its Completer Abort at once, while a new peer read waits for
    // a record to expire rather than take a slot whose record it could replace
    while (syn_exp[Requester][FirstTag + 1].valid) @(posedge clk);
    queue_peer_read(Requester, 6, FirstTag + 1, 48'h0000_0ccc_0000, 8, 1'b0);
    expect_syn(Requester, FirstTag + 1, CplCa, 8, 7'h00, cycle, cycle + 40);
    queue_peer_read(Requester, 7, FirstTag + NumSlots, 48'h0000_0ccc_1000, 64);
    while (req_q[Requester].size() != 0) @(posedge clk);
    if (cycle < flushed + period - TickPeriod || cycle > flushed + period + 2 * TickPeriod + 10) begin
      fail($sformatf("peer read waiting for a clean slot taken at cycle %0d, flush at %0d",
                     cycle, flushed));
    end
    wait_cycles(10);
    queue_chk(7, Requester, FirstTag + NumSlots, 16, 1'b1, 1'b1);
    wait_idle("every free slot quarantined");
  endtask


endmodule
