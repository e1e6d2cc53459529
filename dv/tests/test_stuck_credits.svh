// One port's partner stops granting a credit class while every other port carries mixed
// traffic, some of it to that port
localparam int unsigned StuckStallLimit = 2000;
localparam longint unsigned StuckStallSlack = 16;    // forwarding and link disable, as in test_egress_stall_np
localparam int unsigned StuckOwnTlps = 12;           // the stuck port's device, at the start of a round
localparam int unsigned StuckMmioWrites = 8;         // to the stuck port while it is normal, so fewer than 16 wait
localparam int unsigned StuckReads = 3;              // CPU reads to the stuck port while normal, below its read queue
localparam int unsigned StuckCfgWrites = 1;
localparam int unsigned StuckOpenRequests = 6;       // CPU reads and configuration writes open to a healthy port
localparam int unsigned StuckCpuOps = 200;
localparam int unsigned StuckAfterRelease = 1500;    // traffic cycles after the stuck port is normal again
localparam bit [47:0] StuckPeerArea = 48'h0010_0000;

int unsigned     stuck_port;
bit              stuck_releasing;       // nothing new is sent to the stuck port
bit              stuck_traffic_done;
bit              stuck_cpu_done;
longint unsigned stuck_round_start;
longint unsigned stuck_disable_at;      // first cycle with link disable high, zero before
longint unsigned stuck_release_at;      // cycle of the release write
longint unsigned stuck_normal_at;       // the test saw the port normal again
int unsigned     stuck_tag[MaxPorts];
int unsigned     stuck_index[MaxPorts];
int unsigned     stuck_read_index[MaxPorts];
int unsigned     stuck_cpu_index;
int unsigned     stuck_counts[4];       // host, peer between healthy ports, peer to the stuck port, MSI
int unsigned     stuck_posted_seq[MaxPorts];   // first write of the round to the stuck port, zero when none

// Host reads of the healthy ports, for the fan-in bound
cal_tlp          stuck_hr[$];
int unsigned     stuck_hr_port[$];
int unsigned     stuck_hr_chan[$];
bit [47:0]       stuck_hr_addr[$];

// AW handshake of each CPU write ID, last beat of each class at every port
longint unsigned stuck_aw_at[256];
longint unsigned stuck_class_eop[MaxPorts][3];
tlp_class_e      stuck_tx_class[MaxPorts];

always @(posedge clk) begin
  if (rst_n) begin
    if (cpu_awvalid && cpu_awready) stuck_aw_at[cpu_awid] = cal_scoreboard_pkg::now + 1;
    for (int p = 0; p < NumPorts; p++) begin
      if (link_tx[p].valid && link_tx_ready[p] && link_up_sig[p]) begin
        if (link_tx[p].sop) stuck_tx_class[p] = ref_class(link_tx[p].hdr);
        if (link_tx[p].eop) stuck_class_eop[p][stuck_tx_class[p]] = cal_scoreboard_pkg::now + 1;
      end
    end
  end
end

function automatic int unsigned stuck_healthy(int unsigned not_this);
  int unsigned q;
  do q = $urandom % NumPorts; while (q == stuck_port || q == not_this);
  return q;
endfunction

