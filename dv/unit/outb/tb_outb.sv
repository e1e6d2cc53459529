// Unit test of the CPU path against models of the egress queue, the devices and the header bus.

module tb_outb;
  import cal_pkg::*;

  localparam build_e Build = BuildLarge;
  localparam int unsigned NumPorts = build_ports(Build);
  localparam int unsigned NumTags = build_tags(Build);
  localparam int unsigned IdWidth = 8;
  localparam int unsigned NumIds = 1 << IdWidth;
  localparam int unsigned TickPeriod = 90;
  localparam int unsigned FastTickPeriod = 2;
  localparam int unsigned WatchdogCycles = 3000000;
  localparam int unsigned MaxTimeout = 256000;
  localparam int unsigned LateTicks = 4;  // 1 us
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned AnswerCycles = 360;
  localparam int unsigned RaceWaitCycles = 20;  // start of a completion a tick after the expiry
  localparam int unsigned ShortTimeout = 200;
  localparam int unsigned LongTimeout = 1000;
  localparam logic [19:0] EcamBase = 20'h000C0;
  localparam logic [47:0] UnclaimedAddr = 48'h0000_4000_0000;
  localparam logic [23:0] PatternOffset = 24'h10_0000;
  localparam logic [23:0] RaceWaitOffset = 24'hC0_0000;
  localparam logic [23:0] RaceEarlyOffset = 24'hC8_0000;
  localparam logic [23:0] RaceSameOffset = 24'hD0_0000;
  localparam logic [23:0] RaceLateOffset = 24'hD8_0000;
  localparam logic [23:0] UrOffset = 24'hE0_0000;
  localparam logic [23:0] SilentOffset = 24'hF0_0000;
  localparam logic [23:0] OrderOffset = 24'h20_0000;

  typedef enum int {
    KindMem,
    KindOnes,
    KindCfg
  } read_kind_e;

  // CLOCK, RESET, WATCHDOG
  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog: test still running after %0d cycles", cycle);
      $fatal(1, "tb_outb watchdog");
    end
  end

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors >= MaxErrors) begin
      $fatal(1, "tb_outb: too many errors");
    end
  endfunction

  // RANDOM SOURCE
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

  // DEVICE UNDER TEST
  cal_cfg_t cfg;
  port_ctl_t [NumPorts-1:0] ctl;
  logic tick;
  logic cpu_awvalid;
  logic cpu_awready;
  logic [IdWidth-1:0] cpu_awid;
  axi_ax_t cpu_aw;
  logic cpu_wvalid;
  logic cpu_wready;
  axi_w_t cpu_w;
  logic cpu_bvalid;
  logic cpu_bready;
  logic [IdWidth-1:0] cpu_bid;
  axi_resp_e cpu_bresp;
  logic cpu_arvalid;
  logic cpu_arready;
  logic [IdWidth-1:0] cpu_arid;
  axi_ax_t cpu_ar;
  logic cpu_rvalid;
  logic cpu_rready;
  logic [IdWidth-1:0] cpu_rid;
  axi_r_t cpu_r;
  logic push_valid;
  logic push_ready;
  logic push_full;
  logic push_full_draw;
  egr_beat_t push;
  logic [NumPorts-1:0] cpl_valid;
  logic [NumPorts-1:0] cpl_ready;
  egr_beat_t [NumPorts-1:0] cpl;
  rx_cpl_fence_t [NumPorts-1:0] cpl_fence = '1;  // nothing held at any port unless a phase says so
  rx_cpl_note_t [NumPorts-1:0] cpl_note = '0;  // completions the receive unit counted
  cfgbus_req_t cfgbus_req;
  cfgbus_rsp_t cfgbus_rsp;
  err_report_t [NumPorts-1:0] err;
  logic [NumPorts-1:0] busy;
  np_report_t [NumPorts-1:0] tx_np;
  logic [NumPorts-1:0][NumTags-1:0] tx_live;

  cal_outb #(
    .Build     (Build),
    .CpuIdWidth(IdWidth)
  ) dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .cfg_i        (cfg),
    .ctl_i        (ctl),
    .tick_i       (tick),
    .cpu_awvalid_i(cpu_awvalid),
    .cpu_awready_o(cpu_awready),
    .cpu_awid_i   (cpu_awid),
    .cpu_aw_i     (cpu_aw),
    .cpu_wvalid_i (cpu_wvalid),
    .cpu_wready_o (cpu_wready),
    .cpu_w_i      (cpu_w),
    .cpu_bvalid_o (cpu_bvalid),
    .cpu_bready_i (cpu_bready),
    .cpu_bid_o    (cpu_bid),
    .cpu_bresp_o  (cpu_bresp),
    .cpu_arvalid_i(cpu_arvalid),
    .cpu_arready_o(cpu_arready),
    .cpu_arid_i   (cpu_arid),
    .cpu_ar_i     (cpu_ar),
    .cpu_rvalid_o (cpu_rvalid),
    .cpu_rready_i (cpu_rready),
    .cpu_rid_o    (cpu_rid),
    .cpu_r_o      (cpu_r),
    .push_valid_o (push_valid),
    .push_ready_i (push_ready),
    .push_full_i  (push_full),
    .push_o       (push),
    .cpl_valid_i  (cpl_valid),
    .cpl_ready_o  (cpl_ready),
    .cpl_i        (cpl),
    .cpl_fence_i  (cpl_fence),
    .cpl_note_i   (cpl_note),
    .tx_np_i      (tx_np),
    .tx_live_o    (tx_live),
    .cfgbus_req_o (cfgbus_req),
    .cfgbus_rsp_i (cfgbus_rsp),
    .err_o        (err),
    .busy_o       (busy)
  );

  // TICKS
  // The testbench keeps its own copy of the unit's tick count.
  int unsigned tick_div;
  int unsigned ticks;
  int unsigned tick_period;

  always @(posedge clk) begin
    if (!rst_n) begin
      tick_div <= 0;
      tick <= 1'b0;
      ticks <= 0;
    end else begin
      tick <= (tick_div >= tick_period - 1);
      tick_div <= (tick_div >= tick_period - 1) ? 0 : tick_div + 1;
      if (tick) begin
        ticks <= ticks + 1;
      end
    end
  end

  // ADDRESS MAP
  function automatic logic [47:0] mem_window(int p);
    return 48'h8000_0000 + 48'(p) * 48'h100_0000;
  endfunction

  function automatic logic [47:0] pref_window(int p);
    return 48'h10_0000_0000 + 48'(p) * 48'h1000_0000;
  endfunction

  function automatic logic [47:0] window(int p, bit pref);
    return pref ? pref_window(p) : mem_window(p);
  endfunction

  function automatic int sec_bus(int p);
    return 16 * (p + 1);
  endfunction

  function automatic logic [47:0] ecam_addr(int bus, int dev, int func, int reg_num);
    return {EcamBase, 8'(bus), 5'(dev), 3'(func), 10'(reg_num), 2'b00};
  endfunction

  function automatic pcie_id_t root_id(int p);
    pcie_id_t id;
    id.bus = 8'd0;
    id.dev = 5'(p);
    id.func = 3'd0;
    return id;
  endfunction

  task automatic configure();
    cfg = '0;
    cfg.ecam_base = EcamBase;
    cfg.cpl_timeout = TimeoutWidth'(ShortTimeout);
    for (int p = 0; p < NumPorts; p++) begin
      logic [47:0] mem;
      logic [47:0] pref;
      mem = mem_window(p);
      pref = pref_window(p);
      cfg.port[p].mem_space_en = 1'b1;
      cfg.port[p].bus_master_en = 1'b1;
      cfg.port[p].pri_bus = 8'd0;
      cfg.port[p].sec_bus = 8'(sec_bus(p));
      cfg.port[p].sub_bus = 8'(sec_bus(p) + 15);
      cfg.port[p].mem_base = mem[31:20];
      cfg.port[p].mem_limit = mem[31:20] + 12'h00F;
      cfg.port[p].pref_base = 44'(pref[47:20]);
      cfg.port[p].pref_limit = 44'(pref[47:20]) + 44'h0FF;
      cfg.port[p].mps = mps_e'(urand(3));
      ctl[p].state = PortNormal;
      ctl[p].flush = 1'b0;
    end
  endtask

  // DEVICE MEMORY
  logic [7:0] dev_mem[logic [63:0]];
  logic [7:0] exp_mem[logic [63:0]];

  function automatic logic [63:0] mem_key(int p, logic [47:0] addr);
    return {13'(p), 3'b000, addr};
  endfunction

  function automatic logic [7:0] pattern_byte(int p, logic [47:0] addr);
    logic [31:0] x;
    x = (32'(addr) * 32'h9E37_79B1) ^ 32'(addr >> 32) ^ (32'(p) << 24);
    x = x ^ (x >> 15);
    return x[7:0];
  endfunction

  function automatic logic [7:0] mem_byte(int p, logic [47:0] addr);
    if (dev_mem.exists(mem_key(p, addr))) begin
      return dev_mem[mem_key(p, addr)];
    end
    return pattern_byte(p, addr);
  endfunction

  function automatic logic [31:0] cfg_pattern(int bus, int dev, int func, int reg_num);
    return {8'(bus), 5'(dev), 3'(func), 6'h2A, 10'(reg_num)};
  endfunction

  function automatic logic [31:0] hdr_reg_reset(int p, int reg_num);
    return {8'hA5, 8'(p), 6'h00, 10'(reg_num)};
  endfunction

  // ROOT PORT HEADER MODEL
  logic [31:0] hdr_regs[int];
  int unsigned cfgbus_writes;

  function automatic logic [31:0] hdr_reg(int p, int reg_num);
    if (hdr_regs.exists(p * 1024 + reg_num)) begin
      return hdr_regs[p*1024+reg_num];
    end
    return hdr_reg_reset(p, reg_num);
  endfunction

  always @(posedge clk) begin
    if (rst_n && cfgbus_req.valid) begin
      int p;
      int r;
      logic [31:0] value;
      p = int'(cfgbus_req.port);
      r = int'(cfgbus_req.reg_num);
      value = hdr_reg(p, r);
      if (cfgbus_req.write) begin
        for (int b = 0; b < 4; b++) begin
          if (cfgbus_req.be[b]) begin
            value[8*b+:8] = cfgbus_req.wdata[8*b+:8];
          end
        end
        hdr_regs[p*1024+r] = value;
        cfgbus_writes++;
      end
      cfgbus_rsp.rdata <= value;
    end
  end

  // ERROR MONITOR
  err_report_t err_log[$];

  always @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (rst_n && err[p].valid) begin
        if (int'(err[p].port) != p) begin
          fail($sformatf("error report of port %0d names port %0d", p, err[p].port));
        end
        err_log.push_back(err[p]);
      end
    end
  end

  function automatic int count_errors(err_type_e kind);
    int n;
    n = 0;
    foreach (err_log[i]) begin
      if (err_log[i].err == kind) begin
        n++;
      end
    end
    return n;
  endfunction

  // WRITE CUT MODEL
  // Every MemWr expected of the writes to cut_port, in order. A dword continues the TLP of
  // the dword before it when both have strobes, the earlier one's are upper contiguous, its
  // own are lower contiguous, it does not start a payload-size block and, in a narrow
  // burst, both are in one beat. The room check also needs the W beats of each TLP and the
  // beat whose handshake shows where the TLP ends (the next one of its write when it ends at
  // lane 7 and could have gone on).
  typedef struct {
    logic [47:0] addr;
    int len;
    logic [3:0] first_be;
    logic [3:0] last_be;
    int first_beat;
    int last_beat;
    int cut_beat;
  } cut_tlp_t;

  // A write without any strobe sends no TLP, but its end takes one of the buffer's places
  // until every TLP cut before it has left.
  typedef struct {
    int beat;
    int tlps_before;
  } cut_end_t;

  int cut_port;  // -1 while no write is checked
  cut_tlp_t cut_expect[$];
  cut_tlp_t cut_all[$];
  cut_end_t cut_ends[$];
  int cut_beats;
  int unsigned cut_seen;

  function automatic void cut_start(int p);
    cut_port = p;
    cut_expect.delete();
    cut_all.delete();
    cut_ends.delete();
    cut_beats = 0;
    cut_seen = 0;
  endfunction

  function automatic void expect_cuts(int port, logic [47:0] addr, int len, int size,
                                      logic [31:0] strb[$]);
    int mps_bytes;
    bit open;
    cut_tlp_t t;
    logic [47:0] prev_addr;
    logic [3:0] prev_be;
    int prev_beat;
    int prev_lane;
    mps_bytes = 128 << int'(cfg.port[port].mps);
    open = 0;
    prev_addr = '0;
    prev_be = '0;
    prev_beat = 0;
    prev_lane = 0;
    for (int k = 0; k <= len; k++) begin
      logic [47:0] row;
      row = {beat_address(addr, size, k)[47:5], 5'b00000};
      for (int i = 0; i < BeatDwords; i++) begin
        logic [3:0] be;
        logic [47:0] a;
        bit cont;
        be = strb[k][4*i+:4];
        a = row + 48'(4 * i);
        if (be != 4'h0) begin
          cont = open && (prev_addr + 4 == a) && upper_contig(prev_be) && lower_contig(be) &&
              (a % 48'(mps_bytes) != 0) && (size == 5 || k == prev_beat);
          if (open && !cont) begin
            cut_close(t, prev_addr, prev_be, prev_beat, prev_lane, len, size, mps_bytes);
          end
          if (!cont) begin
            t.addr = a;
            t.len = 0;
            t.first_be = be;
            t.first_beat = cut_beats + k;
            open = 1;
          end
          t.len++;
          prev_addr = a;
          prev_be = be;
          prev_beat = k;
          prev_lane = i;
        end
      end
    end
    if (open) begin
      cut_close(t, prev_addr, prev_be, prev_beat, prev_lane, len, size, mps_bytes);
    end else begin
      cut_end_t e;
      e.beat = cut_beats + len;
      e.tlps_before = cut_all.size();
      cut_ends.push_back(e);
    end
    cut_beats += len + 1;
  endfunction

  function automatic void cut_close(cut_tlp_t t, logic [47:0] last_addr, logic [3:0] last_be,
                                    int last_beat, int last_lane, int len, int size,
                                    int mps_bytes);
    t.last_be = (t.len == 1) ? 4'h0 : last_be;
    t.last_beat = cut_beats + last_beat;
    t.cut_beat = t.last_beat;
    if (last_lane == BeatDwords - 1 && upper_contig(last_be) && last_beat != len && size == 5 &&
        (last_addr + 4) % 48'(mps_bytes) != 0) begin
      t.cut_beat++;
    end
    cut_expect.push_back(t);
    cut_all.push_back(t);
  endfunction

  // Strobes of a dword next to a TLP edge, for the edge pattern of cpu_write
  function automatic logic [3:0] edge_be();
    unique case (urand(10))
      0: return 4'b0000;
      1: return 4'b0111;
      2: return 4'b1110;
      3: return 4'b0110;
      4: return 4'b1000;
      5: return 4'b0001;
      default: return 4'b1111;
    endcase
  endfunction

  function automatic void check_cut(logic [47:0] addr, int len, logic [3:0] first_be,
                                   logic [3:0] last_be);
    cut_tlp_t t;
    if (cut_expect.size() == 0) begin
      fail($sformatf("MemWr at %h of %0d dwords that the cut model did not expect", addr, len));
      return;
    end
    t = cut_expect.pop_front();
    cut_seen++;
    if (addr != t.addr || len != t.len || first_be != t.first_be || last_be != t.last_be) begin
      fail($sformatf("MemWr at %h of %0d dwords, enables %b %b: expected %h of %0d, %b %b", addr,
                     len, first_be, last_be, t.addr, t.len, t.first_be, t.last_be));
    end
  endfunction

  // DEVICE MODELS
  typedef struct {
    int unsigned ready_cycle;
    int race;  // 1: first cycle of the expiry, 2: the cycle after, 3: the cycle before,
               // 4: a tick after the expiry, 5: held until a phase releases it
    int unsigned race_deadline;
    tlp_hdr_t hdr;
    int ndw;
    logic [31:0] dw[32];
    bit final_cpl;
    int tag;
  } cpl_item_t;

  typedef struct {
    int tag;
    logic [47:0] addr;
  } silent_t;

  cpl_item_t cplq[NumPorts][$];
  silent_t silent_reqs[NumPorts][$];
  int tag_state[NumPorts][256];             // 0 free, 1 answered later, 2 never answered
  int unsigned tag_free_tick[NumPorts][256];
  bit silent_port[NumPorts];
  bit cfg_cpl_zero;                         // completer ID 0:0.0 on configuration completions
  cpl_status_e cfg_status;
  cpl_status_e mem_status;                  // all memory reads answered with it unless SC
  int unsigned cpl_delay_max;
  logic [31:0] cfg_written[int];
  int unsigned tlp_count;
  int unsigned port_tlps[NumPorts];
  int unsigned memwr_count[NumPorts];
  int unsigned memrd_seen[NumPorts];
  int unsigned last_silent_push_cycle;
  int unsigned last_silent_push_tick;
  tlp_hdr_t last_silent_hdr;
  bit hold_cpl;
  int unsigned push_stall_pct;
  int held_next[NumPorts];  // completions still to be held, as they are queued
  int held_release[NumPorts];  // held completions that may go, oldest first
  int held_tag[NumPorts][$];  // tag of each held completion, in queue order
  int unsigned held_tick[NumPorts];  // tick at which the device saw the last held request

  function automatic tlp_hdr_t cpl_hdr(bit has_data, cpl_status_e status, pcie_id_t completer,
                                       int byte_count, pcie_id_t requester, int tag,
                                       logic [6:0] lower_addr, int length);
    tlp_hdr_t hdr;
    tlp_dw0_t dw0;
    tlp_cpl_dw1_t dw1;
    tlp_cpl_dw2_t dw2;
    dw0 = '0;
    dw0.fmt = has_data ? FmtData3Dw : FmtNoData3Dw;
    dw0.tlp_type = 5'b01010;
    dw0.length = LengthWidth'(length);
    dw1.completer_id = completer;
    dw1.status = status;
    dw1.bcm = 1'b0;
    dw1.byte_count = ByteCountWidth'(byte_count);
    dw2.requester_id = requester;
    dw2.tag = 8'(tag);
    dw2.reserved = 1'b0;
    dw2.lower_addr = lower_addr;
    hdr = '0;
    hdr[0] = dw0;
    hdr[1] = dw1;
    hdr[2] = dw2;
    return hdr;
  endfunction

  function automatic bit upper_contig(logic [3:0] b);
    return (b == 4'b1000) || (b == 4'b1100) || (b == 4'b1110) || (b == 4'b1111);
  endfunction

  function automatic bit lower_contig(logic [3:0] b);
    return (b == 4'b0001) || (b == 4'b0011) || (b == 4'b0111) || (b == 4'b1111);
  endfunction

  function automatic void check_be(string what, int length, logic [3:0] first_be,
                                   logic [3:0] last_be);
    if (length == 1) begin
      if (last_be != 4'b0000 || first_be == 4'b0000) begin
        fail($sformatf("%s: 1-DW byte enables %b %b", what, first_be, last_be));
      end
    end else if (!upper_contig(first_be) || !lower_contig(last_be)) begin
      fail($sformatf("%s: byte enables %b %b for %0d dwords", what, first_be, last_be, length));
    end
  endfunction

  function automatic void tag_take(int p, int tag, bit never);
    if (tag_state[p][tag] == 1) begin
      fail($sformatf("port %0d: tag %0d reused while outstanding", p, tag));
    end else if (tag_state[p][tag] == 2 && ticks < tag_free_tick[p][tag]) begin
      fail($sformatf("port %0d: tag %0d reused at tick %0d, quarantined until %0d", p, tag,
                     ticks, tag_free_tick[p][tag]));
    end
    tag_state[p][tag] = never ? 2 : 1;
    tag_free_tick[p][tag] = ticks + 2 * int'(cfg.cpl_timeout);
  endfunction

  // Every port's held completions in a random order
  function automatic void shuffle_held_completions();
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = cplq[p].size() - 1; i > 0; i--) begin
        int j;
        cpl_item_t swap;
        j = int'(urand(i + 1));
        swap = cplq[p][i];
        cplq[p][i] = cplq[p][j];
        cplq[p][j] = swap;
      end
    end
  endfunction

  function automatic void queue_cpl(int p, cpl_item_t item);
    if (held_next[p] > 0) begin
      held_next[p]--;
      item.race = 5;
      held_tag[p].push_back(item.tag);
      held_tick[p] = ticks;
    end
    cplq[p].push_back(item);
  endfunction

  // Completions of a memory read, split at the 64-byte read completion boundary
  function automatic void answer_memrd(int p, tlp_hdr_t hdr, int race);
    tlp_dw0_t dw0;
    tlp_req_dw1_t dw1;
    logic [47:0] addr;
    logic [47:0] first_byte;
    logic [47:0] last_byte;
    int remaining;
    int unsigned when;
    int offset;
    dw0 = tlp_dw0_t'(hdr[0]);
    dw1 = tlp_req_dw1_t'(hdr[1]);
    addr = hdr_is_4dw(hdr) ? {hdr[2][15:0], hdr[3]} : 48'(hdr[2]);
    first_byte = addr;
    while (!dw1.first_be[first_byte[1:0]]) first_byte++;
    if (dw0.length == 10'd1) begin
      last_byte = addr + 3;
      while (!dw1.first_be[last_byte[1:0]]) last_byte--;
    end else begin
      last_byte = addr + 48'(dw0.length) * 4 - 1;
      while (!dw1.last_be[last_byte[1:0]]) last_byte--;
    end
    offset = int'(addr[23:0]);
    when = cycle + 2 + urand(cpl_delay_max + 1);
    if ((addr[23:0] >= UrOffset && addr[23:0] < SilentOffset) || mem_status != CplSc) begin
      cpl_item_t item;
      item.ready_cycle = when;
      item.race = 0;
      item.hdr = cpl_hdr(0, (mem_status != CplSc) ? mem_status : CplUr, root_id(p),
                         int'(last_byte - first_byte + 1), root_id(p), int'(dw1.tag),
                         first_byte[6:0], 0);
      item.ndw = 0;
      item.final_cpl = 1;
      item.tag = int'(dw1.tag);
      queue_cpl(p, item);
      return;
    end
    remaining = int'(last_byte - first_byte + 1);
    while (remaining > 0) begin
      cpl_item_t item;
      logic [47:0] piece_end;
      logic [47:0] dw_first;
      logic [47:0] dw_last;
      piece_end = {first_byte[47:6], 6'h3F};
      if (piece_end > last_byte) begin
        piece_end = last_byte;
      end
      dw_first = {first_byte[47:2], 2'b00};
      dw_last = {piece_end[47:2], 2'b00};
      item.ndw = int'((dw_last - dw_first) >> 2) + 1;
      for (int i = 0; i < item.ndw; i++) begin
        for (int b = 0; b < 4; b++) begin
          item.dw[i][8*b+:8] = mem_byte(p, dw_first + 48'(4 * i + b));
        end
      end
      item.hdr = cpl_hdr(1, CplSc, root_id(p), remaining, root_id(p), int'(dw1.tag),
                         first_byte[6:0], item.ndw);
      item.ready_cycle = when;
      item.race = race;
      item.race_deadline = ticks + int'(cfg.cpl_timeout) + 1;
      item.final_cpl = (piece_end == last_byte);
      item.tag = int'(dw1.tag);
      queue_cpl(p, item);
      remaining -= int'(piece_end - first_byte + 1);
      first_byte = piece_end + 1;
      when += urand(4);
    end
  endfunction

  function automatic void handle_tlp(int p, tlp_hdr_t hdr, logic [31:0] payload[$], bit ordered);
    tlp_dw0_t dw0;
    tlp_req_dw1_t dw1;
    tlp_fmt_type_e kind;
    logic [47:0] addr;
    int mps_dw;
    dw0 = tlp_dw0_t'(hdr[0]);
    dw1 = tlp_req_dw1_t'(hdr[1]);
    kind = hdr_fmt_type(hdr);
    tlp_count++;
    port_tlps[p]++;
    if (!ordered) begin
      order_tlp(p, kind, int'(dw0.length));
    end
    if (dw1.requester_id != root_id(p)) begin
      fail($sformatf("port %0d: requester ID %h", p, dw1.requester_id));
    end
    addr = hdr_is_4dw(hdr) ? {hdr[2][15:0], hdr[3]} : 48'(hdr[2]);
    mps_dw = 32 << int'(cfg.port[p].mps);
    unique case (kind)
      TlpMemWr32, TlpMemWr64, TlpMemRd32, TlpMemRd64: begin
        if (hdr_is_4dw(hdr) != (addr[47:32] != '0)) begin
          fail($sformatf("port %0d: header size for address %h", p, addr));
        end
        if (hdr_is_4dw(hdr) && hdr[2][31:16] != '0) begin
          fail("address above 48 bits");
        end
        check_be($sformatf("port %0d %h", p, addr), int'(dw0.length), dw1.first_be,
                 dw1.last_be);
      end
      default: ;
    endcase
    unique case (kind)
      TlpMemWr32, TlpMemWr64: begin
        memwr_count[p]++;
        if (p == cut_port) begin
          check_cut(addr, int'(dw0.length), dw1.first_be, dw1.last_be);
        end
        if (payload.size() != int'(dw0.length)) begin
          fail($sformatf("MemWr length %0d with %0d dwords", dw0.length, payload.size()));
        end
        if (int'(dw0.length) > mps_dw) begin
          fail($sformatf("MemWr of %0d dwords over the payload size", dw0.length));
        end
        if ((addr + 48'(dw0.length) * 4 - 1) >> 12 != addr >> 12) begin
          fail($sformatf("MemWr at %h crosses 4 KB", addr));
        end
        for (int i = 0; i < payload.size(); i++) begin
          logic [3:0] be;
          be = (i == 0) ? dw1.first_be : (i == payload.size() - 1) ? dw1.last_be : 4'hF;
          for (int b = 0; b < 4; b++) begin
            if (be[b]) begin
              dev_mem[mem_key(p, addr+48'(4*i+b))] = payload[i][8*b+:8];
            end
          end
        end
      end
      TlpMemRd32, TlpMemRd64: begin
        memrd_seen[p]++;
        if (payload.size() != 0) begin
          fail("MemRd with payload");
        end
        if ((addr + 48'(dw0.length) * 4 - 1) >> 7 != addr >> 7) begin
          fail($sformatf("MemRd at %h of %0d dwords crosses 128 bytes", addr, dw0.length));
        end
        if (silent_port[p] || addr[23:0] >= SilentOffset) begin
          silent_t s;
          s.tag = int'(dw1.tag);
          s.addr = addr;
          silent_reqs[p].push_back(s);
          tag_take(p, int'(dw1.tag), 1);
          last_silent_push_cycle = cycle;
          last_silent_push_tick = ticks;
          last_silent_hdr = hdr;
        end else begin
          tag_take(p, int'(dw1.tag), 0);
          if (addr[23:0] >= RaceLateOffset && addr[23:0] < UrOffset) begin
            answer_memrd(p, hdr, 2);
          end else if (addr[23:0] >= RaceSameOffset && addr[23:0] < UrOffset) begin
            answer_memrd(p, hdr, 1);
          end else if (addr[23:0] >= RaceEarlyOffset && addr[23:0] < UrOffset) begin
            answer_memrd(p, hdr, 3);
          end else if (addr[23:0] >= RaceWaitOffset && addr[23:0] < UrOffset) begin
            answer_memrd(p, hdr, 4);
          end else begin
            answer_memrd(p, hdr, 0);
          end
        end
      end
      TlpCfgRd0, TlpCfgRd1, TlpCfgWr0, TlpCfgWr1: begin
        tlp_cfg_dw2_t dw2;
        int bus;
        int reg_num;
        bit write;
        cpl_item_t item;
        pcie_id_t completer;
        dw2 = tlp_cfg_dw2_t'(hdr[2]);
        bus = int'(dw2.completer_id.bus);
        reg_num = int'({dw2.ext_reg, dw2.reg_num});
        write = (kind == TlpCfgWr0) || (kind == TlpCfgWr1);
        if (dw0.length != 10'd1 || dw1.last_be != 4'b0000 || hdr_is_4dw(hdr)) begin
          fail("configuration request shape");
        end
        if (((kind == TlpCfgRd0) || (kind == TlpCfgWr0)) !=
            (bus == int'(cfg.port[p].sec_bus))) begin
          fail($sformatf("configuration type for bus %0d on port %0d", bus, p));
        end
        if (((kind == TlpCfgRd0) || (kind == TlpCfgWr0)) && dw2.completer_id.dev != 0) begin
          fail("Type 0 request to a device other than 0");
        end
        if (bus <= int'(cfg.port[p].sec_bus) - 1 || bus > int'(cfg.port[p].sub_bus)) begin
          fail($sformatf("bus %0d outside port %0d", bus, p));
        end
        if (write) begin
          if (payload.size() != 1) begin
            fail("CfgWr without one data dword");
          end else begin
            cfg_written[int'({dw2.completer_id, 6'h0, 10'(reg_num)})] = payload[0];
          end
        end
        tag_take(p, int'(dw1.tag), 0);
        completer = cfg_cpl_zero ? pcie_id_t'(16'h0000) : dw2.completer_id;
        item.ready_cycle = cycle + 2 + urand(cpl_delay_max + 1);
        item.race = 0;
        item.final_cpl = 1;
        item.tag = int'(dw1.tag);
        if (cfg_status != CplSc || write) begin
          item.ndw = 0;
          item.hdr = cpl_hdr(0, cfg_status, completer, 4, root_id(p), int'(dw1.tag), 7'd0, 0);
        end else begin
          item.ndw = 1;
          item.dw[0] = cfg_pattern(bus, int'(dw2.completer_id.dev),
                                   int'(dw2.completer_id.func), reg_num);
          item.hdr = cpl_hdr(1, CplSc, completer, 4, root_id(p), int'(dw1.tag), 7'd0, 1);
        end
        queue_cpl(p, item);
      end
      default: fail($sformatf("unexpected TLP type %h", kind));
    endcase
  endfunction

  // EGRESS QUEUE MODEL
  // A stalled start beat is sometimes reported as not fitting, which lets the CPU path take
  // it back. A port in np_stuck takes no non-posted TLP while it is normal. A port in
  // posted_stuck takes a posted TLP only while posted_allow is above zero, and each posted
  // TLP taken lowers it.
  //
  // Tagged requests then wait in a model of the transmit unit's non-posted queue. The head
  // is taken and moved on the link one cycle after it joined unless np_hold holds the port's
  // non-posted credits, and reaches the device when the unit sees the report. A head whose
  // slot is no longer live is dropped unsent, credits or not. Each decision is reported to
  // the unit in the next cycle, as the transmit unit does.
  typedef struct {
    tlp_hdr_t hdr;
    logic [31:0] dw[$];
    int unsigned join_cycle;
  } np_item_t;

  logic push_ready_draw;
  logic push_np_stuck;
  logic push_posted_stuck;
  bit np_stuck[NumPorts];
  bit posted_stuck[NumPorts];
  int posted_allow[NumPorts];
  bit np_hold[NumPorts];
  np_item_t np_queue[NumPorts][$];
  np_item_t np_moving[NumPorts][$];
  int unsigned np_withdrawn[NumPorts];
  int unsigned np_move_cycle[NumPorts];
  logic [47:0] np_withdrawn_addr[NumPorts][$];
  logic [47:0] device_seen_addr[NumPorts][$];

  function automatic int slot_of(tlp_hdr_t hdr);
    return int'(hdr[1][15:8]) % NumTags;
  endfunction

  function automatic logic [47:0] addr_of(tlp_hdr_t hdr);
    return hdr_is_4dw(hdr) ? {hdr[2][15:0], hdr[3]} : 48'(hdr[2]);
  endfunction

  // A slot is never given to a request while an earlier request of the slot waits unsent
  function automatic void check_slot_free(int p, tlp_hdr_t hdr);
    foreach (np_queue[p][i]) begin
      if (slot_of(np_queue[p][i].hdr) == slot_of(hdr)) begin
        fail($sformatf("port %0d: slot %0d given to tag %h while tag %h still waits unsent", p,
                       slot_of(hdr), hdr[1][15:8], np_queue[p][i].hdr[1][15:8]));
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_np <= '0;
      for (int p = 0; p < NumPorts; p++) begin
        np_queue[p].delete();
        np_moving[p].delete();
      end
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        np_report_t report;
        report = '0;
        // The unit saw the move in the cycle just ended
        while (np_moving[p].size() != 0) begin
          np_item_t item;
          item = np_moving[p].pop_front();
          device_seen_addr[p].push_back(addr_of(item.hdr));
          handle_tlp(p, item.hdr, item.dw, 1);
        end
        if (ctl[p].state != PortNormal || ctl[p].flush) begin
          np_queue[p].delete();
        end else if (np_queue[p].size() != 0 && np_queue[p][0].join_cycle < cycle) begin
          if (!tx_live[p][slot_of(np_queue[p][0].hdr)]) begin
            report.left = '{valid: 1'b1, peer: 1'b0, port: '0, tag: np_queue[p][0].hdr[1][15:8]};
            np_withdrawn[p]++;
            np_withdrawn_addr[p].push_back(addr_of(np_queue[p][0].hdr));
            void'(np_queue[p].pop_front());
          end else if (!np_hold[p]) begin
            report.left = '{valid: 1'b1, peer: 1'b0, port: '0, tag: np_queue[p][0].hdr[1][15:8]};
            report.taken = 1'b1;
            report.moved = report.left;
            np_move_cycle[p] = cycle;
            np_moving[p].push_back(np_queue[p].pop_front());
          end
        end
        tx_np[p] <= report;
      end
    end
  end

  always_comb begin
    push_np_stuck = 1'b0;
    push_posted_stuck = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      if (np_stuck[p] && int'(push.dest_port) == p && ctl[p].state == PortNormal && !ctl[p].flush)
          begin
        push_np_stuck = push_valid && push.sop && (push.cls == ClassNonPosted);
      end
      if (posted_stuck[p] && posted_allow[p] == 0 && int'(push.dest_port) == p) begin
        push_posted_stuck = push_valid && push.sop && (push.cls == ClassPosted);
      end
    end
  end

  assign push_ready = push_ready_draw && !push_np_stuck && !push_posted_stuck;
  assign push_full = push_valid && !push_ready && push.sop &&
      (push_full_draw || push_np_stuck || push_posted_stuck);

  logic asm_active;
  tlp_hdr_t asm_hdr;
  int asm_port;
  tlp_class_e asm_cls;
  logic [31:0] asm_dw[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      push_ready_draw <= 1'b0;
      push_full_draw <= 1'b0;
      asm_active = 1'b0;
    end else begin
      if (push_valid && push_ready) begin
        if (push.sop) begin
          if (asm_active) begin
            fail("push sop inside a TLP");
          end
          asm_active = 1'b1;
          asm_hdr = push.hdr;
          asm_port = int'(push.dest_port);
          asm_cls = push.cls;
          asm_dw.delete();
          if (asm_port >= NumPorts) begin
            fail("push to a port that does not exist");
          end else if (posted_stuck[asm_port] && asm_cls == ClassPosted) begin
            posted_allow[asm_port]--;
          end
        end else if (!asm_active || int'(push.dest_port) != asm_port) begin
          fail("push beat outside a TLP");
        end
        for (int i = 0; i < BeatDwords; i++) begin
          if (push.dw_valid[i]) begin
            asm_dw.push_back(push.data[32*i+:32]);
          end
        end
        if (!push.eop && push.dw_valid != 8'hFF) begin
          fail("partial push beat before eop");
        end
        if (push.eop) begin
          asm_active = 1'b0;
          if ((asm_cls == ClassPosted) != hdr_fmt_type(asm_hdr) inside {TlpMemWr32, TlpMemWr64})
              begin
            fail("push class");
          end
          if (asm_cls == ClassPosted) begin
            handle_tlp(asm_port, asm_hdr, asm_dw, 0);
          end else begin
            np_item_t item;
            item.hdr = asm_hdr;
            item.dw = asm_dw;
            item.join_cycle = cycle;
            order_tlp(asm_port, hdr_fmt_type(asm_hdr), int'(asm_hdr[0][9:0]));
            check_slot_free(asm_port, asm_hdr);
            np_queue[asm_port].push_back(item);
          end
        end
      end
      push_ready_draw <= (urand(100) >= push_stall_pct);
      push_full_draw <= (urand(100) < 50);
    end
  end

  // COMPLETION DRIVERS
  cpl_item_t cur_item[NumPorts];
  bit cur_active[NumPorts];
  int cur_beat[NumPorts];

  function automatic egr_beat_t cpl_beat(int p, cpl_item_t item, int b);
    egr_beat_t beat;
    int nbeats;
    nbeats = (item.ndw + 7) / 8;
    if (nbeats == 0) begin
      nbeats = 1;
    end
    beat = '0;
    beat.dest_port = PortIdxWidth'(p);
    beat.cls = ClassCpl;
    beat.sop = (b == 0);
    beat.eop = (b == nbeats - 1);
    if (b == 0) begin
      beat.hdr = item.hdr;
    end
    for (int i = 0; i < 8; i++) begin
      if (8 * b + i < item.ndw) begin
        beat.dw_valid[i] = 1'b1;
        beat.data[32*i+:32] = item.dw[8*b+i];
      end
    end
    return beat;
  endfunction

  function automatic bit eligible(int p, int idx, int unsigned ticks_next);
    cpl_item_t item;
    item = cplq[p][idx];
    for (int j = 0; j < idx; j++) begin
      if (cplq[p][j].tag == item.tag) begin
        return 0;
      end
    end
    if (item.race == 1) begin
      return (ticks_next == item.race_deadline) && (ticks != item.race_deadline);
    end
    if (item.race == 2) begin
      return (ticks == item.race_deadline) && (ticks_next == item.race_deadline);
    end
    if (item.race == 3) begin
      return (ticks_next == item.race_deadline - 1) && (tick_div >= tick_period - 1);
    end
    if (item.race == 4) begin
      return (ticks == item.race_deadline + 1) && (ticks_next == item.race_deadline + 1) &&
          (tick_div >= RaceWaitCycles);
    end
    if (item.race == 5) begin
      return held_release[p] > 0;
    end
    return !hold_cpl && item.ready_cycle <= cycle;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_valid <= '0;
      cpl <= '0;
      for (int p = 0; p < NumPorts; p++) begin
        cur_active[p] = 0;
      end
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (cur_active[p] && cpl_valid[p] && cpl_ready[p]) begin
          if (cpl[p].eop) begin
            cur_active[p] = 0;
            if (cur_item[p].final_cpl && tag_state[p][cur_item[p].tag] == 1) begin
              tag_state[p][cur_item[p].tag] = 0;
            end
          end else begin
            cur_beat[p]++;
            cpl[p] <= cpl_beat(p, cur_item[p], cur_beat[p]);
          end
        end
        if (!cur_active[p]) begin
          int pick;
          pick = -1;
          for (int i = 0; i < cplq[p].size(); i++) begin
            if (pick < 0 && eligible(p, i, ticks + (tick ? 1 : 0))) begin
              pick = i;
            end
          end
          if (pick >= 0) begin
            cur_item[p] = cplq[p][pick];
            cplq[p].delete(pick);
            if (cur_item[p].race == 5) begin
              held_release[p]--;
              void'(held_tag[p].pop_front());
            end
            cur_active[p] = 1;
            cur_beat[p] = 0;
            cpl[p] <= cpl_beat(p, cur_item[p], 0);
            cpl_valid[p] <= 1'b1;
          end else begin
            cpl_valid[p] <= 1'b0;
          end
        end
      end
    end
  end

  // CPU MASTER
  typedef struct packed {
    logic [IdWidth-1:0] id;
    axi_ax_t            ax;
  } ax_item_t;

  typedef struct {
    logic [47:0] addr;
    int len;
    int size;
    int port;
    read_kind_e kind;
    axi_resp_e resp;
    logic [31:0] cfg_data;
    int beat;
  } rexp_t;

  // What the order monitor needs of each request, queued beside it
  typedef struct packed {
    logic        posted;  // MMIO write that reaches its port
    logic        to_port;  // read or configuration write that sends TLPs to its port
    logic [3:0]  port;
    logic [15:0] dwords;  // dwords that a posted write sends
    logic [15:0] pieces;  // TLPs that a read sends
  } order_meta_t;

  ax_item_t aw_q[$];
  ax_item_t ar_q[$];
  order_meta_t aw_meta_q[$];
  order_meta_t ar_meta_q[$];
  order_meta_t aw_meta_cur;
  order_meta_t ar_meta_cur;
  bit w_hold;
  axi_w_t w_q[$];
  rexp_t rexp[NumIds][$];
  axi_resp_e bexp[NumIds][$];
  int reads_out;
  int writes_out;
  int unsigned last_r_cycle;
  int unsigned r_stall_pct;
  int unsigned b_stall_pct;

  function automatic logic [47:0] beat_address(logic [47:0] addr, int size, int k);
    logic [47:0] aligned;
    if (k == 0) begin
      return addr;
    end
    aligned = addr & ~((48'd1 << size) - 1);
    return aligned + 48'(k) * (48'd1 << size);
  endfunction

  function automatic logic [31:0] lane_mask(logic [47:0] addr, int size, int k);
    logic [47:0] ba;
    logic [47:0] aligned;
    logic [31:0] mask;
    ba = beat_address(addr, size, k);
    aligned = ba & ~((48'd1 << size) - 1);
    mask = '0;
    for (int b = 0; b < 32; b++) begin
      if (b >= int'(ba[4:0]) && b < int'(aligned[4:0]) + (1 << size)) begin
        mask[b] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic axi_ax_t make_ax(logic [47:0] addr, int len, int size);
    axi_ax_t ax;
    ax = '0;
    ax.addr = addr;
    ax.len = 8'(len);
    ax.size = 3'(size);
    ax.burst = AxiBurstIncr;
    return ax;
  endfunction

  // A write with random data. Strobes are full (strobes 0), random in a third of the beats
  // (1), at random dwords set to the enables that end or start a TLP, with one beat in
  // eight without strobes (2), or all clear (3).
  task automatic cpu_write(int id, int port, logic [47:0] addr, int len, int size,
                           axi_resp_e resp, int strobes, bit track);
    ax_item_t item;
    order_meta_t meta;
    logic [31:0] strb[$];
    item.id = IdWidth'(id);
    item.ax = make_ax(addr, len, size);
    meta = '0;
    meta.posted = (resp == AxiRespOkay);
    meta.port = 4'(port);
    for (int k = 0; k <= len; k++) begin
      axi_w_t w;
      logic [31:0] mask;
      mask = lane_mask(addr, size, k);
      w.data = {next_random(), next_random(), next_random(), next_random()};
      w.strb = mask;
      if (strobes == 1 && urand(3) == 0) begin
        w.strb = mask & next_random()[31:0];
      end else if (strobes == 3) begin
        w.strb = '0;
      end else if (strobes == 2) begin
        if (urand(8) == 0) begin
          w.strb = '0;
        end else begin
          for (int i = 0; i < BeatDwords; i++) begin
            if (urand(3) == 0) begin
              w.strb[4*i+:4] = mask[4*i+:4] & edge_be();
            end
          end
        end
      end
      strb.push_back(w.strb);
      for (int i = 0; i < BeatDwords; i++) begin
        if (w.strb[4*i+:4] != 4'h0) begin
          meta.dwords++;
        end
      end
      w.last = (k == len);
      if (track && resp == AxiRespOkay) begin
        logic [47:0] row;
        row = {beat_address(addr, size, k)[47:5], 5'b00000};
        for (int b = 0; b < 32; b++) begin
          if (w.strb[b]) begin
            exp_mem[mem_key(port, row+48'(b))] = w.data[8*b+:8];
          end
        end
      end
      w_q.push_back(w);
    end
    if (port == cut_port && resp == AxiRespOkay) begin
      expect_cuts(port, addr, len, size, strb);
    end
    aw_q.push_back(item);
    aw_meta_q.push_back(meta);
    bexp[id].push_back(resp);
    writes_out++;
  endtask

  task automatic cpu_cfg_write(int id, logic [47:0] addr, logic [31:0] data, logic [3:0] be,
                               axi_resp_e resp);
    ax_item_t item;
    axi_w_t w;
    order_meta_t meta;
    int bus;
    item.id = IdWidth'(id);
    item.ax = make_ax(addr, 0, 2);
    bus = int'(addr[27:20]);
    meta = '0;
    if (bus >= sec_bus(0) && bus < sec_bus(NumPorts)) begin
      meta.port = 4'(bus / 16 - 1);
      meta.to_port = (bus != sec_bus(int'(meta.port))) || (addr[19:15] == 5'd0);
    end
    w.data = '0;
    w.data[32*addr[4:2]+:32] = data;
    w.strb = '0;
    w.strb[4*addr[4:2]+:4] = be;
    w.last = 1'b1;
    w_q.push_back(w);
    aw_q.push_back(item);
    aw_meta_q.push_back(meta);
    bexp[id].push_back(resp);
    writes_out++;
  endtask

  task automatic cpu_read(int id, int port, logic [47:0] addr, int len, int size,
                          read_kind_e kind, axi_resp_e resp, logic [31:0] cfg_data);
    ax_item_t item;
    rexp_t e;
    order_meta_t meta;
    logic [47:0] last_byte;
    item.id = IdWidth'(id);
    item.ax = make_ax(addr, len, size);
    last_byte = (addr & ~((48'd1 << size) - 1)) + 48'(len + 1) * (48'd1 << size) - 1;
    meta = '0;
    meta.to_port = (kind == KindMem) || (kind == KindCfg);
    meta.port = 4'(port);
    meta.pieces = (kind == KindCfg) ? 16'd1 : 16'((last_byte >> 7) - (addr >> 7) + 1);
    e.addr = addr;
    e.len = len;
    e.size = size;
    e.port = port;
    e.kind = kind;
    e.resp = resp;
    e.cfg_data = cfg_data;
    e.beat = 0;
    ar_q.push_back(item);
    ar_meta_q.push_back(meta);
    rexp[id].push_back(e);
    reads_out++;
  endtask

  // AXI DRIVERS
  always @(posedge clk) begin
    if (!rst_n) begin
      cpu_awvalid <= 1'b0;
      cpu_arvalid <= 1'b0;
      cpu_wvalid <= 1'b0;
      cpu_rready <= 1'b0;
      cpu_bready <= 1'b0;
    end else begin
      logic awv;
      logic arv;
      logic wv;
      awv = cpu_awvalid && !cpu_awready;
      arv = cpu_arvalid && !cpu_arready;
      wv = cpu_wvalid && !cpu_wready;
      if (!awv && aw_q.size() > 0 && urand(4) != 0) begin
        ax_item_t item;
        item = aw_q.pop_front();
        aw_meta_cur <= aw_meta_q.pop_front();
        cpu_awid <= item.id;
        cpu_aw <= item.ax;
        awv = 1'b1;
      end
      if (!arv && ar_q.size() > 0 && urand(4) != 0) begin
        ax_item_t item;
        item = ar_q.pop_front();
        ar_meta_cur <= ar_meta_q.pop_front();
        cpu_arid <= item.id;
        cpu_ar <= item.ax;
        arv = 1'b1;
      end
      if (!wv && w_q.size() > 0 && !w_hold && urand(4) != 0) begin
        cpu_w <= w_q.pop_front();
        wv = 1'b1;
      end
      cpu_awvalid <= awv;
      cpu_arvalid <= arv;
      cpu_wvalid <= wv;
      cpu_rready <= (urand(100) >= r_stall_pct);
      cpu_bready <= (urand(100) >= b_stall_pct);
    end
  end

  // W HANDSHAKES
  int unsigned w_taken;
  int unsigned last_w_cycle;

  always @(posedge clk) begin
    if (rst_n && cpu_wvalid && cpu_wready) begin
      w_taken++;
      last_w_cycle = cycle;
    end
  end

  // ORDER MONITOR
  // A read or configuration write to port p is accepted behind every posted write to p whose
  // AW handshake came in an earlier cycle, and its first TLP must not reach the egress queue
  // before all their dwords have. The AR of a cycle is taken before its AW.
  typedef struct {
    int unsigned need_dw;
    int pieces;
  } order_req_t;

  bit order_check;
  int unsigned posted_accepted_dw[NumPorts];
  int unsigned posted_pushed_dw[NumPorts];
  order_req_t order_reads[NumPorts][$];
  order_req_t order_cfg_writes[NumPorts][$];
  int order_pieces_left[NumPorts];
  int unsigned order_checked;

  function automatic void order_start();
    order_check = 1;
    for (int p = 0; p < NumPorts; p++) begin
      posted_accepted_dw[p] = 0;
      posted_pushed_dw[p] = 0;
      order_reads[p].delete();
      order_cfg_writes[p].delete();
      order_pieces_left[p] = 0;
    end
  endfunction

  function automatic void order_stop(string what);
    order_check = 0;
    for (int p = 0; p < NumPorts; p++) begin
      if (order_reads[p].size() != 0 || order_cfg_writes[p].size() != 0 ||
          posted_pushed_dw[p] != posted_accepted_dw[p]) begin
        fail($sformatf("%s: port %0d has %0d reads and %0d configuration writes unseen, %0d of %0d posted dwords pushed",
                       what, p, order_reads[p].size(), order_cfg_writes[p].size(),
                       posted_pushed_dw[p], posted_accepted_dw[p]));
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && order_check && cpu_arvalid && cpu_arready && ar_meta_cur.to_port) begin
      order_req_t r;
      r.need_dw = posted_accepted_dw[ar_meta_cur.port];
      r.pieces = int'(ar_meta_cur.pieces);
      order_reads[ar_meta_cur.port].push_back(r);
    end
    if (rst_n && order_check && cpu_awvalid && cpu_awready) begin
      if (aw_meta_cur.posted) begin
        posted_accepted_dw[aw_meta_cur.port] += int'(aw_meta_cur.dwords);
      end else if (aw_meta_cur.to_port) begin
        order_req_t r;
        r.need_dw = posted_accepted_dw[aw_meta_cur.port];
        r.pieces = 1;
        order_cfg_writes[aw_meta_cur.port].push_back(r);
      end
    end
  end

  function automatic void order_tlp(int p, tlp_fmt_type_e kind, int length);
    order_req_t r;
    if (!order_check) begin
      return;
    end
    unique case (kind)
      TlpMemWr32, TlpMemWr64: begin
        posted_pushed_dw[p] += length;
        return;
      end
      TlpCfgWr0, TlpCfgWr1: begin
        if (order_cfg_writes[p].size() == 0) begin
          fail($sformatf("port %0d: CfgWr that the order monitor did not expect", p));
          return;
        end
        r = order_cfg_writes[p].pop_front();
      end
      default: begin
        if (order_pieces_left[p] > 0) begin
          order_pieces_left[p]--;
          return;
        end
        if (order_reads[p].size() == 0) begin
          fail($sformatf("port %0d: read TLP that the order monitor did not expect", p));
          return;
        end
        r = order_reads[p].pop_front();
        order_pieces_left[p] = r.pieces - 1;
      end
    endcase
    order_checked++;
    if (posted_pushed_dw[p] < r.need_dw) begin
      fail($sformatf("port %0d: %s pushed after %0d posted dwords, %0d were accepted before it", p,
                     kind.name(), posted_pushed_dw[p], r.need_dw));
    end
  endfunction

  // RESPONSE CHECKS
  always @(posedge clk) begin
    if (rst_n && cpu_bvalid && cpu_bready) begin
      int id;
      id = int'(cpu_bid);
      if (bexp[id].size() == 0) begin
        fail($sformatf("B for ID %0d with nothing outstanding", id));
      end else begin
        axi_resp_e want;
        want = bexp[id].pop_front();
        writes_out--;
        if (cpu_bresp != want) begin
          fail($sformatf("B for ID %0d: %s, expected %s", id, cpu_bresp.name(), want.name()));
        end
      end
    end
    if (rst_n && cpu_rvalid && cpu_rready) begin
      int id;
      id = int'(cpu_rid);
      if (rexp[id].size() == 0) begin
        fail($sformatf("R for ID %0d with nothing outstanding", id));
      end else begin
        rexp_t e;
        logic [47:0] ba;
        logic [31:0] mask;
        e = rexp[id][0];
        ba = beat_address(e.addr, e.size, e.beat);
        mask = lane_mask(e.addr, e.size, e.beat);
        if (cpu_r.resp != e.resp) begin
          fail($sformatf("R for ID %0d at %h: %s, expected %s", id, ba, cpu_r.resp.name(),
                         e.resp.name()));
        end
        if (cpu_r.last != (e.beat == e.len)) begin
          fail($sformatf("R for ID %0d: last on beat %0d of %0d", id, e.beat, e.len + 1));
        end
        for (int b = 0; b < 32; b++) begin
          if (mask[b]) begin
            logic [7:0] want;
            unique case (e.kind)
              KindMem: want = mem_byte(e.port, {ba[47:5], 5'(b)});
              KindOnes: want = 8'hFF;
              default: want = e.cfg_data[8*(b%4)+:8];
            endcase
            if (cpu_r.data[8*b+:8] !== want) begin
              fail($sformatf("R for ID %0d at %h byte %0d: %h, expected %h", id, ba, b,
                             cpu_r.data[8*b+:8], want));
              break;
            end
          end
        end
        e.beat++;
        if (e.beat > e.len) begin
          void'(rexp[id].pop_front());
          reads_out--;
          last_r_cycle = cycle;
        end else begin
          rexp[id][0] = e;
        end
      end
    end
  end

  task automatic wait_idle(int unsigned limit, string what);
    int unsigned start;
    start = cycle;
    while (reads_out != 0 || writes_out != 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("%s: %0d reads and %0d writes unanswered after %0d cycles", what,
                       reads_out, writes_out, limit));
        return;
      end
    end
  endtask

  task automatic check_written();
    foreach (exp_mem[key]) begin
      if (!dev_mem.exists(key) || dev_mem[key] !== exp_mem[key]) begin
        fail($sformatf("device memory at %h: %h, expected %h", key,
                       dev_mem.exists(key) ? dev_mem[key] : 8'hxx, exp_mem[key]));
        return;
      end
    end
  endtask

  // TEST PHASES
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // Root port headers on bus 0, and master aborts for the rest of bus 0
  task automatic phase_ecam_local();
    int unsigned writes_before;
    int unsigned tlps_before;
    logic [31:0] data[NumPorts];
    int regs[NumPorts];
    for (int p = 0; p < NumPorts; p++) begin
      int r;
      r = urand(16);
      cpu_read(p % 4, p, ecam_addr(0, p, 0, r), 0, 2, KindCfg, AxiRespOkay, hdr_reg(p, r));
    end
    wait_idle(5000, "root port header reads");
    for (int p = 0; p < NumPorts; p++) begin
      regs[p] = 4 + urand(12);
      data[p] = next_random()[31:0];
      cpu_cfg_write(1, ecam_addr(0, p, 0, regs[p]), data[p], 4'hF, AxiRespOkay);
    end
    wait_idle(5000, "root port header writes");
    for (int p = 0; p < NumPorts; p++) begin
      if (hdr_reg(p, regs[p]) != data[p]) begin
        fail($sformatf("header write of port %0d register %0d not seen", p, regs[p]));
      end
      cpu_read(2, p, ecam_addr(0, p, 0, regs[p]), 0, 2, KindCfg, AxiRespOkay, data[p]);
    end
    wait_idle(5000, "root port header read back");

    writes_before = cfgbus_writes;
    tlps_before = tlp_count;
    cpu_read(3, 0, ecam_addr(0, NumPorts + 1, 0, 0), 0, 2, KindOnes, AxiRespOkay, '0);
    cpu_read(3, 0, ecam_addr(0, 1, 3, 0), 0, 2, KindOnes, AxiRespOkay, '0);
    cpu_cfg_write(3, ecam_addr(0, 1, 3, 4), 32'h1234_5678, 4'hF, AxiRespOkay);
    cpu_cfg_write(3, ecam_addr(0, 20, 0, 4), 32'h1234_5678, 4'hF, AxiRespOkay);
    cpu_read(3, 0, ecam_addr(0, 0, 0, 0), 1, 2, KindOnes, AxiRespSlvErr, '0);
    wait_idle(5000, "bus 0 master aborts");
    if (cfgbus_writes != writes_before || tlp_count != tlps_before) begin
      fail("a master-aborted access reached a header or a link");
    end
  endtask

  // Type 0 and Type 1 configuration TLPs
  task automatic phase_ecam_tlp();
    int ur_before;
    int ca_before;
    int keys[$];
    logic [31:0] values[$];
    logic [3:0] enables[$];
    for (int p = 0; p < NumPorts; p++) begin
      int f;
      int r;
      int bus1;
      int d;
      f = urand(8);
      r = urand(1024);
      bus1 = sec_bus(p) + 1 + urand(15);
      d = urand(32);
      cpu_read(4, p, ecam_addr(sec_bus(p), 0, f, r), 0, 2, KindCfg, AxiRespOkay,
               cfg_pattern(sec_bus(p), 0, f, r));
      cpu_read(5, p, ecam_addr(bus1, d, f, r), 0, 2, KindCfg, AxiRespOkay,
               cfg_pattern(bus1, d, f, r));
      cpu_read(4, p, ecam_addr(sec_bus(p), 1 + urand(31), 0, r), 0, 2, KindOnes, AxiRespOkay,
               '0);
    end
    cpu_read(6, 0, ecam_addr(250, 0, 0, 0), 0, 2, KindOnes, AxiRespOkay, '0);
    wait_idle(20000, "configuration reads");

    for (int p = 0; p < NumPorts; p++) begin
      int bus;
      int d;
      int f;
      int r;
      logic [31:0] value;
      logic [3:0] be;
      pcie_id_t id;
      bus = (p % 2 == 0) ? sec_bus(p) : sec_bus(p) + 2;
      d = (p % 2 == 0) ? 0 : 3;
      f = urand(8);
      r = urand(1024);
      value = next_random()[31:0];
      be = (p % 3 == 0) ? 4'b0011 : 4'b1111;
      cpu_cfg_write(7, ecam_addr(bus, d, f, r), value, be, AxiRespOkay);
      id.bus = 8'(bus);
      id.dev = 5'(d);
      id.func = 3'(f);
      keys.push_back(int'({id, 6'h0, 10'(r)}));
      values.push_back(value);
      enables.push_back(be);
    end
    wait_idle(20000, "configuration writes");
    foreach (keys[i]) begin
      if (!cfg_written.exists(keys[i])) begin
        fail($sformatf("configuration write %0d not seen", i));
      end else begin
        for (int b = 0; b < 4; b++) begin
          if (enables[i][b] && cfg_written[keys[i]][8*b+:8] != values[i][8*b+:8]) begin
            fail($sformatf("configuration write %0d data", i));
          end
        end
      end
    end

    // Completer ID 0:0.0 completes normally
    cfg_cpl_zero = 1;
    for (int p = 0; p < NumPorts; p++) begin
      cpu_read(8, p, ecam_addr(sec_bus(p), 0, 0, 0), 0, 2, KindCfg, AxiRespOkay,
               cfg_pattern(sec_bus(p), 0, 0, 0));
    end
    wait_idle(20000, "configuration reads answered by completer 0:0.0");
    cfg_cpl_zero = 0;

    // Completion status
    ur_before = count_errors(ErrCplUr);
    ca_before = count_errors(ErrCplAbort);
    cfg_status = CplUr;
    cpu_read(8, 1, ecam_addr(sec_bus(1), 0, 0, 1), 0, 2, KindOnes, AxiRespOkay, '0);
    cpu_cfg_write(8, ecam_addr(sec_bus(1), 0, 0, 1), 32'h0, 4'hF, AxiRespOkay);
    wait_idle(20000, "configuration UR");
    cfg_status = CplCrs;
    cpu_read(8, 2, ecam_addr(sec_bus(2), 0, 0, 1), 0, 2, KindOnes, AxiRespOkay, '0);
    wait_idle(20000, "configuration CRS");
    cfg_status = CplCa;
    cpu_read(8, 2, ecam_addr(sec_bus(2), 0, 0, 1), 0, 2, KindOnes, AxiRespSlvErr, '0);
    cpu_cfg_write(8, ecam_addr(sec_bus(2), 0, 0, 1), 32'h0, 4'hF, AxiRespSlvErr);
    wait_idle(20000, "configuration CA");
    cfg_status = CplSc;
    wait_cycles(5);
    if (count_errors(ErrCplUr) != ur_before + 2 || count_errors(ErrCplAbort) != ca_before + 2) begin
      fail($sformatf("configuration UR and CA logged %0d and %0d times, expected 2 and 2",
                     count_errors(ErrCplUr) - ur_before, count_errors(ErrCplAbort) - ca_before));
    end
    if (hdr_fmt_type(last_error(ErrCplAbort).hdr) != TlpCpl ||
        int'(last_error(ErrCplAbort).port) != 2) begin
      fail("completer abort logged without its completion header");
    end
  endtask

  task automatic phase_decerr();
    int ur_before;
    cpu_read(9, 0, UnclaimedAddr, 3, 5, KindOnes, AxiRespDecErr, '0);
    cpu_write(9, 0, UnclaimedAddr + 64, 1, 5, AxiRespDecErr, 0, 0);
    cfg.port[7].mem_space_en <= 1'b0;
    wait_cycles(2);
    cpu_read(10, 7, mem_window(7) + 48'(PatternOffset), 0, 5, KindOnes, AxiRespDecErr, '0);
    cpu_write(10, 7, pref_window(7), 0, 5, AxiRespDecErr, 0, 0);
    wait_idle(5000, "unclaimed addresses");
    cfg.port[7].mem_space_en <= 1'b1;
    ur_before = count_errors(ErrCplUr);
    cpu_read(11, 2, mem_window(2) + 48'(UrOffset), 1, 5, KindOnes, AxiRespSlvErr, '0);
    wait_idle(5000, "UR completion");
    wait_cycles(5);
    if (count_errors(ErrCplUr) != ur_before + 1 || !last_error(ErrCplUr).has_hdr ||
        int'(last_error(ErrCplUr).port) != 2) begin
      fail("UR completion of an MMIO read not logged with its header");
    end
  endtask

  // Reads answered without a TLP, twice as many as the immediate entries, while R is held.
  // AR must stall once the entries are full, and every read is answered after R opens.
  task automatic phase_imm_full();
    localparam int unsigned ImmReads = 2 * cal_outb_pkg::ImmTxns;
    localparam int unsigned StallCycles = 100;
    int unsigned start;
    int unsigned stalled;
    int unsigned tlps_before;
    int q;
    q = 6;
    tlps_before = tlp_count;
    ctl[q].state <= PortContained;
    r_stall_pct = 100;
    wait_cycles(2);
    for (int i = 0; i < ImmReads; i++) begin
      int id;
      int p;
      id = 20 + i % 4;
      p = i % NumPorts;
      unique case (i % 5)
        0: cpu_read(id, 0, UnclaimedAddr + 48'(128 * i), urand(4), 5, KindOnes, AxiRespDecErr,
                    '0);
        1: cpu_read(id, 0, ecam_addr(0, NumPorts + 1 + urand(8), urand(8), urand(1024)), 0, 2,
                    KindOnes, AxiRespOkay, '0);
        2: cpu_read(id, p, ecam_addr(sec_bus(p), 1 + urand(31), urand(8), urand(1024)), 0, 2,
                    KindOnes, AxiRespOkay, '0);
        3: cpu_read(id, q, mem_window(q) + 48'(PatternOffset) + 48'(64 * i), urand(2), 5,
                    KindOnes, AxiRespSlvErr, '0);
        default: cpu_read(id, p, ecam_addr(0, p, 0, 0), 0, 2, KindCfg, AxiRespOkay, hdr_reg(p, 0));
      endcase
    end

    // AR held for a while with R closed
    start = cycle;
    stalled = 0;
    while (stalled < StallCycles && cycle - start < 5000) begin
      @(posedge clk);
      stalled = (cpu_arvalid && !cpu_arready) ? stalled + 1 : 0;
    end
    if (stalled < StallCycles) begin
      fail("immediate entries full: AR never stalled with R held");
    end
    $display("immediate entries full: AR stalled with %0d reads not yet presented", ar_q.size());

    r_stall_pct = 20;
    wait_idle(5000, "reads of full immediate entries");
    ctl[q].state <= PortNormal;
    wait_cycles(20);
    if (tlp_count != tlps_before) begin
      fail("a read answered without a TLP reached a link");
    end
  endtask

  // Random MMIO to every port's windows, several IDs and sizes
  logic [47:0] wr_next[NumPorts];

  task automatic phase_mmio_random(int n);
    order_start();
    for (int i = 0; i < n; i++) begin
      int p;
      bit pref;
      int id;
      int size;
      int len;
      logic [47:0] addr;
      p = urand(NumPorts);
      pref = urand(2) != 0;
      id = urand(8);
      size = (urand(4) == 0) ? urand(5) : 5;
      if (urand(2) == 0) begin
        len = (size == 5) ? urand(8) : urand(4);
        addr = window(p, pref) + wr_next[p] + 48'(urand(64));
        if (size != 5) begin
          addr = addr & ~((48'd1 << size) - 1);
        end
        wr_next[p] += 48'h200;
        cpu_write(id, p, addr, len, size, AxiRespOkay, 1, 1);
      end else begin
        addr = window(p, pref) + 48'(PatternOffset) + 48'(urand(32'h1_0000));
        len = (size == 5) ? urand(32) : urand(16);
        if (size != 5) begin
          addr = addr & ~((48'd1 << size) - 1);
        end
        while (((addr & ~((48'd1 << size) - 1)) + 48'(len + 1) * (48'd1 << size) - 1) >> 12 !=
               addr >> 12) begin
          len--;
        end
        cpu_read(id, p, addr, len, size, KindMem, AxiRespOkay, '0);
      end
      if (urand(8) == 0) begin
        wait_cycles(urand(20));
      end
    end
    wait_idle(200000, "random MMIO");
    check_written();
    order_stop("random MMIO");
  endtask

  // Reads and configuration writes behind older posted writes of their port. The first
  // write of each round has its W held back, and a read to the next port must be answered
  // meanwhile.
  task automatic phase_behind_posted();
    int unsigned checked_before;
    order_start();
    checked_before = order_checked;
    for (int round = 0; round < 2 * NumPorts; round++) begin
      int p;
      int q;
      int reg_num;
      logic [47:0] addr;
      int unsigned start;
      p = round % NumPorts;
      q = (p + 1) % NumPorts;
      reg_num = 64 + round;
      addr = window(p, round >= NumPorts) + 48'(OrderOffset) + 48'(round) * 48'h400;

      w_hold = 1;
      cpu_write(40, p, addr, 7, 5, AxiRespOkay, 0, 1);
      while (aw_q.size() != 0 || cpu_awvalid) begin
        @(posedge clk);
      end
      cpu_read(41, p, addr + 48'h20, 0, 2, KindMem, AxiRespOkay, '0);
      cpu_read(42, p, addr + 48'h40, 3, 5, KindMem, AxiRespOkay, '0);
      cpu_read(43, p, ecam_addr(sec_bus(p), 0, 0, reg_num), 0, 2, KindCfg, AxiRespOkay,
               cfg_pattern(sec_bus(p), 0, 0, reg_num));
      cpu_read(44, q, window(q, 0) + 48'(PatternOffset) + 48'(round) * 48'h40, 1, 5, KindMem,
               AxiRespOkay, '0);
      start = cycle;
      while (rexp[44].size() != 0 && cycle - start < 2000) begin
        @(posedge clk);
      end
      if (rexp[44].size() != 0) begin
        fail($sformatf("read to port %0d held while a write to port %0d waits for W", q, p));
      end
      wait_cycles(20);
      w_hold = 0;

      cpu_write(45, p, addr + 48'h200, 7, 5, AxiRespOkay, 0, 1);
      cpu_cfg_write(46, ecam_addr(sec_bus(p), 0, 0, reg_num), 32'hC0DE_0000 + 32'(round), 4'hF,
                    AxiRespOkay);
      cpu_read(47, p, addr + 48'h300, 7, 5, KindMem, AxiRespOkay, '0);
      wait_idle(20000, "requests behind posted writes");
    end
    check_written();
    if (order_checked - checked_before != 2 * NumPorts * 6) begin
      fail($sformatf("%0d requests checked behind posted writes, expected %0d",
                     order_checked - checked_before, 2 * NumPorts * 6));
    end
    order_stop("requests behind posted writes");
  endtask

  // A posted write passes reads that wait for tags
  task automatic phase_posted_passes_reads();
    int unsigned seen_before;
    int unsigned start;
    int p;
    p = 3;
    silent_port[p] = 1;
    seen_before = memrd_seen[p];
    // Reads of 1 KB take eight tags each
    for (int i = 0; i < NumTags / 8 + 1; i++) begin
      cpu_read(20 + (i % 2), p, mem_window(p) + 48'(PatternOffset) + 48'(1024 * i), 31, 5,
               KindOnes, AxiRespSlvErr, '0);
    end
    start = cycle;
    while (memrd_seen[p] - seen_before < NumTags && cycle - start < 20000) begin
      @(posedge clk);
    end
    if (memrd_seen[p] - seen_before != NumTags) begin
      fail($sformatf("%0d reads issued before the tags ran out, expected %0d",
                     memrd_seen[p] - seen_before, NumTags));
    end
    wait_cycles(100);
    cpu_write(30, p, mem_window(p) + 48'h8_0000, 3, 5, AxiRespOkay, 0, 1);
    start = cycle;
    while (writes_out != 0 && cycle - start < 2000) begin
      @(posedge clk);
    end
    if (writes_out != 0 || reads_out == 0) begin
      fail("posted write did not pass the reads waiting for tags");
    end
    wait_idle(3 * ShortTimeout * TickPeriod + 10000, "reads of a silent device");
    silent_port[p] = 0;
    check_written();
  endtask

  function automatic err_report_t last_error(err_type_e kind);
    for (int i = err_log.size() - 1; i >= 0; i--) begin
      if (err_log[i].err == kind) begin
        return err_log[i];
      end
    end
    return '0;
  endfunction

  // A read that is never answered, timed against the programmed timeout. The tick runs
  // every period cycles, so the 64 ms end can be run with a shortened tick.
  task automatic phase_timeout(int unsigned timeout, int unsigned period);
    int count_before;
    int unsigned elapsed;
    int unsigned elapsed_ticks;
    int unsigned r_tick;
    err_report_t report;
    int p;
    p = 4;
    tick_period = period;
    cfg.cpl_timeout <= TimeoutWidth'(timeout);
    wait_cycles(2);
    count_before = count_errors(ErrCplTimeout);
    cpu_read(40, p, mem_window(p) + 48'(SilentOffset) + 48'h40, 0, 5, KindOnes, AxiRespSlvErr,
             '0);
    while (reads_out != 0 && cycle - last_silent_push_cycle < (timeout + 10) * period + 5000)
      @(posedge clk);
    r_tick = ticks;
    wait_cycles(5);
    elapsed = last_r_cycle - last_silent_push_cycle;
    elapsed_ticks = r_tick - last_silent_push_tick;
    $display("timeout of %0d ticks, tick every %0d cycles: R after %0d cycles (%0d ticks)",
             timeout, period, elapsed, elapsed_ticks);
    if (reads_out != 0) begin
      fail($sformatf("timeout of %0d ticks: read not answered", timeout));
    end
    if (elapsed < timeout * period || elapsed_ticks > timeout + LateTicks) begin
      fail($sformatf("timeout of %0d ticks answered after %0d cycles, %0d ticks", timeout,
                     elapsed, elapsed_ticks));
    end
    if (count_errors(ErrCplTimeout) != count_before + 1) begin
      fail($sformatf("%0d timeouts reported, expected 1", count_errors(ErrCplTimeout) -
                                                           count_before));
    end
    report = last_error(ErrCplTimeout);
    if (!report.has_hdr || report.hdr != last_silent_hdr || int'(report.port) != p) begin
      fail($sformatf("timeout reported with header %h, port %0d; request header %h", report.hdr,
                     report.port, last_silent_hdr));
    end
    tick_period = TickPeriod;
    cfg.cpl_timeout <= TimeoutWidth'(ShortTimeout);
    wait_cycles(2);
  endtask

  // A completion in the last cycle before the expiry or in its first cycle wins; one a cycle
  // later is unexpected. Each read gets exactly one answer.
  task automatic phase_race();
    int unexp_before;
    int timeout_before;
    err_report_t report;
    int p;
    p = 6;
    unexp_before = count_errors(ErrUnexpCpl);
    timeout_before = count_errors(ErrCplTimeout);
    cpu_read(49, p, mem_window(p) + 48'(RaceEarlyOffset) + 48'h80, 0, 5, KindMem, AxiRespOkay,
             '0);
    wait_idle(ShortTimeout * TickPeriod + 5000, "completion in the cycle before the expiry");
    wait_cycles(5);
    if (count_errors(ErrUnexpCpl) != unexp_before || count_errors(ErrCplTimeout) != timeout_before)
        begin
      fail("completion in the cycle before the expiry lost to the timeout");
    end
    cpu_read(50, p, mem_window(p) + 48'(RaceSameOffset) + 48'h80, 0, 5, KindMem, AxiRespOkay,
             '0);
    wait_idle(ShortTimeout * TickPeriod + 5000, "completion in the expiry cycle");
    wait_cycles(5);
    if (count_errors(ErrUnexpCpl) != unexp_before || count_errors(ErrCplTimeout) != timeout_before)
        begin
      fail("completion in the expiry cycle lost to the timeout");
    end
    cpu_read(51, p, mem_window(p) + 48'(RaceLateOffset) + 48'h80, 0, 5, KindOnes, AxiRespSlvErr,
             '0);
    wait_idle(ShortTimeout * TickPeriod + 5000, "completion after the expiry");
    wait_cycles(20);
    if (count_errors(ErrUnexpCpl) != unexp_before + 1 ||
        count_errors(ErrCplTimeout) != timeout_before + 1) begin
      fail("completion after the expiry not treated as unexpected");
    end
    report = last_error(ErrCplTimeout);
    if (hdr_fmt_type(report.hdr) != TlpMemRd32 || report.hdr[2] != 32'(mem_window(p) +
        48'(RaceLateOffset) + 48'h80) || !report.has_hdr) begin
      fail($sformatf("timeout of the late read logged with header %h", report.hdr));
    end
  endtask

  // Every port holds all its tags with single-dword reads at once
  task automatic phase_all_tags();
    int unsigned seen_before[NumPorts];
    int unsigned start;
    bit full;
    hold_cpl = 1;
    for (int p = 0; p < NumPorts; p++) begin
      seen_before[p] = memrd_seen[p];
    end
    for (int i = 0; i < NumTags; i++) begin
      for (int p = 0; p < NumPorts; p++) begin
        cpu_read(70 + p, p, mem_window(p) + 48'(PatternOffset) + 48'(64 * i + 4 * p), 0, 2,
                 KindMem, AxiRespOkay, '0);
      end
    end
    start = cycle;
    full = 0;
    while (!full && cycle - start < 20000) begin
      @(posedge clk);
      full = 1;
      for (int p = 0; p < NumPorts; p++) begin
        if (memrd_seen[p] - seen_before[p] < NumTags) begin
          full = 0;
        end
      end
    end
    $display("all tags: %0d single-dword reads in flight on %0d ports after %0d cycles",
             NumTags * NumPorts, NumPorts, cycle - start);
    if (!full) begin
      fail("not every port reached all its tags in flight at once");
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (!busy[p]) begin
        fail($sformatf("port %0d not busy with its tags in flight", p));
      end
    end
    hold_cpl = 0;
    wait_idle(50000, "reads on every tag of every port");
    wait_cycles(5);
    if (busy != '0) begin
      fail($sformatf("ports still busy after every request was answered: %b", busy));
    end
  endtask

  // Four reads per ID on every tag of a port, completions released in a shuffled order
  task automatic phase_shuffled_ids();
    int unsigned seen_before[NumPorts];
    int unsigned start;
    bit full;
    hold_cpl = 1;
    for (int p = 0; p < NumPorts; p++) begin
      seen_before[p] = memrd_seen[p];
    end
    for (int i = 0; i < NumTags; i++) begin
      for (int p = 0; p < NumPorts; p++) begin
        cpu_read(100 + 8 * p + i % 8, p,
                 mem_window(p) + 48'(PatternOffset) + 48'(128 * i + 4 * (i % 8)), 0, 2, KindMem,
                 AxiRespOkay, '0);
      end
    end
    start = cycle;
    full = 0;
    while (!full && cycle - start < 20000) begin
      @(posedge clk);
      full = 1;
      for (int p = 0; p < NumPorts; p++) begin
        if (memrd_seen[p] - seen_before[p] < NumTags || cplq[p].size() < NumTags) begin
          full = 0;
        end
      end
    end
    if (!full) begin
      fail("shuffled IDs: not every port reached all its tags in flight at once");
    end
    shuffle_held_completions();
    start = cycle;
    hold_cpl = 0;
    wait_idle(50000, "shuffled completions of reads sharing IDs");
    $display("shuffled IDs: %0d reads on %0d IDs answered in order after %0d cycles",
             NumTags * NumPorts, 8 * NumPorts, cycle - start);
  endtask

  // Every place of the write table in use and completions released shuffled. Writes of IDs
  // that wait on nothing are answered while the table is full, and every other ID answers
  // in order, which the DECERR writes queued behind held configuration writes make visible.
  task automatic phase_write_table();
    localparam int unsigned Shared = 16;
    localparam int unsigned Behind = 24;
    localparam int unsigned Fresh = 8;
    int unsigned start;
    int held;
    bit full;
    bit fresh_done;
    hold_cpl = 1;
    b_stall_pct = 50;
    cfg_status = CplSc;
    for (int k = 0; k < NumTags + 2; k++) begin
      for (int p = 0; p < NumPorts; p++) begin
        cpu_cfg_write(150 + (k * NumPorts + p) % Shared, ecam_addr(sec_bus(p), 0, 0,
                                                                   k * NumPorts + p),
                      next_random()[31:0], 4'b1111, AxiRespOkay);
      end
      if (k < Behind) begin
        cpu_write(150 + k % Shared, 0, UnclaimedAddr + 48'(32 * k), 0, 5, AxiRespDecErr, 0, 0);
      end
    end
    held = (NumTags + 2) * NumPorts + Behind;
    start = cycle;
    full = 0;
    while (!full && cycle - start < 20000) begin
      @(posedge clk);
      full = (aw_q.size() == 0) && (w_q.size() == 0);
      for (int p = 0; p < NumPorts; p++) begin
        if (cplq[p].size() < NumTags) begin
          full = 0;
        end
      end
    end
    if (!full) begin
      fail("write table: configuration writes did not take every tag");
    end
    start = cycle;
    for (int i = 0; i < Fresh; i++) begin
      cpu_write(170 + i, i % NumPorts, window(i % NumPorts, 0) + 48'h50_0000 + 48'(64 * i), 0, 5,
                AxiRespOkay, 0, 1);
    end
    fresh_done = 0;
    while (!fresh_done && cycle - start < 3000) begin
      @(posedge clk);
      fresh_done = 1;
      for (int i = 0; i < Fresh; i++) begin
        if (bexp[170+i].size() != 0) begin
          fresh_done = 0;
        end
      end
    end
    $display("write table full: writes of free IDs answered after %0d cycles", cycle - start);
    if (!fresh_done) begin
      fail("write table full: writes of IDs with nothing outstanding not answered");
    end
    if (writes_out != held) begin
      fail($sformatf("write table full: %0d writes behind held ones answered early",
                     held - writes_out));
    end
    shuffle_held_completions();
    start = cycle;
    hold_cpl = 0;
    wait_idle(50000, "writes of a full write table");
    $display("write table full: %0d writes on %0d IDs answered in order after %0d cycles", held,
             Shared, cycle - start);
    b_stall_pct = 20;
    check_written();
  endtask

  // Reads of every port share eight IDs, with DECERR reads among them, and completions are
  // released shuffled. R returns in order per ID although each port picks on its own.
  task automatic phase_shared_read_ids();
    int unsigned start;
    bit full;
    hold_cpl = 1;
    r_stall_pct = 50;
    for (int i = 0; i < NumTags; i++) begin
      for (int p = 0; p < NumPorts; p++) begin
        cpu_read(200 + (i + p) % 8, p,
                 mem_window(p) + 48'(PatternOffset) + 48'(128 * i + 8 * p), urand(2), 2,
                 KindMem, AxiRespOkay, '0);
      end
      if (i % 4 == 0) begin
        cpu_read(200 + i % 8, 0, UnclaimedAddr + 48'(32 * i), 0, 5, KindOnes, AxiRespDecErr,
                 '0);
      end
    end
    start = cycle;
    full = 0;
    while (!full && cycle - start < 20000) begin
      @(posedge clk);
      full = 1;
      for (int p = 0; p < NumPorts; p++) begin
        if (cplq[p].size() < NumTags) begin
          full = 0;
        end
      end
    end
    if (!full) begin
      fail("shared read IDs: not every port reached all its tags in flight at once");
    end
    shuffle_held_completions();
    start = cycle;
    hold_cpl = 0;
    wait_idle(50000, "shuffled completions of reads sharing IDs across ports");
    $display("shared read IDs: %0d reads on 8 IDs across %0d ports answered after %0d cycles",
             NumTags * NumPorts + NumTags / 4, NumPorts, cycle - start);
    r_stall_pct = 20;
  endtask

  // A silent port with its tags and queue full does not delay other ports
  task automatic phase_no_blocking();
    int unsigned seen_before;
    int unsigned start;
    int unsigned worst;
    int held;
    int timeouts_before;
    int p;
    p = 2;
    timeouts_before = count_errors(ErrCplTimeout);
    silent_port[p] = 1;
    seen_before = memrd_seen[p];
    for (int i = 0; i < NumTags + 4; i++) begin
      cpu_read(90 + (i % 4), p, mem_window(p) + 48'(PatternOffset) + 48'(64 * i), 0, 2,
               KindOnes, AxiRespSlvErr, '0);
    end
    held = NumTags + 4;
    start = cycle;
    while ((memrd_seen[p] - seen_before < NumTags || ar_q.size() != 0 || cpu_arvalid) &&
           cycle - start < 20000) begin
      @(posedge clk);
    end
    if (memrd_seen[p] - seen_before != NumTags || ar_q.size() != 0 || cpu_arvalid) begin
      fail("the silent port did not take all its tags and queue entries");
    end
    worst = 0;
    for (int i = 0; i < 40; i++) begin
      int q;
      int unsigned t0;
      q = (p + 1 + urand(NumPorts - 1)) % NumPorts;
      t0 = cycle;
      if (i % 3 == 2) begin
        cpu_write(100 + (i % 4), q, window(q, 0) + 48'h40_0000 + 48'(64 * i), 1, 5, AxiRespOkay,
                  0, 1);
        while (writes_out != 0 && cycle - t0 < 5000) @(posedge clk);
      end else begin
        cpu_read(100 + (i % 4), q, mem_window(q) + 48'(PatternOffset) + 48'(64 * i), 0, 2,
                 KindMem, AxiRespOkay, '0);
        while (reads_out != held && cycle - t0 < 5000) @(posedge clk);
      end
      if (cycle - t0 > worst) begin
        worst = cycle - t0;
      end
    end
    $display("silent port %0d full: worst latency to other ports %0d cycles", p, worst);
    if (worst > 2 * cpl_delay_max + 100) begin
      fail($sformatf("requests to other ports took %0d cycles while port %0d was full", worst, p));
    end
    if (reads_out != held || writes_out != 0) begin
      fail("requests to other ports not answered while a port was full");
    end
    wait_idle(3 * ShortTimeout * TickPeriod + 10000, "reads of a full silent port");
    wait_cycles(200);
    if (count_errors(ErrCplTimeout) != timeouts_before + NumTags + 4) begin
      fail($sformatf("%0d timeouts reported for %0d silent reads",
                     count_errors(ErrCplTimeout) - timeouts_before, NumTags + 4));
    end
    silent_port[p] = 0;
    check_written();
  endtask

  // A port whose egress queue takes no non-posted TLP holds only its own requests. Its first
  // request waits in the push register or beside the port and the rest in its queues, while
  // requests to every other port are answered. The credits then return, or the port goes down.
  task automatic phase_np_stuck();
    int p;
    int held_reads;
    int held_writes;
    int unsigned start;
    int unsigned worst;
    int unsigned down_cycle;
    int unsigned tlps_before;
    logic [47:0] base;
    p = 6;
    for (int round = 0; round < 2; round++) begin
      bit down;
      down = (round == 1);
      base = mem_window(p) + 48'(PatternOffset) + 48'h4_0000 + 48'(round) * 48'h1000;
      // The egress model's ready is combinational, so it changes between clock edges
      @(negedge clk);
      np_stuck[p] = 1;
      silent_port[p] = down;
      tlps_before = port_tlps[p];
      for (int i = 0; i < 3; i++) begin
        cpu_read(110 + i, p, base + 48'(128 * i), 0, 2, down ? KindOnes : KindMem,
                 down ? AxiRespSlvErr : AxiRespOkay, '0);
      end
      if (down) begin
        cpu_read(113, p, base + 48'h400, 1, 5, KindOnes, AxiRespSlvErr, '0);
      end else begin
        cpu_read(113, p, ecam_addr(sec_bus(p), 0, 0, 300), 0, 2, KindCfg, AxiRespOkay,
                 cfg_pattern(sec_bus(p), 0, 0, 300));
        cpu_cfg_write(114, ecam_addr(sec_bus(p), 0, 0, 301), 32'h5A5A_0000, 4'hF, AxiRespOkay);
      end
      start = cycle;
      while ((ar_q.size() != 0 || aw_q.size() != 0 || w_q.size() != 0 || cpu_arvalid ||
              cpu_awvalid || cpu_wvalid) && cycle - start < 2000) begin
        @(posedge clk);
      end
      wait_cycles(100);
      held_reads = reads_out;
      held_writes = writes_out;
      if (port_tlps[p] != tlps_before || held_reads != 4 || held_writes != (down ? 0 : 1)) begin
        fail($sformatf("port %0d without non-posted credits: %0d TLPs taken, %0d reads and %0d writes open",
                       p, port_tlps[p] - tlps_before, held_reads, held_writes));
      end

      worst = 0;
      for (int i = 0; i < 40; i++) begin
        int q;
        int unsigned t0;
        q = (p + 1 + urand(NumPorts - 1)) % NumPorts;
        t0 = cycle;
        unique case (i % 4)
          0: cpu_read(120 + (i % 4), q, mem_window(q) + 48'(PatternOffset) + 48'(64 * i), 0, 2,
                      KindMem, AxiRespOkay, '0);
          1: cpu_read(120 + (i % 4), q, ecam_addr(sec_bus(q), 0, 0, 310 + i), 0, 2, KindCfg,
                      AxiRespOkay, cfg_pattern(sec_bus(q), 0, 0, 310 + i));
          2: cpu_write(120 + (i % 4), q, window(q, 0) + 48'h48_0000 + 48'(64 * i), 1, 5,
                       AxiRespOkay, 0, 1);
          default: cpu_cfg_write(120 + (i % 4), ecam_addr(sec_bus(q), 0, 0, 310 + i),
                                 32'hA5A5_0000 + 32'(i), 4'hF, AxiRespOkay);
        endcase
        while ((reads_out != held_reads || writes_out != held_writes) && cycle - t0 < 2000) begin
          @(posedge clk);
        end
        if (cycle - t0 > worst) begin
          worst = cycle - t0;
        end
        if (reads_out != held_reads || writes_out != held_writes) begin
          break;
        end
      end
      $display("port %0d without non-posted credits: worst latency to other ports %0d cycles", p,
               worst);
      if (worst > 2 * cpl_delay_max + 100) begin
        fail($sformatf("requests to other ports took %0d cycles while port %0d had no credits",
                       worst, p));
      end

      if (!down) begin
        @(negedge clk);
        np_stuck[p] = 0;
        wait_idle(5000, "requests after the non-posted credits returned");
      end else begin
        ctl[p].state <= PortDown;
        ctl[p].flush <= 1'b1;
        @(posedge clk);
        ctl[p].flush <= 1'b0;
        down_cycle = cycle;
        while ((reads_out != 0 || writes_out != 0) && cycle - down_cycle < 4 * AnswerCycles) begin
          @(posedge clk);
        end
        $display("port %0d without non-posted credits: last read answered %0d cycles after link down",
                 p, last_r_cycle - down_cycle);
        if (reads_out != 0 || writes_out != 0 || last_r_cycle - down_cycle > AnswerCycles) begin
          fail($sformatf("requests of a port that went down answered after %0d cycles, %0d left",
                         last_r_cycle - down_cycle, reads_out + writes_out));
        end
        wait_cycles(20);
        ctl[p].state <= PortNormal;
        @(negedge clk);
        np_stuck[p] = 0;
        silent_port[p] = 0;
        wait_cycles(5);
        for (int i = 0; i < 4; i++) begin
          cpu_read(110 + i, p, base + 48'h800 + 48'(128 * i), 0, 5, KindMem, AxiRespOkay, '0);
        end
        wait_idle(5000, "reads after the port came back");
      end
    end
    check_written();
  endtask

  // A request's timeout runs from its first beat on the link. One that waits past the
  // timeout for non-posted credits is answered at its wait bound, dropped unsent, and its
  // slot is given out again only after it left the queue.
  task automatic phase_send_wait();
    int p;
    int unsigned start;
    int unsigned elapsed;
    int count_before;
    int unsigned withdrawn_before;
    int unsigned seen_before;
    logic [47:0] addr;
    p = 5;

    // Held for half the timeout
    count_before = count_errors(ErrCplTimeout);
    np_hold[p] = 1;
    cpu_read(52, p, mem_window(p) + 48'(SilentOffset) + 48'h100, 0, 5, KindOnes, AxiRespSlvErr,
             '0);
    wait_cycles(ShortTimeout * TickPeriod / 2);
    np_hold[p] = 0;
    start = cycle;
    while (reads_out != 0 && cycle - start < (ShortTimeout + 10) * TickPeriod + 5000) begin
      @(posedge clk);
    end
    wait_cycles(5);
    elapsed = last_r_cycle - np_move_cycle[p];
    $display("request held %0d cycles: R %0d cycles after its first beat moved",
             ShortTimeout * TickPeriod / 2, elapsed);
    if (reads_out != 0 || elapsed < ShortTimeout * TickPeriod ||
        elapsed > (ShortTimeout + LateTicks) * TickPeriod) begin
      fail($sformatf("timeout answered %0d cycles after the request moved, %0d reads open",
                     elapsed, reads_out));
    end
    if (count_errors(ErrCplTimeout) != count_before + 1) begin
      fail($sformatf("%0d timeouts reported for the held request, expected 1",
                     count_errors(ErrCplTimeout) - count_before));
    end

    // Held past the wait bound: a memory read and a configuration read
    count_before = count_errors(ErrCplTimeout);
    withdrawn_before = np_withdrawn[p];
    seen_before = memrd_seen[p];
    np_hold[p] = 1;
    addr = mem_window(p) + 48'(PatternOffset) + 48'h9000;
    cpu_read(53, p, addr, 0, 5, KindOnes, AxiRespSlvErr, '0);
    cpu_read(54, p, ecam_addr(sec_bus(p), 0, 0, 330), 0, 2, KindOnes, AxiRespSlvErr, '0);
    start = cycle;
    while (reads_out != 0 && cycle - start < (ShortTimeout + 10) * TickPeriod + 5000) begin
      @(posedge clk);
    end
    wait_cycles(5);
    $display("requests held past the wait bound: answered %0d cycles after AR, %0d withdrawn",
             last_r_cycle - start, np_withdrawn[p] - withdrawn_before);
    if (reads_out != 0 || last_r_cycle - start < ShortTimeout * TickPeriod) begin
      fail($sformatf("requests held past the wait bound: %0d open, last answer after %0d cycles",
                     reads_out, last_r_cycle - start));
    end
    if (np_withdrawn[p] != withdrawn_before + 2) begin
      fail($sformatf("%0d of the 2 answered requests withdrawn", np_withdrawn[p] -
                                                                 withdrawn_before));
    end
    if (count_errors(ErrCplTimeout) != count_before + 2) begin
      fail($sformatf("%0d timeouts reported for the withdrawn requests, expected 2",
                     count_errors(ErrCplTimeout) - count_before));
    end

    // Later reads take the slots again while the port still holds its credits
    for (int i = 0; i < 4; i++) begin
      cpu_read(55 + i, p, mem_window(p) + 48'(PatternOffset) + 48'hA000 + 48'(128 * i), 0, 5,
               KindMem, AxiRespOkay, '0);
    end
    wait_cycles(200);
    np_hold[p] = 0;
    wait_idle(5000, "reads after the withdrawn requests");
    wait_cycles(20);
    foreach (device_seen_addr[p][i]) begin
      if (device_seen_addr[p][i] == addr) begin
        fail($sformatf("withdrawn read of %h reached the device", addr));
      end
    end
    if (memrd_seen[p] != seen_before + 4) begin
      fail($sformatf("%0d reads reached the device, expected the 4 later ones",
                     memrd_seen[p] - seen_before));
    end
  endtask

  // COMPLETION FENCE
  // A sent read that expires is answered as timed out once its port's fence for the expiry
  // tick is done, or two ticks after the expiry at the latest, and no completion counted for
  // its tag waits to be checked. Until then a completion still completes it.
  task automatic wait_tick(int unsigned tick_value, int unsigned extra);
    while (ticks < tick_value) @(posedge clk);
    wait_cycles(extra);
  endtask

  // A read the device never answers, and the tick at which it expires
  task automatic fence_read(int id, int p, logic [47:0] offset, output int unsigned expiry);
    int unsigned sent_before;
    int unsigned start;
    sent_before = last_silent_push_cycle;
    start = cycle;
    cpu_read(id, p, mem_window(p) + 48'(SilentOffset) + offset, 0, 5, KindOnes, AxiRespSlvErr,
             '0);
    while (last_silent_push_cycle == sent_before && cycle - start < AnswerCycles)
      @(posedge clk);
    if (last_silent_push_cycle == sent_before) begin
      fail($sformatf("port %0d: read %0d not sent", p, id));
    end
    expiry = last_silent_push_tick + int'(cfg.cpl_timeout) + 1;
  endtask

  function automatic void check_waiting(int timeouts_before, string what);
    if (reads_out == 0) begin
      fail($sformatf("%s: read answered", what));
    end
    if (count_errors(ErrCplTimeout) != timeouts_before) begin
      fail($sformatf("%s: timeout reported", what));
    end
  endfunction

  // The answer comes after release_cycle and is reported once with the read's header
  task automatic check_fence_answer(int p, int timeouts_before, int unsigned release_cycle,
                                    string what, output int unsigned answer_tick);
    err_report_t report;
    while (reads_out != 0 && cycle - release_cycle < AnswerCycles) @(posedge clk);
    answer_tick = ticks;
    wait_cycles(20);
    $display("%s: answered %0d cycles after the release", what, last_r_cycle - release_cycle);
    if (reads_out != 0) begin
      fail($sformatf("%s: not answered %0d cycles after the release", what, AnswerCycles));
    end else if (last_r_cycle <= release_cycle) begin
      fail($sformatf("%s: answered in cycle %0d, before the release in cycle %0d", what,
                     last_r_cycle, release_cycle));
    end
    if (count_errors(ErrCplTimeout) != timeouts_before + 1) begin
      fail($sformatf("%s: %0d timeouts reported, expected 1", what,
                     count_errors(ErrCplTimeout) - timeouts_before));
    end
    report = last_error(ErrCplTimeout);
    if (!report.has_hdr || report.hdr != last_silent_hdr || int'(report.port) != p) begin
      fail($sformatf("%s: timeout reported with header %h, port %0d; request header %h", what,
                     report.hdr, report.port, last_silent_hdr));
    end
  endtask

  // Fence of the expiry tick held, then done before the next tick
  task automatic phase_fence_held();
    int p;
    int timeouts_before;
    int unsigned expiry;
    int unsigned release_cycle;
    int unsigned answer_tick;
    p = 3;
    timeouts_before = count_errors(ErrCplTimeout);
    cpl_fence[p].done = '0;
    fence_read(70, p, 48'h40, expiry);
    wait_tick(expiry, 30);
    check_waiting(timeouts_before, "fence of the expiry tick held");

    // The previous tick's entry says nothing about this read
    cpl_fence[p].done[1] = 1'b1;
    wait_cycles(20);
    check_waiting(timeouts_before, "only the previous tick's fence done");

    cpl_fence[p].done[0] = 1'b1;
    release_cycle = cycle;
    check_fence_answer(p, timeouts_before, release_cycle, "fence done in the expiry tick",
                       answer_tick);
    if (answer_tick != expiry) begin
      fail($sformatf("fence done in the expiry tick: answered at tick %0d, expiry %0d",
                     answer_tick, expiry));
    end
    cpl_fence[p].done = '1;
  endtask

  // Fence held into the next tick, then done
  task automatic phase_fence_next_tick();
    int p;
    int timeouts_before;
    int unsigned expiry;
    int unsigned release_cycle;
    int unsigned answer_tick;
    p = 3;
    timeouts_before = count_errors(ErrCplTimeout);
    cpl_fence[p].done = '0;
    fence_read(71, p, 48'h80, expiry);
    wait_tick(expiry + 1, 30);
    check_waiting(timeouts_before, "fence held into the next tick");

    // The expiry tick's entry is done, the entry of the tick since is not
    cpl_fence[p].done = 2'b10;
    release_cycle = cycle;
    check_fence_answer(p, timeouts_before, release_cycle, "fence done a tick after the expiry",
                       answer_tick);
    if (answer_tick != expiry + 1) begin
      fail($sformatf("fence done a tick after the expiry: answered at tick %0d, expected %0d",
                     answer_tick, expiry + 1));
    end
    cpl_fence[p].done = '1;
  endtask

  // Fence never done: answered at the second tick after the expiry
  task automatic phase_fence_never();
    int p;
    int timeouts_before;
    int unsigned expiry;
    int unsigned move_tick;
    int unsigned second_cycle;
    int unsigned answer_tick;
    p = 3;
    timeouts_before = count_errors(ErrCplTimeout);
    cpl_fence[p].done = '0;
    fence_read(72, p, 48'hC0, expiry);
    move_tick = last_silent_push_tick;
    wait_tick(expiry + 1, TickPeriod - 10);
    check_waiting(timeouts_before, "fence never done, before the second tick");
    wait_tick(expiry + 2, 0);
    second_cycle = cycle;
    check_fence_answer(p, timeouts_before, second_cycle, "fence never done", answer_tick);
    if (answer_tick != expiry + 2) begin
      fail($sformatf("fence never done: answered at tick %0d, expected %0d", answer_tick,
                     expiry + 2));
    end
    if (answer_tick - move_tick > int'(cfg.cpl_timeout) + LateTicks) begin
      fail($sformatf("fence never done: answered %0d ticks after the request moved",
                     answer_tick - move_tick));
    end
    cpl_fence[p].done = '1;
  endtask

  // A completion a tick after the expiry completes the read while the fence is held
  task automatic phase_fence_cpl();
    int p;
    int timeouts_before;
    int unexp_before;
    p = 3;
    timeouts_before = count_errors(ErrCplTimeout);
    unexp_before = count_errors(ErrUnexpCpl);
    cpl_fence[p].done = '0;
    cpu_read(73, p, mem_window(p) + 48'(RaceWaitOffset) + 48'h40, 0, 5, KindMem, AxiRespOkay,
             '0);
    wait_idle((ShortTimeout + 2) * TickPeriod + 5000, "completion while the fence is held");
    wait_cycles(20);
    if (count_errors(ErrCplTimeout) != timeouts_before ||
        count_errors(ErrUnexpCpl) != unexp_before) begin
      fail("completion while the fence is held lost to the timeout");
    end
    cpl_fence[p].done = '1;
  endtask

  // Port p leaves normal while its read of tag waits, which is answered at once without a timeout
  task automatic contain_waiting(int p, int tag, int timeouts_before, string why);
    int unsigned down_cycle;
    ctl[p].state <= PortDown;
    ctl[p].flush <= 1'b1;
    @(posedge clk);
    ctl[p].flush <= 1'b0;
    down_cycle = cycle;
    if (tag_free_tick[p][tag] < ticks + int'(cfg.cpl_timeout)) begin
      tag_free_tick[p][tag] = ticks + int'(cfg.cpl_timeout);
    end
    while (reads_out != 0 && cycle - down_cycle < AnswerCycles) @(posedge clk);
    wait_cycles(20);
    $display("containment with %s: answered %0d cycles after link down", why,
             last_r_cycle - down_cycle);
    if (reads_out != 0) begin
      fail($sformatf("read held by %s not answered at the containment", why));
    end
    if (count_errors(ErrCplTimeout) != timeouts_before) begin
      fail("timeout reported for a read answered by the containment");
    end
  endtask

  // A port that leaves normal answers a read waiting for its fence at once and logs no timeout
  task automatic phase_fence_contained();
    int p;
    int timeouts_before;
    int unsigned expiry;
    int tag;
    p = 3;
    timeouts_before = count_errors(ErrCplTimeout);
    cpl_fence[p].done = '0;
    fence_read(75, p, 48'h100, expiry);
    tag = int'(last_silent_hdr[1][15:8]);
    wait_tick(expiry, 40);
    check_waiting(timeouts_before, "fence held before the containment");

    contain_waiting(p, tag, timeouts_before, "the fence held");
    ctl[p].state <= PortNormal;
    cpl_fence[p].done = '1;
    wait_cycles(20);
    cpu_read(76, p, mem_window(p) + 48'(PatternOffset) + 48'h3000, 1, 5, KindMem, AxiRespOkay,
             '0);
    wait_idle(5000, "read after the containment");
  endtask

  // COMPLETION COUNTS
  // The receive unit reports each completion it queued for the CPU path. One counted for a
  // tag by the expiry holds the timeout until its first beat is checked, however long it
  // waits. Counting stops at the fence, and notes for another tag value or requester count
  // for nothing.
  task automatic send_note(int p, int tag, bit cpu);
    @(posedge clk);
    cpl_note[p].received <= '{valid: 1'b1, cpu: cpu, requester_id: root_id(p), tag: 8'(tag)};
    @(posedge clk);
    cpl_note[p].received <= '0;
  endtask

  // Waits for the device to queue the held completions of a request, and gives its tag and
  // the tick at which it expires
  task automatic held_request(int p, int count, string what, output int tag,
                              output int unsigned expiry);
    int unsigned start;
    start = cycle;
    while (held_tag[p].size() < count && cycle - start < AnswerCycles) @(posedge clk);
    tag = (held_tag[p].size() != 0) ? held_tag[p][0] : 0;
    expiry = held_tick[p] + int'(cfg.cpl_timeout) + 1;
    if (held_tag[p].size() < count) begin
      fail($sformatf("%s: %0d of %0d completions queued", what, held_tag[p].size(), count));
    end
  endtask

  // Lets the oldest held completion go and waits for its first beat to be taken
  task automatic release_held(int p, string what, output int unsigned release_cycle);
    int unsigned start;
    int held_before;
    held_before = held_tag[p].size();
    held_release[p]++;
    start = cycle;
    while (held_tag[p].size() == held_before && cycle - start < AnswerCycles) @(posedge clk);
    release_cycle = cycle;
    if (held_tag[p].size() == held_before) begin
      fail($sformatf("%s: held completion not sent", what));
    end
  endtask

  // A completion counted a tick before the expiry reaches the unit well after the second
  // tick past it and completes its request: a memory read, a configuration read and a
  // configuration write
  task automatic phase_count_late_check();
    int p;
    int tag;
    int unsigned expiry;
    int unsigned release_cycle;
    int timeouts_before;
    int unexp_before;
    string what[3];
    p = 2;
    what = '{"memory read", "configuration read", "configuration write"};
    for (int k = 0; k < 3; k++) begin
      timeouts_before = count_errors(ErrCplTimeout);
      unexp_before = count_errors(ErrUnexpCpl);
      held_next[p] = 1;
      unique case (k)
        0: cpu_read(80, p, mem_window(p) + 48'(PatternOffset) + 48'hB040, 1, 5, KindMem,
                    AxiRespOkay, '0);
        1: cpu_read(81, p, ecam_addr(sec_bus(p), 0, 0, 12), 0, 2, KindCfg, AxiRespOkay,
                    cfg_pattern(sec_bus(p), 0, 0, 12));
        default: cpu_cfg_write(82, ecam_addr(sec_bus(p), 0, 0, 13), 32'hCAFE_0013, 4'hF,
                               AxiRespOkay);
      endcase
      held_request(p, 1, what[k], tag, expiry);
      wait_tick(expiry - 1, 0);
      send_note(p, tag, 1'b1);
      wait_tick(expiry + 3, TickPeriod / 2);
      if (reads_out == 0 && writes_out == 0) begin
        fail($sformatf("%s with a counted completion answered before the completion came",
                       what[k]));
      end
      if (count_errors(ErrCplTimeout) != timeouts_before) begin
        fail($sformatf("%s with a counted completion timed out", what[k]));
      end
      release_held(p, what[k], release_cycle);
      wait_idle(AnswerCycles, $sformatf("%s whose counted completion came late", what[k]));
      wait_cycles(20);
      $display("%s: completion counted at tick %0d, taken at tick %0d, expiry %0d", what[k],
               expiry - 1, ticks, expiry);
      if (count_errors(ErrCplTimeout) != timeouts_before ||
          count_errors(ErrUnexpCpl) != unexp_before) begin
        fail($sformatf("%s whose counted completion came late: %0d timeouts, %0d unexpected",
                       what[k], count_errors(ErrCplTimeout) - timeouts_before,
                       count_errors(ErrUnexpCpl) - unexp_before));
      end
    end
  endtask

  // Notes without a completion for the request: another requester, another generation of
  // the tag and another slot. The read times out at its fence as before.
  task automatic phase_count_other();
    int p;
    int timeouts_before;
    int unsigned expiry;
    int unsigned release_cycle;
    int unsigned answer_tick;
    int tag;
    p = 2;
    timeouts_before = count_errors(ErrCplTimeout);
    fence_read(84, p, 48'h140, expiry);
    tag = int'(last_silent_hdr[1][15:8]);
    wait_tick(expiry - 1, 0);
    send_note(p, tag, 1'b0);
    send_note(p, tag ^ NumTags, 1'b1);
    send_note(p, tag ^ 1, 1'b1);
    release_cycle = cycle;
    check_fence_answer(p, timeouts_before, release_cycle, "notes for other requests",
                       answer_tick);
    if (answer_tick != expiry) begin
      fail($sformatf("notes for other requests: answered at tick %0d, expiry %0d", answer_tick,
                     expiry));
    end
  endtask

  // A 128-byte piece answered by two completions, of which only the first was counted by
  // the expiry, times out once the first has been checked. With late_note the second is
  // reported received after the fence, and must not hold the timeout. The second then comes
  // after the answer and is unexpected.
  task automatic phase_count_partial(bit late_note);
    int p;
    int tag;
    int unsigned expiry;
    int unsigned release_cycle;
    int unsigned answer_tick;
    int timeouts_before;
    int unexp_before;
    string what;
    p = 2;
    what = late_note ? "piece with a note after the fence" : "piece with one counted completion";
    timeouts_before = count_errors(ErrCplTimeout);
    unexp_before = count_errors(ErrUnexpCpl);
    held_next[p] = 2;
    cpu_read(late_note ? 85 : 86, p, mem_window(p) + 48'(PatternOffset) + 48'hB100 +
             (late_note ? 48'h1000 : 48'h0), 3, 5, KindOnes, AxiRespSlvErr, '0);
    held_request(p, 2, what, tag, expiry);
    wait_tick(expiry - 1, 0);
    send_note(p, tag, 1'b1);
    wait_tick(expiry + 2, TickPeriod / 2);
    if (late_note) begin
      send_note(p, tag, 1'b1);
    end
    wait_tick(expiry + 3, 0);
    check_waiting(timeouts_before, $sformatf("%s, first completion not yet checked", what));

    release_held(p, what, release_cycle);
    while (reads_out != 0 && cycle - release_cycle < AnswerCycles) @(posedge clk);
    answer_tick = ticks;
    wait_cycles(20);
    $display("%s: answered %0d cycles after its first completion was sent", what,
             last_r_cycle - release_cycle);
    if (reads_out != 0) begin
      fail($sformatf("%s: not answered %0d cycles after its first completion", what,
                     AnswerCycles));
    end
    if (count_errors(ErrCplTimeout) != timeouts_before + 1) begin
      fail($sformatf("%s: %0d timeouts reported, expected 1", what,
                     count_errors(ErrCplTimeout) - timeouts_before));
    end

    release_held(p, what, release_cycle);
    wait_cycles(50);
    if (count_errors(ErrUnexpCpl) != unexp_before + 1) begin
      fail($sformatf("%s: %0d unexpected completions after the answer, expected 1", what,
                     count_errors(ErrUnexpCpl) - unexp_before));
    end
  endtask

  // A port that leaves normal answers a read held by a counted completion at once and logs
  // no timeout. The completion then reaches the flushed port and is dropped.
  task automatic phase_count_contained();
    int p;
    int tag;
    int unsigned expiry;
    int unsigned release_cycle;
    int timeouts_before;
    int unexp_before;
    p = 2;
    timeouts_before = count_errors(ErrCplTimeout);
    unexp_before = count_errors(ErrUnexpCpl);
    held_next[p] = 1;
    cpu_read(87, p, mem_window(p) + 48'(PatternOffset) + 48'hB200, 0, 5, KindOnes,
             AxiRespSlvErr, '0);
    held_request(p, 1, "counted completion at the containment", tag, expiry);
    send_note(p, tag, 1'b1);
    wait_tick(expiry + 3, 0);
    check_waiting(timeouts_before, "counted completion before the containment");

    contain_waiting(p, tag, timeouts_before, "a counted completion");

    release_held(p, "counted completion at the containment", release_cycle);
    wait_cycles(20);
    ctl[p].state <= PortNormal;
    wait_cycles(20);
    if (count_errors(ErrUnexpCpl) != unexp_before) begin
      fail("completion dropped by the flushed port reported as unexpected");
    end
    cpu_read(88, p, mem_window(p) + 48'(PatternOffset) + 48'hB300, 1, 5, KindMem, AxiRespOkay,
             '0);
    wait_idle(5000, "read after the containment with a counted completion");
  endtask

  // A completion for no outstanding tag is dropped and reported with its header
  task automatic phase_unexpected();
    int count_before;
    cpl_item_t item;
    int p;
    p = 1;
    count_before = count_errors(ErrUnexpCpl);
    item.ready_cycle = cycle;
    item.race = 0;
    item.ndw = 1;
    item.dw[0] = 32'hDEAD_BEEF;
    item.final_cpl = 1;
    item.tag = 255;
    item.hdr = cpl_hdr(1, CplSc, root_id(p), 4, root_id(p), 255, 7'h10, 1);
    queue_cpl(p, item);
    wait_cycles(100);
    if (count_errors(ErrUnexpCpl) != count_before + 1) begin
      fail("unexpected completion not reported");
    end else if (err_log[$].hdr != item.hdr || int'(err_log[$].port) != p ||
                 !err_log[$].has_hdr) begin
      fail("unexpected completion reported with the wrong header or port");
    end
    cpu_read(52, p, mem_window(p) + 48'(PatternOffset), 1, 5, KindMem, AxiRespOkay, '0);
    wait_idle(5000, "read after an unexpected completion");
  endtask

  // A timeout report waits while completion errors are reported, and then goes out with
  // the read's header. Unexpected completions arrive back to back across the expiry.
  localparam int unsigned ErrorBurst = 150;

  task automatic phase_report_wait();
    int p;
    int timeouts_before;
    int unexp_before;
    int unsigned expiry;
    err_report_t report;
    cpl_item_t item;
    p = 1;
    timeouts_before = count_errors(ErrCplTimeout);
    unexp_before = count_errors(ErrUnexpCpl);
    fence_read(89, p, 48'h300, expiry);
    wait_tick(expiry - 1, TickPeriod - 30);
    for (int k = 0; k < ErrorBurst; k++) begin
      item.ready_cycle = cycle;
      item.race = 0;
      item.ndw = 1;
      item.dw[0] = 32'hDEAD_0000 + k;
      item.final_cpl = 1;
      item.tag = 255;
      item.hdr = cpl_hdr(1, CplSc, root_id(p), 4, root_id(p), 255, 7'h10, 1);
      queue_cpl(p, item);
    end
    while (reads_out != 0 && ticks < expiry + 4) @(posedge clk);
    wait_cycles(ErrorBurst + 50);
    if (reads_out != 0) begin
      fail("read not answered behind a burst of completion errors");
    end
    if (count_errors(ErrCplTimeout) != timeouts_before + 1 ||
        count_errors(ErrUnexpCpl) != unexp_before + int'(ErrorBurst)) begin
      fail($sformatf("burst across a timeout: %0d timeouts and %0d unexpected completions logged",
                     count_errors(ErrCplTimeout) - timeouts_before,
                     count_errors(ErrUnexpCpl) - unexp_before));
    end
    report = last_error(ErrCplTimeout);
    if (hdr_fmt_type(report.hdr) != TlpMemRd32 || !report.has_hdr ||
        report.hdr[2] != 32'(mem_window(p) + 48'(SilentOffset) + 48'h300)) begin
      fail($sformatf("timeout behind the burst logged with header %h", report.hdr));
    end
  endtask

  // Tags exhausted, then the link goes down: every read is answered once and in time
  task automatic phase_down_exhausted();
    int unsigned seen_before;
    int unsigned start;
    int unsigned down_cycle;
    int unexp_before;
    int late;
    int p;
    p = 5;
    cfg.cpl_timeout <= TimeoutWidth'(LongTimeout);
    wait_cycles(2);
    silent_port[p] = 1;
    silent_reqs[p].delete();
    seen_before = memrd_seen[p];
    for (int i = 0; i < NumTags / 8 + 1; i++) begin
      cpu_read(60 + (i % 2), p, mem_window(p) + 48'(PatternOffset) + 48'(1024 * i), 31, 5,
               KindOnes, AxiRespSlvErr, '0);
    end
    for (int i = 0; i < 6; i++) begin
      cpu_read(62 + (i % 2), p, mem_window(p) + 48'(PatternOffset) + 48'h8000 + 48'(128 * i),
               (urand(2) != 0) ? 0 : 3, 5, KindOnes, AxiRespSlvErr, '0);
    end
    start = cycle;
    while (memrd_seen[p] - seen_before < NumTags && cycle - start < 20000) begin
      @(posedge clk);
    end
    wait_cycles(50);
    if (memrd_seen[p] - seen_before != NumTags) begin
      fail("tags not exhausted before the link went down");
    end

    ctl[p].state <= PortDown;
    ctl[p].flush <= 1'b1;
    @(posedge clk);
    ctl[p].flush <= 1'b0;
    down_cycle = cycle;
    for (int t = 0; t < 256; t++) begin
      if (tag_state[p][t] != 0) begin
        tag_state[p][t] = 2;
        tag_free_tick[p][t] = ticks + LongTimeout;
      end
    end
    if (!busy[p]) begin
      fail("port not busy with its tags exhausted");
    end
    while (busy[p] && cycle - down_cycle < 4 * AnswerCycles) begin
      @(posedge clk);
    end
    $display("link down: port idle after %0d cycles", cycle - down_cycle);
    if (busy[p]) begin
      fail("port still busy 1440 cycles after link down");
    end
    while (reads_out != 0 && cycle - down_cycle < 4 * AnswerCycles) begin
      @(posedge clk);
    end
    $display("link down: last read answered after %0d cycles", last_r_cycle - down_cycle);
    if (reads_out != 0 || last_r_cycle - down_cycle > AnswerCycles) begin
      fail($sformatf("reads of a port that went down answered after %0d cycles, %0d left",
                     last_r_cycle - down_cycle, reads_out));
    end

    // Late completions for the flushed tags are unexpected
    wait_cycles(20);
    ctl[p].state <= PortNormal;
    silent_port[p] = 0;
    wait_cycles(5);
    unexp_before = count_errors(ErrUnexpCpl);
    late = silent_reqs[p].size();
    for (int i = 0; i < late; i++) begin
      cpl_item_t item;
      item.ready_cycle = cycle;
      item.race = 0;
      item.ndw = 1;
      item.dw[0] = 32'h0;
      item.final_cpl = 1;
      item.tag = silent_reqs[p][i].tag;
      item.hdr = cpl_hdr(1, CplSc, root_id(p), 4, root_id(p), item.tag,
                         silent_reqs[p][i].addr[6:0], 1);
      queue_cpl(p, item);
    end
    wait_cycles(late * 4 + 200);
    if (count_errors(ErrUnexpCpl) != unexp_before + late) begin
      fail($sformatf("%0d late completions reported unexpected, expected %0d",
                     count_errors(ErrUnexpCpl) - unexp_before, late));
    end

    // The port works again, without reusing a quarantined tag value
    for (int i = 0; i < NumTags + 8; i++) begin
      cpu_read(60 + (i % 4), p, mem_window(p) + 48'(PatternOffset) + 48'(128 * i), 0, 5,
               KindMem, AxiRespOkay, '0);
    end
    wait_idle(50000, "reads after the link came back");
    cfg.cpl_timeout <= TimeoutWidth'(ShortTimeout);
    wait_cycles(2);
  endtask

  // Reserved completion statuses are handled as UR, and so is CRS to a memory read. Each is
  // logged as ErrCplUr with the completion's header. CRS to a configuration read stays
  // unlogged.
  task automatic phase_cpl_status();
    cpl_status_e statuses[5];
    int p;
    p = 4;
    statuses = '{cpl_status_e'(3'd3), cpl_status_e'(3'd5), cpl_status_e'(3'd6),
                 cpl_status_e'(3'd7), CplCrs};
    foreach (statuses[i]) begin
      cpl_status_e st;
      int logged_before;
      int want;
      st = statuses[i];
      logged_before = err_log.size();
      mem_status = st;
      cpu_read(12, p, mem_window(p) + 48'(PatternOffset) + 48'(256 * i), 1, 5, KindOnes,
               AxiRespSlvErr, '0);
      wait_idle(5000, $sformatf("MMIO read with completion status %0d", st));
      mem_status = CplSc;
      cfg_status = st;
      cpu_read(12, p, ecam_addr(sec_bus(p), 0, 0, 2), 0, 2, KindOnes, AxiRespOkay, '0);
      if (st != CplCrs) begin
        cpu_cfg_write(12, ecam_addr(sec_bus(p), 0, 0, 2), 32'h0, 4'hF, AxiRespOkay);
      end
      wait_idle(5000, $sformatf("configuration requests with completion status %0d", st));
      cfg_status = CplSc;
      wait_cycles(5);
      want = (st == CplCrs) ? 1 : 3;
      if (err_log.size() - logged_before != want) begin
        fail($sformatf("completion status %0d: %0d errors logged, expected %0d", st,
                       err_log.size() - logged_before, want));
      end
      for (int j = logged_before; j < err_log.size(); j++) begin
        tlp_cpl_dw1_t dw1;
        dw1 = tlp_cpl_dw1_t'(err_log[j].hdr[1]);
        if (err_log[j].err != ErrCplUr || !err_log[j].has_hdr || int'(err_log[j].port) != p ||
            hdr_fmt_type(err_log[j].hdr) != TlpCpl || dw1.status != st) begin
          fail($sformatf("completion status %0d logged as %s with status %0d", st,
                         err_log[j].err.name(), dw1.status));
        end
      end
    end
  endtask

  // Room of the posted write buffer. With the port's posted TLPs held at the egress queue
  // and let through one at a time, W must settle after exactly the beats that the rule
  // allows: 16 beats, given back in W order once every TLP with data in them has left, and
  // 4 TLPs cut from them.
  localparam int BufferBeats = 16;
  localparam int BufferTlps = 4;

  function automatic int room_expect(int left);
    int given;
    given = (left < cut_all.size()) ? cut_all[left].first_beat : cut_beats;
    for (int k = 0; k < cut_beats; k++) begin
      int places;
      places = -left;
      foreach (cut_all[j]) begin
        if (cut_all[j].cut_beat < k) begin
          places++;
        end
      end
      foreach (cut_ends[j]) begin
        if (cut_ends[j].beat < k && cut_ends[j].tlps_before > left) begin
          places++;
        end
      end
      if (k - ((given < k) ? given : k) >= BufferBeats || places >= BufferTlps) begin
        return k;
      end
    end
    return cut_beats;
  endfunction

  task automatic w_settle();
    int unsigned start;
    wait_cycles(100);
    start = cycle;
    while (cycle - last_w_cycle < 64 && cycle - start < 5000) begin
      @(posedge clk);
    end
  endtask

  task automatic phase_write_room();
    int p;
    int unsigned checks;
    int unsigned ends;
    mps_e mps_before;
    p = 1;
    checks = 0;
    ends = 0;
    mps_before = cfg.port[p].mps;
    for (int round = 0; round < 12; round++) begin
      int unsigned taken_before;
      int strobes;
      strobes = (round / 3) % 3;
      cfg.port[p].mps <= mps_e'(round % 3);
      wait_cycles(2);
      @(negedge clk);
      posted_stuck[p] = 1;
      posted_allow[p] = 0;
      cut_start(p);
      taken_before = w_taken;
      for (int i = 0; i < 6; i++) begin
        int len;
        int offset;
        len = urand(40);
        unique case (urand(4))
          0: offset = 0;
          1: offset = 2;
          2: offset = 480;
          default: offset = urand(4096 - 32 * (len + 1) + 1);
        endcase
        if (strobes == 2 && i == 3) begin
          len = urand(3);
        end
        cpu_write(80 + i % 4, p, window(p, 0) + 48'h38_0000 + 48'(round * 8 + i) * 48'h1000 +
                  48'(offset), len, 5, AxiRespOkay, (strobes == 2 && i == 3) ? 3 : strobes, 1);
      end
      ends += cut_ends.size();
      for (int left = 0; left <= cut_all.size(); left++) begin
        int want;
        if (left > 0) begin
          int unsigned start;
          @(negedge clk);
          posted_allow[p] = 1;
          start = cycle;
          while (posted_allow[p] != 0 && cycle - start < 2000) begin
            @(posedge clk);
          end
          if (posted_allow[p] != 0) begin
            fail($sformatf("posted write buffer, round %0d: TLP %0d of %0d never offered", round,
                           left, cut_all.size()));
            break;
          end
        end
        w_settle();
        want = room_expect(left);
        checks++;
        if (int'(w_taken - taken_before) != want) begin
          fail($sformatf("posted write buffer, round %0d, payload %0d bytes: W took %0d of %0d beats with %0d of %0d TLPs gone, the rule allows %0d",
                         round, 128 << (round % 3), w_taken - taken_before, cut_beats, left,
                         cut_all.size(), want));
        end
      end
      @(negedge clk);
      posted_stuck[p] = 0;
      wait_idle(20000, $sformatf("posted write buffer, round %0d", round));
      if (cut_expect.size() != 0) begin
        fail($sformatf("posted write buffer, round %0d: %0d TLPs not seen", round,
                       cut_expect.size()));
      end
    end
    cut_port = -1;
    cfg.port[p].mps <= mps_before;
    wait_cycles(2);
    check_written();
    $display("posted write buffer: %0d settled states checked, %0d writes without strobes",
             checks, ends);
  endtask

  // Every TLP cut of posted writes to one port: the three payload sizes, start offsets 0, 2
  // and 480 in a 512-byte block and one at random, bursts of 1 to 64 beats, each once with
  // full strobes and once with holes or edge enables. Every MemWr is checked against the cut
  // model and every write must be answered.
  task automatic phase_write_cuts();
    int p;
    mps_e mps_before;
    p = 5;
    mps_before = cfg.port[p].mps;
    for (int m = 0; m < 3; m++) begin
      int n;
      cfg.port[p].mps <= mps_e'(m);
      wait_cycles(2);
      cut_start(p);
      n = 0;
      for (int len = 0; len < 64; len++) begin
        for (int o = 0; o < 8; o++) begin
          int offset;
          unique case (o % 4)
            0: offset = 0;
            1: offset = 2;
            2: offset = 480;
            default: offset = urand(4096 - 32 * (len + 1) + 1);
          endcase
          cpu_write(70 + n % 8, p, window(p, (n % 2) == 1) + 48'h30_0000 + 48'(n % 64) * 48'h1000 +
                    48'(offset), len, 5, AxiRespOkay, (o < 4) ? 0 : 1 + urand(2), 1);
          n++;
        end
      end
      wait_idle(400000, $sformatf("writes cut at %0d bytes", 128 << m));
      if (writes_out != 0) begin
        $fatal(1, "tb_outb: posted writes hang");
      end
      if (cut_expect.size() != 0) begin
        fail($sformatf("writes cut at %0d bytes: %0d TLPs not seen", 128 << m, cut_expect.size()));
      end
      $display("writes cut at %0d bytes: %0d writes, %0d TLPs as the cut model expects", 128 << m,
               n, cut_seen);
    end
    cut_port = -1;
    cfg.port[p].mps <= mps_before;
    wait_cycles(2);
    check_written();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = 64'h2545_F491_4F6C_DD1D ^ 64'(seed);
    errors = 0;
    rst_n = 1'b0;
    cfg = '0;
    ctl = '0;
    cfgbus_rsp = '0;
    push_stall_pct = 30;
    r_stall_pct = 20;
    b_stall_pct = 20;
    cpl_delay_max = 60;
    cfg_status = CplSc;
    mem_status = CplSc;
    cfg_cpl_zero = 0;
    cut_port = -1;
    w_taken = 0;
    last_w_cycle = 0;
    hold_cpl = 0;
    w_hold = 0;
    order_check = 0;
    order_checked = 0;
    tick_period = TickPeriod;
    reads_out = 0;
    writes_out = 0;
    tlp_count = 0;
    cfgbus_writes = 0;
    last_r_cycle = 0;
    last_silent_push_cycle = 0;
    for (int p = 0; p < NumPorts; p++) begin
      wr_next[p] = '0;
      silent_port[p] = 0;
      memwr_count[p] = 0;
      memrd_seen[p] = 0;
      port_tlps[p] = 0;
      np_stuck[p] = 0;
      posted_stuck[p] = 0;
      posted_allow[p] = 0;
      np_hold[p] = 0;
      np_withdrawn[p] = 0;
      np_move_cycle[p] = 0;
      held_next[p] = 0;
      held_release[p] = 0;
      for (int t = 0; t < 256; t++) begin
        tag_state[p][t] = 0;
        tag_free_tick[p][t] = 0;
      end
    end
    configure();
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    phase_ecam_local();
    phase_ecam_tlp();
    phase_decerr();
    phase_imm_full();
    phase_mmio_random(300);
    phase_behind_posted();
    phase_posted_passes_reads();
    phase_all_tags();
    phase_shuffled_ids();
    phase_write_table();
    phase_shared_read_ids();
    phase_no_blocking();
    phase_np_stuck();
    phase_timeout(ShortTimeout, TickPeriod);
    phase_timeout(LongTimeout, TickPeriod);
    phase_timeout(MaxTimeout, FastTickPeriod);
    phase_race();
    phase_send_wait();
    phase_fence_held();
    phase_fence_next_tick();
    phase_fence_never();
    phase_fence_cpl();
    phase_fence_contained();
    phase_count_late_check();
    phase_count_other();
    phase_count_partial(1'b0);
    phase_count_partial(1'b1);
    phase_count_contained();
    phase_unexpected();
    phase_report_wait();
    phase_down_exhausted();
    phase_cpl_status();
    phase_write_room();
    phase_write_cuts();

    repeat (50) @(posedge clk);
    if (reads_out != 0 || writes_out != 0) begin
      fail("responses missing at the end");
    end
    if (errors != 0) begin
      $fatal(1, "tb_outb: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
