// CPU PATH HELPERS
localparam bit [47:0] EcamBase = 48'h00C0_0000_0000;
localparam bit [15:0] RegEcamBaseLo = 16'h040;
localparam bit [15:0] RegEcamBaseHi = 16'h044;
localparam bit [15:0] RegCplTimeout = 16'h050;
localparam longint unsigned TickCycles = 90;      // 250 ns at 360 MHz
localparam longint unsigned MicroCycles = 360;    // 1 us

// Device models behind the ports
bit              dev_silent[MaxPorts];            // MemRd and CfgRd are never answered
bit              dev_cfg_silent[MaxPorts];
int unsigned     dev_delay[MaxPorts];             // cycles before a completion is queued
bit [7:0]        dev_mem[MaxPorts][bit [63:0]];
int unsigned     dev_served[MaxPorts];            // link_tx_rec entries already seen
cal_tlp          dev_req[MaxPorts][$];            // requests of the root port itself

function automatic bit [15:0] own_id(int unsigned p);
  return cfg.port_id(p);
endfunction

function automatic bit [7:0] dev_byte(int unsigned p, bit [63:0] addr);
  if (dev_mem[p].exists(addr)) return dev_mem[p][addr];
  return 8'(addr[7:0] * 8'd13 + addr[15:8] + 8'(p * 37));
endfunction