// HEALTHY PORTS
// Host writes and reads, peer writes and reads to the stuck port and between
// healthy ports, and MSIs, until the round ends
function automatic cal_tlp stuck_make(int unsigned p, bit to_stuck_ok);
  cal_tlp t;
  int unsigned roll = $urandom % 100;
  int unsigned q;
  bit [63:0] page;
  if (roll >= 40 && roll < 85) begin
    // Small build: the only other port is the stuck one
    bit to_stuck = (NumPorts == 2) || ($urandom % 2);
    if (to_stuck && !to_stuck_ok) roll = $urandom % 40;
    else q = to_stuck ? stuck_port : stuck_healthy(p);
  end
  if (roll < 40 || roll >= 85) stuck_counts[roll < 40 ? 0 : 3]++;
  else stuck_counts[q == stuck_port ? 2 : 1]++;
  if (roll < 20) begin
    page = host_page(p, stuck_index[p]++ % 128, $urandom % NumChannels);
    t = make_write(p, page + 64'(4 * ($urandom % 64)), 4 + 4 * ($urandom % 96), $urandom % 2);
  end else if (roll < 40) begin
    // One page a read, so that its AXI read is known by address
    int unsigned chan = $urandom % NumChannels;
    page = host_page(p, 128 + stuck_read_index[p]++ % 512, chan);
    t = make_read(p, page + 64'(64 * ($urandom % 32)), 4 + 4 * ($urandom % 120), 8'(stuck_tag[p]++ % 128));
    stuck_hr.push_back(t);
    stuck_hr_port.push_back(p);
    stuck_hr_chan.push_back(chan);
    stuck_hr_addr.push_back(ref_chan_addr(ref_addr(t.hdr)) & ~48'h1F);
  end else if (roll < 65) begin
    page = 64'(peer_base(q)) + 64'(StuckPeerArea) * (p + 1) + 64'(256 * (stuck_index[p]++ % 2048));
    t = make_write(p, page, 4 + 4 * ($urandom % 64), $urandom % 4 == 0);
  end else if (roll < 85) begin
    page = 64'(peer_base(q)) + 64'(StuckPeerArea) * (p + 1) + 64'(512 * (stuck_index[p]++ % 2048));
    t = make_read(p, page, 4 + 4 * ($urandom % 128), mix_peer_read_tag(p, port_rid(p), q));
  end else begin
    t = make_msi(p, $urandom % 64);
  end
  return t;
endfunction

// A later request of the port may wait behind a write to the stuck port
function automatic void stuck_note_posted(int unsigned p, cal_tlp t);
  bit [63:0] addr = ref_addr(t.hdr);
  if (ref_is_mem_write(t.hdr) && stuck_posted_seq[p] == 0 && stuck_disable_at == 0 && addr >= 64'(peer_base(stuck_port))
      && addr < 64'(peer_base(stuck_port)) + 64'(PeerWindowSize)) begin
    stuck_posted_seq[p] = t.seq;
  end
endfunction

task automatic stuck_generate();
  while (!stuck_traffic_done) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (p == stuck_port || link_send_q[p].size() >= 4 || ($urandom % 32) != 0) continue;
      begin
        cal_tlp t = stuck_make(p, !stuck_releasing);
        send(p, t);
        stuck_note_posted(p, t);
      end
    end
    @(posedge clk);
  end
endtask

// The stuck port's own device: host writes and reads, peer writes and 512-byte peer
// reads of the healthy ports, and an MSI
task automatic stuck_own_burst(int unsigned s);
  for (int i = 0; i < StuckOwnTlps; i++) begin
    int unsigned q = stuck_healthy(s);
    bit [63:0] peer = 64'(peer_base(q)) + 64'(StuckPeerArea) * (s + 1) + 64'(512 * (stuck_index[s]++ % 2048));
    case (i % 6)
      0: send(s, make_write(s, host_page(s, stuck_index[s]++ % 128, i % NumChannels), 128));
      1: send(s, make_read(s, host_page(s, 128 + stuck_read_index[s]++ % 512, i % NumChannels), 256,
                           8'(stuck_tag[s]++ % 128)));
      2: send(s, make_write(s, peer, 64));
      4: send(s, make_msi(s, i));
      default: send(s, make_read(s, peer, 512, mix_peer_read_tag(s, port_rid(s), q)));
    endcase
  end
endtask

// CPU
// Requests that hold a tag of port p and have no answer yet
function automatic int unsigned stuck_open_requests(int unsigned p);
  int unsigned n = 0;
  foreach (mix_ops[i]) begin
    if (mix_ops[i].port != p) continue;
    if (mix_ops[i].kind inside {CpuMmioRead, CpuCfgRead} && cpu_r_count(mix_ops[i].id) == 0) n++;
    if (mix_ops[i].kind == CpuCfgWrite && cpu_b_index(mix_ops[i].id) < 0) n++;
  end
  return n;
endfunction

// MMIO reads and writes and configuration requests to every port, one at a time.
// Requests to the stuck port stay below the limits at which the CPU channels are
// held for its sake while it is normal.
task automatic stuck_cpu_traffic();
  int unsigned writes = 0;
  int unsigned reads = 0;
  int unsigned cfg_writes = 0;
  for (int i = 0; i < StuckCpuOps && !stuck_traffic_done; i++) begin
    mix_cpu_op_t op;
    bit to;
    longint unsigned acc;
    int unsigned roll = $urandom % 100;
    bit normal = stuck_disable_at == 0;
    op.id = 8'(i);
    op.beats = 1;
    op.strb = '0;
    op.data = '0;
    op.target = '0;
    if (roll < 35) op.kind = CpuMmioWrite;
    else if (roll < 65) op.kind = CpuMmioRead;
    else if (roll < 85) op.kind = CpuCfgRead;
    else op.kind = CpuCfgWrite;
    op.port = (($urandom % 3) == 0 && !stuck_releasing) ? stuck_port : stuck_healthy(stuck_port);
    if (op.port == stuck_port && normal) begin
      bit full = (op.kind == CpuMmioWrite && writes >= StuckMmioWrites)
                 || (op.kind inside {CpuMmioRead, CpuCfgRead} && reads >= StuckReads)
                 || (op.kind == CpuCfgWrite && cfg_writes >= StuckCfgWrites);
      if (full) op.port = stuck_healthy(stuck_port);
      else if (op.kind == CpuMmioWrite) writes++;
      else if (op.kind == CpuCfgWrite) cfg_writes++;
      else reads++;
    end
    if (op.port != stuck_port && op.kind != CpuMmioWrite && stuck_open_requests(op.port) >= StuckOpenRequests) begin
      op.kind = CpuMmioWrite;
    end
    stuck_cpu_index++;
    case (op.kind)
      CpuMmioWrite: begin
        int unsigned first = $urandom % 32;
        int unsigned last = first + $urandom % (32 - first);
        bit [255:0] data[$];
        bit [31:0] strb[$];
        op.addr = 48'(peer_base(op.port)) + MixedMmioWrite + 48'(32 * (stuck_cpu_index % 8192));
        op.data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        for (int k = first; k <= last; k++) op.strb[k] = 1'b1;
        data.push_back(op.data);
        strb.push_back(op.strb);
        u_cpu.cpu_aw(op.id, op.addr, data, strb, 3'd5, to);
      end
      CpuMmioRead: begin
        op.beats = 1 + $urandom % 4;
        op.addr = 48'(peer_base(op.port)) + MixedMmioRead + 48'(128 * (stuck_cpu_index % 2048));
        u_cpu.cpu_ar(op.id, op.addr, op.beats, 3'd5, acc, to);
      end
      default: begin
        bit type1 = $urandom % 2;
        bit [11:0] reg_addr = 12'(4 * (stuck_cpu_index % 1024));
        op.target = type1 ? {port_sec_bus(op.port) + 8'h1 + 8'($urandom % 4), 5'($urandom % 32), 3'($urandom % 8)}
                          : {port_sec_bus(op.port), 5'd0, 3'($urandom % 8)};
        op.addr = ecam_addr(op.target[15:8], op.target[7:3], op.target[2:0], reg_addr);
        if (op.kind == CpuCfgRead) begin
          u_cpu.cpu_ar(op.id, op.addr, 1, 3'd2, acc, to);
        end else begin
          bit [255:0] data[$];
          bit [31:0] strb[$];
          op.data[32 * op.addr[4:2] +: 32] = $urandom;
          op.strb[4 * op.addr[4:2] +: 4] = 4'hF;
          data.push_back(op.data);
          strb.push_back(op.strb);
          u_cpu.cpu_aw(op.id, op.addr, data, strb, 3'd2, to);
        end
      end
    endcase
    if (to) cal_scoreboard_pkg::fail($sformatf("stuck: CPU request ID %0d to port %0d not accepted", op.id, op.port));
    mix_ops.push_back(op);
    repeat (10 + $urandom % 40) @(posedge clk);
  end
  stuck_cpu_done = 1;
endtask

// CHECKS
function automatic longint unsigned stuck_cpu_accepted(mix_cpu_op_t op);
  if (op.kind inside {CpuMmioWrite, CpuCfgWrite}) return stuck_aw_at[op.id];
  foreach (u_cpu.rec_ar_id[i]) if (u_cpu.rec_ar_id[i] == op.id) return u_cpu.rec_ar_cycle[i];
  return 0;
endfunction

// Cycle of the answer (last R beat or B), zero when none; resp of that answer
function automatic longint unsigned stuck_cpu_answer(mix_cpu_op_t op, output axi_resp_e resp);
  resp = AxiRespOkay;
  if (op.kind inside {CpuMmioWrite, CpuCfgWrite}) begin
    foreach (u_cpu.rec_b_id[i]) begin
      if (u_cpu.rec_b_id[i] == op.id) begin
        resp = u_cpu.rec_b_resp[i];
        return u_cpu.rec_b_cycle[i];
      end
    end
  end else begin
    foreach (u_cpu.rec_r_id[i]) begin
      if (u_cpu.rec_r_id[i] == op.id && u_cpu.rec_r[i].last) begin
        resp = u_cpu.rec_r[i].resp;
        return u_cpu.rec_r_cycle[i];
      end
    end
  end
  return 0;
endfunction

// Start cycle of the first TLP of a CPU request at its port, zero when none left
function automatic longint unsigned stuck_cpu_start(mix_cpu_op_t op);
  int unsigned p = op.port;
  for (int i = 0; i < own_req_hdr[p].size(); i++) begin
    tlp_hdr_t h = own_req_hdr[p][i];
    bit [7:0] ft = h[0][31:24];
    case (op.kind)
      CpuMmioWrite: if (ref_is_mem_write(h) && (ref_addr(h) >> 5) == (64'(op.addr) >> 5)) return own_req_cycle[p][i];
      CpuMmioRead: if (ref_is_mem_read(h) && ref_addr(h) == 64'(op.addr)) return own_req_cycle[p][i];
      default: begin
        bit write = op.kind == CpuCfgWrite;
        tlp_hdr_t want = ref_cfg_hdr(write, op.target[15:8] != port_sec_bus(p), op.target, op.addr[11:0], own_id(p),
                                     8'h0, 4'hF);
        if (ft == want[0][31:24] && h[2] == want[2]) return own_req_cycle[p][i];
      end
    endcase
  end
  return 0;
endfunction

// CPU requests: healthy ports within the fan-in bound of their handshake, the stuck
// port answered as its state at the handshake requires
function automatic void stuck_check_cpu(string what);
  longint unsigned worst_healthy = 0;
  longint unsigned worst_stuck = 0;
  int unsigned healthy = 0;
  int unsigned stuck_ok = 0;
  int unsigned stuck_err = 0;
  foreach (mix_ops[i]) begin
    mix_cpu_op_t op = mix_ops[i];
    axi_resp_e resp;
    longint unsigned acc = stuck_cpu_accepted(op);
    longint unsigned answer = stuck_cpu_answer(op, resp);
    if (acc == 0 || answer == 0) continue;   // mix_check_cpu reports a missing answer
    if (op.port != stuck_port) begin
      longint unsigned start = stuck_cpu_start(op);
      healthy++;
      if (start == 0) begin
        cal_scoreboard_pkg::fail($sformatf("%s: CPU ID %0d kind %0d to port %0d never left the port", what, op.id,
                                           op.kind, op.port));
      end else if (start < acc || start - acc > FaninBound) begin
        cal_scoreboard_pkg::fail($sformatf("%s: CPU ID %0d kind %0d to port %0d accepted at %0d started at %0d, limit %0d",
                                           what, op.id, op.kind, op.port, acc, start, FaninBound));
      end else if (start - acc > worst_healthy) begin
        worst_healthy = start - acc;
      end
      continue;
    end
    if (resp == AxiRespOkay) stuck_ok++;
    else stuck_err++;
    if (acc < stuck_disable_at) begin
      // Outstanding at the containment: answered within 1 us of it
      if (answer > stuck_disable_at && answer - stuck_disable_at > AnswerLimit) begin
        cal_scoreboard_pkg::fail($sformatf("%s: CPU ID %0d to the stuck port answered %0d cycles after its containment, limit %0d",
                                           what, op.id, answer - stuck_disable_at, AnswerLimit));
      end
      if (answer > stuck_disable_at && answer - stuck_disable_at > worst_stuck) worst_stuck = answer - stuck_disable_at;
    end else if (acc < stuck_release_at) begin
      // Not normal: an error at once
      if (resp != AxiRespSlvErr || answer - acc > AnswerLimit) begin
        cal_scoreboard_pkg::fail($sformatf("%s: CPU ID %0d to the contained port answered resp %0d after %0d cycles, expected SLVERR within %0d",
                                           what, op.id, resp, answer - acc, AnswerLimit));
      end
    end else if (stuck_normal_at != 0 && acc > stuck_normal_at && resp != AxiRespOkay) begin
      cal_scoreboard_pkg::fail($sformatf("%s: CPU ID %0d to the released port answered resp %0d", what, op.id, resp));
    end
  end
  $display("%s: %0d CPU requests to healthy ports, slowest start %0d cycles after its handshake (limit %0d)", what,
           healthy, worst_healthy, FaninBound);
  $display("%s: %0d CPU requests to the stuck port, %0d OKAY and %0d errors, last answer %0d cycles after the containment",
           what, stuck_ok + stuck_err, stuck_ok, stuck_err, worst_stuck);
endfunction

// Host read completions of the healthy ports start within the fan-in bound of the
// read's last R beat. While posted credits are withheld, a read that its port sent
// after a write to the stuck port may wait behind that write, so it is left out.
function automatic void stuck_check_host_reads(string what, bit posted_held);
  longint unsigned worst = 0;
  int unsigned checked = 0;
  int unsigned behind = 0;
  foreach (stuck_hr[i]) begin
    int unsigned p = stuck_hr_port[i];
    bit [7:0] tag = ref_tag(stuck_hr[i].hdr);
    int unsigned c = stuck_hr_chan[i];
    longint unsigned ready = 0;
    longint unsigned start = 0;
    foreach (mem_r_done_addr[c][k]) begin
      // The memory model stamps the edge that takes the last beat
      if (mem_r_done_addr[c][k] == stuck_hr_addr[i] && mem_r_done_cycle[c][k] >= stuck_round_start) begin
        ready = mem_r_done_cycle[c][k] + 1;
      end
    end
    foreach (link_tx_rec[p][k]) begin
      cal_tlp t = link_tx_rec[p][k];
      if (start == 0 && t.cycle >= stuck_round_start && ref_class(t.hdr) == ClassCpl
          && ref_requester_id(t.hdr) == port_rid(p) && ref_tag(t.hdr) == tag) start = t.cycle;
    end
    if (posted_held && stuck_posted_seq[p] != 0 && stuck_posted_seq[p] < stuck_hr[i].seq) begin
      behind++;
      continue;
    end
    if (ready == 0 || start == 0) begin
      cal_scoreboard_pkg::fail($sformatf("%s: port %0d host read tag 0x%02h: last R beat at %0d, first completion at %0d",
                                         what, p, tag, ready, start));
      continue;
    end
    checked++;
    if (start < ready || start - ready > FaninBound) begin
      cal_scoreboard_pkg::fail($sformatf("%s: port %0d host read tag 0x%02h: last R beat at %0d, completion started at %0d, limit %0d cycles",
                                         what, p, tag, ready, start, FaninBound));
    end else if (start - ready > worst) begin
      worst = start - ready;
    end
  end
  $display("%s: %0d host reads of healthy ports, slowest completion start %0d cycles after the last R beat (limit %0d), %0d behind a write to the stuck port",
           what, checked, worst, FaninBound, behind);
endfunction

// Peer reads of healthy ports that were open to the stuck port at its containment
// get their UR within 1 us
function automatic void stuck_check_urs(string what);
  longint unsigned worst = 0;
  int unsigned at_flush = 0;
  int unsigned later = 0;
  foreach (cal_scoreboard_pkg::ur_exp[i]) begin
    cal_scoreboard_pkg::cal_ur_exp u = cal_scoreboard_pkg::ur_exp[i];
    if (u.target_port != stuck_port || u.opened < stuck_round_start || u.requester_port == stuck_port) continue;
    if (u.opened > stuck_disable_at + 2) begin
      later++;
      continue;
    end
    at_flush++;
    if (u.answered > stuck_disable_at && u.answered - stuck_disable_at > worst) worst = u.answered - stuck_disable_at;
  end
  $display("%s: %0d peer reads open to the stuck port got UR, the last %0d cycles after the containment (limit %0d), %0d more sent later",
           what, at_flush, worst, AnswerLimit, later);
  if (worst > AnswerLimit) begin
    cal_scoreboard_pkg::fail($sformatf("%s: UR %0d cycles after the containment, limit %0d", what, worst, AnswerLimit));
  end
endfunction

// ROUND
task automatic stuck_round(int unsigned round, bit [2:0] hold);
  string what = $sformatf("stuck round %0d (class mask %03b)", round, hold);
  int unsigned s = $urandom % NumPorts;
  int unsigned h;
  longint unsigned hold_at;
  longint unsigned lower;
  longint unsigned upper;
  longint unsigned at;
  longint unsigned r_last;
  bit [31:0] state;
  bit seen;
  cal_tlp probe_posted;
  cal_tlp probe_np;
  cal_tlp probe_cpl;

  stuck_port = s;
  h = stuck_healthy(s);
  mix_round = round;
  for (int c = 0; c < NumChannels; c++) begin
    mem_aw_stall_pct[c] = $urandom % 30;
    mem_w_stall_pct[c] = $urandom % 30;
    mem_ar_stall_pct[c] = $urandom % 30;
    mem_b_latency[c] = 2 + $urandom % 40;
    mem_r_latency[c] = 4 + $urandom % 40;
    mem_reorder[c] = 1;
  end
  // The fan-in bound needs ready high in at least half the cycles
  for (int p = 0; p < NumPorts; p++) link_tx_stall_pct[p] = (p == s) ? 0 : $urandom % 26;
  u_cpu.rec_clear();
  mix_ops.delete();
  own_req_clear();
  stuck_hr.delete();
  stuck_hr_port.delete();
  stuck_hr_chan.delete();
  stuck_hr_addr.delete();
  for (int p = 0; p < MaxPorts; p++) begin
    dev_req[p].delete();
    mix_hit[p] = p == s;
    stuck_posted_seq[p] = 0;
  end
  stuck_disable_at = 0;
  stuck_release_at = 0;
  stuck_normal_at = 0;
  stuck_releasing = 0;
  stuck_traffic_done = 0;
  stuck_cpu_done = 0;
  stuck_round_start = cal_scoreboard_pkg::now;
  $display("%s: port %0d withholds, port %0d sends the probes", what, s, h);

  // Hold set while the port is idle, then one TLP of each class queued for it
  link_fc_hold_class[s] = hold;
  wait_cycles(4);
  hold_at = cal_scoreboard_pkg::now;
  for (int k = 0; k < 3; k++) stuck_class_eop[s][k] = 0;
  probe_posted = make_write(h, 64'(peer_base(s)) + 64'(StuckPeerArea) * (h + 1) + 64'h8_0000, 64);
  probe_np = make_read(h, 64'(peer_base(s)) + 64'(StuckPeerArea) * (h + 1) + 64'h9_0000, 64,
                       mix_peer_read_tag(h, port_rid(h), s));
  probe_cpl = make_read(s, host_page(s, 650 + round, 0), 64, 8'(stuck_tag[s]++ % 128));
  send(h, probe_posted);
  stuck_note_posted(h, probe_posted);
  send(h, probe_np);
  send(s, probe_cpl);
  for (int w = 0; w < 2000 && (probe_np.cycle == 0 || probe_cpl.cycle == 0); w++) @(posedge clk);

  fork
    stuck_generate();
    stuck_cpu_traffic();
    stuck_own_burst(s);
  join_none

  // Containment by the egress stall
  wait_link_disable(s, StuckStallLimit + 4000, seen);
  if (!seen) begin
    cal_scoreboard_pkg::fail($sformatf("%s: port %0d not contained by the egress stall", what, s));
    stuck_traffic_done = 1;
    return;
  end
  stuck_disable_at = link_disable_rise[s];
  cal_scoreboard_pkg::contain_port(s);
  expect_error_nohdr(s, ErrEgressStall);
  mix_quiet_port(s);
  drop_unsent(s);
  link_fc_hold_class[s] = '0;

  // No class stalled before the limit after its last beat or the hold, and a
  // withheld class stalled within the limit of its probe being queued
  lower = stuck_disable_at;
  for (int k = 0; k < 3; k++) begin
    longint unsigned from = (stuck_class_eop[s][k] > hold_at) ? stuck_class_eop[s][k] : hold_at;
    if (from < lower) lower = from;
  end
  r_last = 0;
  foreach (mem_r_done_addr[0][k]) begin
    if (mem_r_done_addr[0][k] == (ref_chan_addr(ref_addr(probe_cpl.hdr)) & ~48'h1F)
        && mem_r_done_cycle[0][k] >= hold_at) r_last = mem_r_done_cycle[0][k] + 1;
  end
  upper = 0;
  if (hold[0]) upper = probe_posted.cycle + StuckStallLimit + StuckStallSlack;
  if (hold[1] && (upper == 0 || probe_np.cycle + StuckStallLimit + StuckStallSlack < upper)) begin
    upper = probe_np.cycle + StuckStallLimit + StuckStallSlack;
  end
  if (hold[2] && r_last != 0 && (upper == 0 || r_last + FaninBound + StuckStallLimit + 4 < upper)) begin
    upper = r_last + FaninBound + StuckStallLimit + 4;
  end
  $display("%s: link disable at %0d, %0d cycles after the last class to move or the hold, allowed up to cycle %0d",
           what, stuck_disable_at, stuck_disable_at - lower, upper);
  if (stuck_disable_at - lower < StuckStallLimit) begin
    cal_scoreboard_pkg::fail($sformatf("%s: contained %0d cycles after a class last moved, limit %0d", what,
                                       stuck_disable_at - lower, StuckStallLimit));
  end
  if (upper == 0 || stuck_disable_at > upper) begin
    cal_scoreboard_pkg::fail($sformatf("%s: contained at %0d, expected by %0d", what, stuck_disable_at, upper));
  end

  // Drained while the others keep sending to it, then released
  wait_port_state(s, PortDrained, 2 * DrainedBound, at, state);
  if (at == 0) begin
    cal_scoreboard_pkg::fail($sformatf("%s: not drained, PORT_STATE 0x%08h", what, state));
    mix_report_waiting();
  end else if (state[12:8] != ErrEgressStall) begin
    cal_scoreboard_pkg::fail($sformatf("%s: containment cause %0d, expected %0d", what, state[12:8], ErrEgressStall));
  end
  wait_cycles(AnswerLimit + 400);
  stuck_releasing = 1;
  wait_cycles(100);
  stuck_release_at = cal_scoreboard_pkg::now;
  release_and_check(s, what);
  wait_port_state(s, PortNormal, 8000, at, state);
  if (at == 0) cal_scoreboard_pkg::fail($sformatf("%s: not normal again, PORT_STATE 0x%08h", what, state));
  stuck_normal_at = cal_scoreboard_pkg::now;
  cal_scoreboard_pkg::release_port(s);
  dev_served[s] = link_tx_rec[s].size();
  peer_dev_served[s] = link_tx_rec[s].size();
  mix_cfgwr_seen[s] = link_tx_rec[s].size();
  dev_silent[s] = 0;
  dev_cfg_silent[s] = 0;
  peer_dev_silent[s] = 0;
  mix_hold[s] = 0;
  wait_cycles(100);
  stuck_releasing = 0;

  // The released port works again
  send(s, make_write(s, host_page(s, stuck_index[s]++ % 128, 1 % NumChannels), 64));
  send(s, make_read(s, host_page(s, 128 + stuck_read_index[s]++ % 512, 0), 64, 8'(stuck_tag[s]++ % 128)));
  wait_cycles(StuckAfterRelease);
  stuck_traffic_done = 1;
  for (int w = 0; w < 20000 && !stuck_cpu_done; w++) @(posedge clk);
  wait_idle(60000);

  // Answers and bounds
  begin
    bit [7:0] rd[$];
    bit [7:0] wr[$];
    bit done_r;
    bit done_b;
    foreach (mix_ops[i]) begin
      if (mix_ops[i].kind inside {CpuMmioWrite, CpuCfgWrite}) wr.push_back(mix_ops[i].id);
      else rd.push_back(mix_ops[i].id);
    end
    wait_cpu_r(rd, 40000, done_r);
    wait_cpu_b(wr, 40000, done_b);
    wait_cycles(100);
    mix_check_cpu();
  end
  stuck_check_cpu(what);
  stuck_check_host_reads(what, hold[0]);
  stuck_check_urs(what);
  check_credits_returned();
  check_error_log(1);
endtask

task automatic test_stuck_credits();
  bit [2:0] holds[4] = '{3'b001, 3'b010, 3'b100, 3'b111};
  cpu_setup();
  dev_start();
  peer_dev_start();
  mix_cfg_write_device();
  cam_open_all();
  u_apb.apb_write(RegCplTimeout, 32'd200);
  u_apb.apb_write(RegStallLimit, StuckStallLimit);
  for (int p = 0; p < MaxPorts; p++) begin
    stuck_tag[p] = 0;
    stuck_index[p] = 0;
    stuck_read_index[p] = 0;
    mix_peer_tag[p] = 0;
    mix_hold[p] = 0;
  end
  foreach (stuck_counts[k]) stuck_counts[k] = 0;
  stuck_cpu_index = 0;
  foreach (holds[r]) stuck_round(r, holds[r]);
  $display("stuck: %0d host, %0d peer between healthy ports, %0d peer to the stuck port, %0d MSIs", stuck_counts[0],
           stuck_counts[1], stuck_counts[2], stuck_counts[3]);
endtask