function automatic bit [31:0] dev_cfg_dword(int unsigned p, bit [15:0] target, bit [11:0] reg_addr);
  return {8'(p), target[15:8], 4'hC, reg_addr[11:2], 2'b01} ^ 32'h5A00_0000;
endfunction

function automatic bit [47:0] ecam_addr(bit [7:0] bus, bit [4:0] dev, bit [2:0] fn, bit [11:0] reg_addr);
  return EcamBase + {20'h0, bus, dev, fn, reg_addr};
endfunction

task automatic cpu_setup();
  reset_block();
  configure(1);
  u_apb.apb_write(RegEcamBaseLo, EcamBase[31:0]);
  u_apb.apb_write(RegEcamBaseHi, 32'(EcamBase[47:32]));
  cal_scoreboard_pkg::cpu_path_test = 1;
  u_cpu.rec_clear();
  for (int p = 0; p < MaxPorts; p++) begin
    dev_silent[p] = 0;
    dev_cfg_silent[p] = 0;
    dev_delay[p] = 20;
    dev_mem[p].delete();
    dev_served[p] = 0;
    dev_req[p].delete();
  end
  wait_links_ready();
endtask

// Completions for one memory read, split at every 64-byte boundary, from the device image
function automatic void dev_read_cpls(int unsigned p, cal_tlp r, ref cal_tlp cpls[$]);
  ref_cpl_piece_t pieces[$];
  bit [63:0] start = ref_addr(r.hdr) + 64'(ref_first_offset(ref_first_be(r.hdr)));
  ref_split_completion(start, ref_byte_count(r.hdr), 64, pieces);
  cpls.delete();
  foreach (pieces[i]) begin
    cal_tlp c = new();
    bit [63:0] first_dw = {pieces[i].start[63:2], 2'b00};
    c.hdr = ref_cpl_hdr(1, port_rid(p), CplSc, pieces[i].byte_count, ref_requester_id(r.hdr), ref_tag(r.hdr),
                        pieces[i].lower_addr, pieces[i].length);
    for (int d = 0; d < pieces[i].length; d++) begin
      bit [31:0] dw;
      for (int k = 0; k < 4; k++) dw[8 * k +: 8] = dev_byte(p, first_dw + 64'(4 * d + k));
      c.data.push_back(dw);
    end
    cpls.push_back(c);
  end
endfunction

function automatic void dev_apply_write(int unsigned p, cal_tlp t);
  bit [63:0] addr = ref_addr(t.hdr);
  int unsigned len = ref_length(t.hdr);
  for (int i = 0; i < len; i++) begin
    bit [3:0] be = (i == 0) ? ref_first_be(t.hdr) : ((i == len - 1) ? ref_last_be(t.hdr) : 4'hF);
    for (int k = 0; k < 4; k++) if (be[k]) dev_mem[p][addr + 64'(4 * i + k)] = t.data[i][8 * k +: 8];
  end
endfunction

// Completions waiting for their device delay, in the order they were made
int unsigned     dev_pending_port[$];
longint unsigned dev_pending_due[$];
cal_tlp          dev_pending_cpl[$];
longint unsigned dev_edges;                       // clock edges since dev_start

function automatic void dev_answer_later(int unsigned p, longint unsigned edge_count, cal_tlp cpls[$]);
  foreach (cpls[i]) begin
    dev_pending_port.push_back(p);
    dev_pending_due.push_back(edge_count + dev_delay[p]);
    dev_pending_cpl.push_back(cpls[i]);
  end
endfunction

// Device on port p: takes the root port's own requests as they leave
function automatic void dev_serve(int unsigned p, longint unsigned edge_count);
  while (dev_served[p] < link_tx_rec[p].size()) begin
    cal_tlp t = link_tx_rec[p][dev_served[p]];
    bit [7:0] ft = t.hdr[0][31:24];
    dev_served[p]++;
    if (ref_class(t.hdr) == ClassCpl || ref_requester_id(t.hdr) != own_id(p)) continue;
    t.cycle = cal_scoreboard_pkg::now;
    dev_req[p].push_back(t);
    if (ref_is_mem_write(t.hdr)) begin
      dev_apply_write(p, t);
    end else if (ref_is_mem_read(t.hdr) && !dev_silent[p]) begin
      cal_tlp cpls[$];
      dev_read_cpls(p, t, cpls);
      dev_answer_later(p, edge_count, cpls);
    end else if (ft inside {TlpCfgRd0, TlpCfgRd1} && !dev_cfg_silent[p]) begin
      cal_tlp cpls[$];
      cal_tlp c = new();
      // The completer has not seen a configuration write yet, so it answers as 0:0.0
      c.hdr = ref_cpl_hdr(1, 16'h0000, CplSc, 4, ref_requester_id(t.hdr), ref_tag(t.hdr), 7'h0, 1);
      c.data.push_back(dev_cfg_dword(p, t.hdr[2][31:16], t.hdr[2][11:0]));
      cpls.push_back(c);
      dev_answer_later(p, edge_count, cpls);
    end
  end
endfunction

// Every device model runs in this one process, with no task forked per port or
// per request. Verilator keeps an inlined task's arguments in one variable per
// call site, so forked copies would share them and all serve the last port.
task automatic dev_start();
  dev_edges = 0;
  dev_pending_port.delete();
  dev_pending_due.delete();
  dev_pending_cpl.delete();
  fork
    forever begin
      @(posedge clk);
      dev_edges++;
      for (int p = 0; p < NumPorts; p++) dev_serve(p, dev_edges);

      // Completions whose delay has run out
      for (int i = 0; i < dev_pending_cpl.size(); ) begin
        if (dev_pending_due[i] <= dev_edges) begin
          send(dev_pending_port[i], dev_pending_cpl[i]);
          dev_pending_port.delete(i);
          dev_pending_due.delete(i);
          dev_pending_cpl.delete(i);
        end else begin
          i++;
        end
      end
    end
  join_none
endtask

// Index of the first recorded R or B of an ID, -1 when none
function automatic int cpu_r_count(bit [7:0] id);
  int n = 0;
  foreach (u_cpu.rec_r_id[i]) if (u_cpu.rec_r_id[i] == id && u_cpu.rec_r[i].last) n++;
  return n;
endfunction

function automatic int cpu_b_index(bit [7:0] id);
  foreach (u_cpu.rec_b_id[i]) if (u_cpu.rec_b_id[i] == id) return i;
  return -1;
endfunction

// Waits until every ID has its last R beat; false on time-out
task automatic wait_cpu_r(bit [7:0] ids[$], int unsigned timeout, output bit done);
  int unsigned waited = 0;
  done = 0;
  while (!done && waited < timeout) begin
    done = 1;
    foreach (ids[i]) if (cpu_r_count(ids[i]) == 0) done = 0;
    if (!done) begin
      @(posedge clk);
      waited++;
    end
  end
endtask

task automatic wait_cpu_b(bit [7:0] ids[$], int unsigned timeout, output bit done);
  int unsigned waited = 0;
  done = 0;
  while (!done && waited < timeout) begin
    done = 1;
    foreach (ids[i]) if (cpu_b_index(ids[i]) < 0) done = 0;
    if (!done) begin
      @(posedge clk);
      waited++;
    end
  end
endtask

// R beats of one ID in order
function automatic void cpu_r_beats(bit [7:0] id, ref axi_r_t beats[$], ref longint unsigned cycles[$]);
  beats.delete();
  cycles.delete();
  foreach (u_cpu.rec_r_id[i]) begin
    if (u_cpu.rec_r_id[i] == id) begin
      beats.push_back(u_cpu.rec_r[i]);
      cycles.push_back(u_cpu.rec_r_cycle[i]);
    end
  end
endfunction

// One read answered with SLVERR and all ones on every beat, exactly once
function automatic void check_r_error(bit [7:0] id, int unsigned beats, string what);
  axi_r_t r[$];
  longint unsigned c[$];
  cpu_r_beats(id, r, c);
  if (r.size() != beats) begin
    cal_scoreboard_pkg::fail($sformatf("%s: ID %0d has %0d R beats, expected %0d", what, id, r.size(), beats));
    return;
  end
  foreach (r[i]) begin
    if (r[i].resp != AxiRespSlvErr || r[i].data != '1 || r[i].last != (i == beats - 1)) begin
      cal_scoreboard_pkg::fail($sformatf("%s: ID %0d beat %0d resp %0d last %0d data %h, expected SLVERR, all ones",
                                         what, id, i, r[i].resp, r[i].last, r[i].data));
    end
  end
endfunction

// TEST
// Posted MMIO writes and split MMIO reads through each port's memory window
task automatic test_cpu_mmio();
  bit [7:0] wr_ids[$];
  bit [7:0] rd_ids[$];
  bit [47:0] rd_addr[$];
  int unsigned rd_beats[$];
  cal_tlp exp_wr[MaxPorts][$];
  bit done;
  bit to;
  longint unsigned acc;

  cpu_setup();
  dev_start();

  // WRITES
  for (int p = 0; p < NumPorts; p++) begin
    for (int k = 0; k < 3; k++) begin
      bit [47:0] addr = 48'(peer_base(p)) + 48'(32'h1000 * k + 32'h40 * p);
      bit [255:0] data[$];
      bit [31:0] strb[$];
      int unsigned first;
      int unsigned last;
      cal_tlp t = new();
      bit [7:0] id = 8'(3 * p + k);
      data.push_back({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      case (k)
        0: strb.push_back(32'hFFFF_FFFF);
        1: strb.push_back(32'h0FFF_FFF0);
        default: strb.push_back(32'h0000_0006);
      endcase
      u_cpu.cpu_aw(id, addr, data, strb, 3'd5, to);
      if (to) cal_scoreboard_pkg::fail($sformatf("MMIO write ID %0d: AW or W not accepted", id));
      wr_ids.push_back(id);
      // Expected MemWr from the strobes
      first = 0;
      while (!strb[0][first]) first++;
      last = 31;
      while (!strb[0][last]) last--;
      t = make_write(p, 64'(addr) + 64'(first), last - first + 1);
      t.hdr[1][31:16] = own_id(p);
      t.data.delete();
      for (int d = first / 4; d <= last / 4; d++) t.data.push_back(data[0][32 * d +: 32]);
      exp_wr[p].push_back(t);
    end
  end
  wait_cpu_b(wr_ids, 4000, done);
  if (!done) cal_scoreboard_pkg::fail("MMIO writes: B responses missing");
  foreach (wr_ids[i]) begin
    int b = cpu_b_index(wr_ids[i]);
    if (b >= 0 && u_cpu.rec_b_resp[b] != AxiRespOkay) begin
      cal_scoreboard_pkg::fail($sformatf("MMIO write ID %0d: BRESP %0d", wr_ids[i], u_cpu.rec_b_resp[b]));
    end
  end

  // READS
  // One, two and four beats; the four-beat read starts mid-line and crosses a 128-byte boundary
  for (int p = 0; p < NumPorts; p++) begin
    for (int k = 0; k < 3; k++) begin
      bit [7:0] id = 8'(100 + 3 * p + k);
      int unsigned beats = (k == 0) ? 1 : 2 * k;
      bit [47:0] addr = 48'(peer_base(p)) + 48'(32'h1000 * k + 32'h40 * p) + ((k == 2) ? 48'h60 : 48'h0);
      u_cpu.cpu_ar(id, addr, beats, 3'd5, acc, to);
      if (to) cal_scoreboard_pkg::fail($sformatf("MMIO read ID %0d: AR not accepted", id));
      rd_ids.push_back(id);
      rd_addr.push_back(addr);
      rd_beats.push_back(beats);
    end
  end
  wait_cpu_r(rd_ids, 6000, done);
  if (!done) cal_scoreboard_pkg::fail("MMIO reads: R beats missing");
  wait_cycles(100);

  // Posted writes at each port, in order, with the root port's own requester ID
  for (int p = 0; p < NumPorts; p++) begin
    cal_tlp seen[$];
    foreach (dev_req[p][i]) if (ref_is_mem_write(dev_req[p][i].hdr)) seen.push_back(dev_req[p][i]);
    if (seen.size() != exp_wr[p].size()) begin
      cal_scoreboard_pkg::fail($sformatf("port %0d: %0d MMIO writes left, expected %0d", p, seen.size(),
                                         exp_wr[p].size()));
    end
    for (int i = 0; i < seen.size() && i < exp_wr[p].size(); i++) begin
      tlp_hdr_t got = seen[i].hdr;
      tlp_hdr_t want = exp_wr[p][i].hdr;
      // The tag of a posted request carries no meaning
      got[1][15:8] = '0;
      want[1][15:8] = '0;
      if (got != want || seen[i].data != exp_wr[p][i].data) begin
        cal_scoreboard_pkg::fail($sformatf("port %0d: MMIO write %0d hdr %h data %p, expected hdr %h data %p", p, i,
                                           seen[i].hdr, seen[i].data, exp_wr[p][i].hdr, exp_wr[p][i].data));
      end
    end
    // Every read request of the port is a memory read of the root port inside its window
    foreach (dev_req[p][i]) begin
      cal_tlp r = dev_req[p][i];
      if (ref_is_mem_write(r.hdr)) continue;
      if (!ref_is_mem_read(r.hdr) || !cfg.in_window(p, ref_addr(r.hdr)) || ref_tc(r.hdr) != 0) begin
        cal_scoreboard_pkg::fail($sformatf("port %0d: unexpected request hdr %h", p, r.hdr));
      end
    end
  end

  // R data from the device image, which holds the writes above
  foreach (rd_ids[i]) begin
    axi_r_t r[$];
    longint unsigned c[$];
    int unsigned p = (rd_addr[i] - 48'(PeerWindowBase)) / 48'(PeerWindowSize);
    cpu_r_beats(rd_ids[i], r, c);
    if (r.size() != rd_beats[i]) begin
      cal_scoreboard_pkg::fail($sformatf("MMIO read ID %0d: %0d R beats, expected %0d", rd_ids[i], r.size(),
                                         rd_beats[i]));
      continue;
    end
    foreach (r[b]) begin
      bit [255:0] want;
      bit [47:0] line = {rd_addr[i][47:5], 5'b0} + 48'(32 * b);
      for (int k = 0; k < 32; k++) want[8 * k +: 8] = dev_byte(p, 64'(line) + 64'(k));
      if (r[b].resp != AxiRespOkay || r[b].data != want || r[b].last != (b == rd_beats[i] - 1)) begin
        cal_scoreboard_pkg::fail($sformatf("MMIO read ID %0d beat %0d: resp %0d last %0d data %h, expected %h",
                                           rd_ids[i], b, r[b].resp, r[b].last, r[b].data, want));
      end
    end
  end
  begin
    int unsigned requests = 0;
    for (int p = 0; p < NumPorts; p++) requests += dev_req[p].size();
    $display("cpu_mmio: %0d writes, %0d reads, %0d requests at the ports, %0d R beats", wr_ids.size(),
             rd_ids.size(), requests, u_cpu.rec_r.size());
  end
  wait_idle(20000);
  check_credits_returned();
  check_error_log();
endtask
