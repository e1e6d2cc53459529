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
localparam int unsigned StuckOwnMargin = 400;        // the stuck port's device goes quiet this long before the limit
localparam int unsigned StuckPtmGap = 64;            // PTM Requests of one port at least this far apart
localparam int unsigned StuckRounds = 5;
localparam int unsigned StuckKinds = 5;              // MMIO write, MMIO read, configuration read and write, host read
localparam longint unsigned StuckLateAnswer = 1000;  // a CPU completion that arrived this long before the containment and is answered after it waited for it

// Credit fields each round withholds (fc_field_e bits), and the round's name
localparam bit [5:0] StuckHolds[StuckRounds] = '{6'b000011, 6'b001100, 6'b010000, 6'b100000, 6'b111111};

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
cal_tlp          stuck_np_first[MaxPorts];     // first peer read of the round to the stuck port, null when none
longint unsigned stuck_own_until;       // the stuck port's device and PTM Requests stop here
int unsigned     stuck_ptm_sent;

// Worst delay from ready to start at a healthy port before the containment, and
// of the whole round, per kind (mix_cpu_e order, then host read completions)
longint unsigned stuck_worst_before[StuckRounds][StuckKinds];
longint unsigned stuck_worst_all[StuckRounds][StuckKinds];
longint unsigned stuck_worst_shake[StuckRounds];
longint unsigned stuck_worst_behind[StuckRounds];
longint unsigned stuck_worst_issue[StuckRounds];    // last R beat after the read's last beat at its port
int unsigned     stuck_waited_issue[StuckRounds];   // host reads whose AXI read waited for the containment
int unsigned     stuck_chan_held[StuckRounds];      // host read completions that waited behind a read-out of the stuck port
longint unsigned stuck_worst_chan[StuckRounds];     // of those, start after the later of the last R beat and the containment
longint unsigned stuck_worst_chan_ready[StuckRounds];   // and start after the last R beat
int unsigned     stuck_cpu_late[StuckRounds];       // CPU reads of healthy ports answered only after the containment

// Host reads of the healthy ports, for the fan-in bound
cal_tlp          stuck_hr[$];
int unsigned     stuck_hr_port[$];
int unsigned     stuck_hr_chan[$];
bit [47:0]       stuck_hr_addr[$];
int unsigned     stuck_own_hr_chan[$];  // host reads of the stuck port's device
bit [47:0]       stuck_own_hr_addr[$];

// AW and last W handshake of each CPU write ID, offer and handshakes done of
// every request, last beat of each class at every port
longint unsigned stuck_aw_at[256];
longint unsigned stuck_w_last_at[256];
longint unsigned stuck_offer_at[256];
longint unsigned stuck_shake_at[256];
bit [7:0]        stuck_w_id;            // the write whose W beats the CPU model sends
longint unsigned stuck_class_eop[MaxPorts][3];
tlp_class_e      stuck_tx_class[MaxPorts];
bit [7:0]        stuck_rx_cpl_tag[MaxPorts][$];   // completions for the CPU at each port, by tag
longint unsigned stuck_rx_cpl_at[MaxPorts][$];

always @(posedge clk) begin
  if (rst_n) begin
    if (cpu_awvalid && cpu_awready) stuck_aw_at[cpu_awid] = cal_scoreboard_pkg::now + 1;
    if (cpu_wvalid && cpu_wready && cpu_w.last) stuck_w_last_at[stuck_w_id] = cal_scoreboard_pkg::now + 1;
    for (int p = 0; p < NumPorts; p++) begin
      if (link_rx[p].valid && link_rx[p].sop && ref_class(link_rx[p].hdr) == ClassCpl
          && ref_requester_id(link_rx[p].hdr) == own_id(p)) begin
        stuck_rx_cpl_tag[p].push_back(ref_tag(link_rx[p].hdr));
        stuck_rx_cpl_at[p].push_back(cal_scoreboard_pkg::now + 1);
      end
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

// A later request of the port may wait behind a write or read to the stuck port
function automatic void stuck_note_sent(int unsigned p, cal_tlp t);
  bit [63:0] addr = ref_addr(t.hdr);
  if (ref_is_mem_write(t.hdr) && stuck_posted_seq[p] == 0 && stuck_disable_at == 0 && addr >= 64'(peer_base(stuck_port))
      && addr < 64'(peer_base(stuck_port)) + 64'(PeerWindowSize)) begin
    stuck_posted_seq[p] = t.seq;
  end
  if (ref_is_mem_read(t.hdr) && stuck_np_first[p] == null && stuck_disable_at == 0
      && addr >= 64'(peer_base(stuck_port)) && addr < 64'(peer_base(stuck_port)) + 64'(PeerWindowSize)) begin
    stuck_np_first[p] = t;
  end
endfunction

function automatic void stuck_note_own_read(cal_tlp t, int unsigned chan);
  stuck_own_hr_chan.push_back(chan);
  stuck_own_hr_addr.push_back(ref_chan_addr(ref_addr(t.hdr)) & ~48'h1F);
endfunction

// First cycle in the round by which a host read of the stuck port took its last R
// beat on channel c, zero when none did by cycle upto
function automatic longint unsigned stuck_own_read_on(int unsigned c, longint unsigned upto);
  longint unsigned first = 0;
  foreach (stuck_own_hr_chan[i]) begin
    if (stuck_own_hr_chan[i] != c) continue;
    foreach (mem_r_done_addr[c][k]) begin
      longint unsigned at = mem_r_done_cycle[c][k] + 1;
      if (mem_r_done_addr[c][k] == stuck_own_hr_addr[i] && mem_r_done_cycle[c][k] >= stuck_round_start && at <= upto
          && (first == 0 || at < first)) first = at;
    end
  end
  return first;
endfunction

// The stuck port's own device: host writes and reads, peer writes and 512-byte peer
// reads of the healthy ports, and MSIs. It goes quiet before the stall limit, so that
// none of its TLPs meets the containment.
function automatic cal_tlp stuck_make_own(int unsigned s, int unsigned kind);
  int unsigned q = stuck_healthy(s);
  bit [63:0] peer = 64'(peer_base(q)) + 64'(StuckPeerArea) * (s + 1) + 64'(512 * (stuck_index[s]++ % 2048));
  int unsigned chan = $urandom % NumChannels;
  case (kind)
    0: return make_write(s, host_page(s, stuck_index[s]++ % 128, chan), 128);
    1: begin
      cal_tlp t = make_read(s, host_page(s, 128 + stuck_read_index[s]++ % 512, chan), 256, 8'(stuck_tag[s]++ % 128));
      stuck_note_own_read(t, chan);
      return t;
    end
    2: return make_write(s, peer, 64);
    4: return make_msi(s, $urandom % 64);
    default: return make_read(s, peer, 512, mix_peer_read_tag(s, port_rid(s), q));
  endcase
endfunction

task automatic stuck_generate();
  while (!stuck_traffic_done) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (link_send_q[p].size() >= 4 || ($urandom % 32) != 0) continue;
      if (p == stuck_port) begin
        if (cal_scoreboard_pkg::now < stuck_own_until) send(p, stuck_make_own(p, $urandom % 6));
        continue;
      end
      begin
        cal_tlp t = stuck_make(p, !stuck_releasing);
        send(p, t);
        stuck_note_sent(p, t);
      end
    end
    @(posedge clk);
  end
endtask

task automatic stuck_own_burst(int unsigned s);
  for (int i = 0; i < StuckOwnTlps; i++) send(s, stuck_make_own(s, i % 6));
endtask

// PTM
// Requests of every port, the stuck one only while its device sends; the
// scoreboard checks every answer
task automatic stuck_ptm();
  longint unsigned last[MaxPorts];
  for (int p = 0; p < MaxPorts; p++) last[p] = 0;
  while (!stuck_traffic_done) begin
    int unsigned p = $urandom % NumPorts;
    bit ok = cal_scoreboard_pkg::now >= last[p] + StuckPtmGap && link_send_q[p].size() < 4;
    if (p == stuck_port) ok = ok && (cal_scoreboard_pkg::now < stuck_own_until
                                     || (stuck_normal_at != 0 && cal_scoreboard_pkg::now > stuck_normal_at + 50));
    if (ok) begin
      cal_tlp t;
      ptm_queue_request(p, t);
      last[p] = cal_scoreboard_pkg::now;
      stuck_ptm_sent++;
    end
    repeat (8 + $urandom % 40) @(posedge clk);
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
    stuck_offer_at[op.id] = cal_scoreboard_pkg::now + 1;
    stuck_aw_at[op.id] = 0;
    stuck_w_last_at[op.id] = 0;
    stuck_w_id = op.id;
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
    stuck_shake_at[op.id] = cal_scoreboard_pkg::now;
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

// Index of the first TLP of a CPU request among its port's requests, -1 when none
function automatic int stuck_cpu_request(mix_cpu_op_t op);
  int unsigned p = op.port;
  for (int i = 0; i < own_req_hdr[p].size(); i++) begin
    tlp_hdr_t h = own_req_hdr[p][i];
    bit [7:0] ft = h[0][31:24];
    case (op.kind)
      CpuMmioWrite: if (ref_is_mem_write(h) && (ref_addr(h) >> 5) == (64'(op.addr) >> 5)) return i;
      CpuMmioRead: if (ref_is_mem_read(h) && ref_addr(h) == 64'(op.addr)) return i;
      default: begin
        bit write = op.kind == CpuCfgWrite;
        tlp_hdr_t want = ref_cfg_hdr(write, op.target[15:8] != port_sec_bus(p), op.target, op.addr[11:0], own_id(p),
                                     8'h0, 4'hF);
        if (ft == want[0][31:24] && h[2] == want[2]) return i;
      end
    endcase
  end
  return -1;
endfunction

// Start cycle of the first TLP of a CPU request at its port, zero when none left
function automatic longint unsigned stuck_cpu_start(mix_cpu_op_t op);
  int i = stuck_cpu_request(op);
  return (i < 0) ? 0 : own_req_cycle[op.port][i];
endfunction

// First completion for a CPU read at its port after its request, zero when none
function automatic longint unsigned stuck_cpu_cpl_arrival(mix_cpu_op_t op);
  int i = stuck_cpu_request(op);
  int unsigned p = op.port;
  if (i < 0) return 0;
  foreach (stuck_rx_cpl_tag[p][k]) begin
    if (stuck_rx_cpl_tag[p][k] == ref_tag(own_req_hdr[p][i]) && stuck_rx_cpl_at[p][k] > own_req_cycle[p][i]) begin
      return stuck_rx_cpl_at[p][k];
    end
  end
  return 0;
endfunction

// The cycle in which a CPU request is ready for its port: the AR handshake of a
// read, the later of the AW and last W handshakes of a write
function automatic longint unsigned stuck_cpu_ready(mix_cpu_op_t op);
  if (op.kind inside {CpuMmioWrite, CpuCfgWrite}) begin
    if (stuck_aw_at[op.id] == 0 || stuck_w_last_at[op.id] == 0) return 0;
    return (stuck_aw_at[op.id] > stuck_w_last_at[op.id]) ? stuck_aw_at[op.id] : stuck_w_last_at[op.id];
  end
  foreach (u_cpu.rec_ar_id[i]) if (u_cpu.rec_ar_id[i] == op.id) return u_cpu.rec_ar_cycle[i];
  return 0;
endfunction

// CPU requests: healthy ports within the fan-in bound of being ready and never
// held at the AXI channels for the stuck port, the stuck port answered as its
// state at the handshake requires
function automatic void stuck_check_cpu(string what, int unsigned round, bit posted_held);
  longint unsigned worst_stuck = 0;
  int unsigned healthy = 0;
  int unsigned stuck_ok = 0;
  int unsigned stuck_err = 0;
  foreach (mix_ops[i]) begin
    mix_cpu_op_t op = mix_ops[i];
    axi_resp_e resp;
    longint unsigned acc = stuck_cpu_ready(op);
    longint unsigned answer = stuck_cpu_answer(op, resp);
    if (acc == 0 || answer == 0) continue;   // mix_check_cpu reports a missing answer
    if (op.port != stuck_port) begin
      longint unsigned start = stuck_cpu_start(op);
      longint unsigned offer = stuck_offer_at[op.id];
      longint unsigned shake = stuck_shake_at[op.id];
      healthy++;
      // While posted credits are withheld, a full posted write buffer may hold W
      // for every port until the containment
      if (offer < stuck_disable_at) begin
        longint unsigned allowed = offer + FaninBound;
        if (posted_held && op.kind inside {CpuMmioWrite, CpuCfgWrite} && stuck_disable_at + FaninBound > allowed) allowed = stuck_disable_at + FaninBound;
        if (shake > allowed) begin
          cal_scoreboard_pkg::fail($sformatf("%s: CPU ID %0d kind %0d to port %0d offered at %0d, handshakes done at %0d, allowed up to %0d",
                                             what, op.id, op.kind, op.port, offer, shake, allowed));
        end
        if (shake - offer > stuck_worst_shake[round]) stuck_worst_shake[round] = shake - offer;
      end
      if (start == 0) begin
        cal_scoreboard_pkg::fail($sformatf("%s: CPU ID %0d kind %0d to port %0d never left the port", what, op.id,
                                           op.kind, op.port));
        continue;
      end
      if (start < acc || start - acc > FaninBound) begin
        cal_scoreboard_pkg::fail($sformatf("%s: CPU ID %0d kind %0d to port %0d ready at %0d started at %0d, limit %0d",
                                           what, op.id, op.kind, op.port, acc, start, FaninBound));
      end
      // A completion that reached its port long before the containment and is
      // answered only after it waited for the stuck port. That is allowed only
      // while posted credits are withheld, behind a write of the port to the stuck
      // port.
      if (op.kind inside {CpuMmioRead, CpuCfgRead}) begin
        longint unsigned arrival = stuck_cpu_cpl_arrival(op);
        if (arrival != 0 && arrival + StuckLateAnswer < stuck_disable_at && answer > stuck_disable_at) begin
          stuck_cpu_late[round]++;
          if (!posted_held) begin
            cal_scoreboard_pkg::fail($sformatf("%s: CPU read ID %0d kind %0d to port %0d started at the port at %0d, its completion arrived at %0d and was answered at %0d, after the containment at %0d",
                                               what, op.id, op.kind, op.port, start, arrival, answer, stuck_disable_at));
          end
        end
      end
      // The figures count the failures too
      if (start >= acc) begin
        if (start - acc > stuck_worst_all[round][op.kind]) stuck_worst_all[round][op.kind] = start - acc;
        if (acc < stuck_disable_at && start - acc > stuck_worst_before[round][op.kind]) begin
          stuck_worst_before[round][op.kind] = start - acc;
        end
      end
      continue;
    end
    if (resp == AxiRespOkay) stuck_ok++;
    else stuck_err++;
    acc = stuck_cpu_accepted(op);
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
  $display("%s: %0d CPU requests to healthy ports, slowest start after ready %0d (MMIO write), %0d (MMIO read), %0d (configuration read), %0d (configuration write) cycles before the containment, %0d, %0d, %0d, %0d in the round (limit %0d)",
           what, healthy, stuck_worst_before[round][CpuMmioWrite], stuck_worst_before[round][CpuMmioRead],
           stuck_worst_before[round][CpuCfgRead], stuck_worst_before[round][CpuCfgWrite],
           stuck_worst_all[round][CpuMmioWrite], stuck_worst_all[round][CpuMmioRead],
           stuck_worst_all[round][CpuCfgRead], stuck_worst_all[round][CpuCfgWrite], FaninBound);
  $display("%s: slowest AXI handshakes of a CPU request to a healthy port offered before the containment %0d cycles",
           what, stuck_worst_shake[round]);
  if (posted_held) begin
    $display("%s: %0d CPU reads of healthy ports whose completion arrived %0d cycles or more before the containment were answered after it (allowed in this round)",
             what, stuck_cpu_late[round], StuckLateAnswer);
  end else begin
    $display("%s: %0d CPU reads of healthy ports whose completion arrived %0d cycles or more before the containment were answered after it",
             what, stuck_cpu_late[round], StuckLateAnswer);
  end
  $display("%s: %0d CPU requests to the stuck port, %0d OKAY and %0d errors, last answer %0d cycles after the containment",
           what, stuck_ok + stuck_err, stuck_ok, stuck_err, worst_stuck);
endfunction

// Host read completions of the healthy ports start within the fan-in bound of the
// read's last R beat. While posted credits are withheld, a read that its port sent
// after a write to the stuck port may wait behind that write until the
// containment discards it, so its bound counts from the later of the two. So may a
// completion from a channel that has started a read-out for the stuck port while
// posted or completion credits are withheld. A read of the stuck port whose last R
// beat on the same channel came before the completion started and before the
// containment stands for that read-out.
function automatic void stuck_check_host_reads(string what, int unsigned round, bit posted_held, bit np_only);
  int unsigned checked = 0;
  int unsigned behind = 0;
  foreach (stuck_hr[i]) begin
    int unsigned p = stuck_hr_port[i];
    bit [7:0] tag = ref_tag(stuck_hr[i].hdr);
    int unsigned c = stuck_hr_chan[i];
    longint unsigned ready = 0;
    longint unsigned start = 0;
    longint unsigned from;
    bit chan_held = 0;
    bit held = posted_held && stuck_posted_seq[p] != 0 && stuck_posted_seq[p] < stuck_hr[i].seq;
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
    if (ready == 0 || start == 0) begin
      cal_scoreboard_pkg::fail($sformatf("%s: port %0d host read tag 0x%02h: last R beat at %0d, first completion at %0d",
                                         what, p, tag, ready, start));
      continue;
    end
    if (!held && !np_only && ready != 0 && start >= ready && start - ready > FaninBound) begin
      chan_held = stuck_own_read_on(c, (start < stuck_disable_at) ? start : stuck_disable_at) != 0;
    end
    from = ((held || chan_held) && stuck_disable_at > ready) ? stuck_disable_at : ready;
    if (start < ready || (start - ready > FaninBound && start > from + FaninBound)) begin
      // Name a read of the stuck port on the same channel, to tell the channel's
      // hold from one in the read's own port
      longint unsigned own = stuck_own_read_on(c, ready);
      string also = own != 0 ? $sformatf(", channel %0d returned a host read of the stuck port by cycle %0d", c, own)
                             : $sformatf(", no host read of the stuck port returned on channel %0d before it", c);
      cal_scoreboard_pkg::fail($sformatf("%s: port %0d host read tag 0x%02h%s: last R beat at %0d, completion started at %0d, limit %0d cycles after %0d%s",
                                         what, p, tag, held ? " behind a write to the stuck port" : "", ready, start,
                                         FaninBound, from, also));
      if (start < ready) continue;
    end
    // The bound counts from the last R beat, so a read whose AXI read waits shows
    // here only. While only non-posted credits are withheld, nothing holds a host
    // read of a healthy port for the stuck port.
    if (!held && stuck_hr[i].cycle != 0 && stuck_hr[i].cycle < stuck_disable_at && ready > stuck_hr[i].cycle) begin
      if (ready - stuck_hr[i].cycle > stuck_worst_issue[round]) stuck_worst_issue[round] = ready - stuck_hr[i].cycle;
      if (stuck_hr[i].cycle + FaninBound < stuck_disable_at && ready > stuck_disable_at) begin
        stuck_waited_issue[round]++;
        if (np_only) begin
          cal_tlp first = stuck_np_first[p];
          string also = (first != null && first.seq < stuck_hr[i].seq)
                        ? $sformatf(", after a peer read of the port to the stuck port received at %0d", first.cycle)
                        : ", with no peer read of the port to the stuck port before it";
          cal_scoreboard_pkg::fail($sformatf("%s: port %0d host read tag 0x%02h received at %0d took its last R beat at %0d, after the containment at %0d%s",
                                             what, p, tag, stuck_hr[i].cycle, ready, stuck_disable_at, also));
        end
      end
    end
    if (held) begin
      behind++;
      if (start > from && start - from > stuck_worst_behind[round]) stuck_worst_behind[round] = start - from;
      continue;
    end
    if (chan_held) begin
      stuck_chan_held[round]++;
      if (start > from && start - from > stuck_worst_chan[round]) stuck_worst_chan[round] = start - from;
      if (start - ready > stuck_worst_chan_ready[round]) stuck_worst_chan_ready[round] = start - ready;
      continue;
    end
    checked++;
    if (start - ready > stuck_worst_all[round][StuckKinds - 1]) stuck_worst_all[round][StuckKinds - 1] = start - ready;
    if (ready < stuck_disable_at && start - ready > stuck_worst_before[round][StuckKinds - 1]) begin
      stuck_worst_before[round][StuckKinds - 1] = start - ready;
    end
  end
  $display("%s: %0d host reads of healthy ports, slowest completion start %0d cycles after the last R beat before the containment, %0d in the round (limit %0d)",
           what, checked, stuck_worst_before[round][StuckKinds - 1], stuck_worst_all[round][StuckKinds - 1],
           FaninBound);
  $display("%s: host reads of healthy ports received before the containment took their last R beat up to %0d cycles after their last beat at the port, %0d of those received 360 cycles before it only after it%s",
           what, stuck_worst_issue[round], stuck_waited_issue[round], np_only ? "" : " (not checked in this round)");
  if (posted_held) begin
    $display("%s: %0d host reads behind a write to the stuck port, slowest completion start %0d cycles after the later of the last R beat and the containment",
             what, behind, stuck_worst_behind[round]);
  end
  if (!np_only) begin
    $display("%s: %0d host read completions waited behind a read-out of the stuck port on their channel, slowest start %0d cycles after the last R beat and %0d after the later of it and the containment (limit %0d)",
             what, stuck_chan_held[round], stuck_worst_chan_ready[round], stuck_worst_chan[round], FaninBound);
  end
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
function automatic string stuck_hold_name(bit [5:0] fields);
  case (fields)
    6'b000011: return "posted";
    6'b001100: return "non-posted";
    6'b010000: return "completion header";
    6'b100000: return "completion data";
    6'b111111: return "every class";
    default: return $sformatf("fields %06b", fields);
  endcase
endfunction

task automatic stuck_round(int unsigned round, bit [5:0] fields);
  string what = $sformatf("stuck round %0d (%s)", round, stuck_hold_name(fields));
  bit [2:0] hold = {|fields[5:4], |fields[3:2], |fields[1:0]};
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
  for (int p = 0; p < MaxPorts; p++) begin
    stuck_rx_cpl_tag[p].delete();
    stuck_rx_cpl_at[p].delete();
  end
  stuck_hr.delete();
  stuck_hr_port.delete();
  stuck_hr_chan.delete();
  stuck_hr_addr.delete();
  stuck_own_hr_chan.delete();
  stuck_own_hr_addr.delete();
  for (int p = 0; p < MaxPorts; p++) begin
    dev_req[p].delete();
    mix_hit[p] = p == s;
    stuck_posted_seq[p] = 0;
    stuck_np_first[p] = null;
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
  link_fc_hold_field[s] = fields;
  wait_cycles(4);
  hold_at = cal_scoreboard_pkg::now;
  stuck_own_until = hold_at + StuckStallLimit - StuckOwnMargin;
  for (int k = 0; k < 3; k++) stuck_class_eop[s][k] = 0;
  probe_posted = make_write(h, 64'(peer_base(s)) + 64'(StuckPeerArea) * (h + 1) + 64'h8_0000, 64);
  probe_np = make_read(h, 64'(peer_base(s)) + 64'(StuckPeerArea) * (h + 1) + 64'h9_0000, 64,
                       mix_peer_read_tag(h, port_rid(h), s));
  probe_cpl = make_read(s, host_page(s, 650 + round, 0), 64, 8'(stuck_tag[s]++ % 128));
  send(h, probe_posted);
  stuck_note_sent(h, probe_posted);
  send(h, probe_np);
  stuck_note_sent(h, probe_np);
  send(s, probe_cpl);
  stuck_note_own_read(probe_cpl, 0);
  for (int w = 0; w < 2000 && (probe_np.cycle == 0 || probe_cpl.cycle == 0); w++) @(posedge clk);

  fork
    stuck_generate();
    stuck_cpu_traffic();
    stuck_own_burst(s);
    stuck_ptm();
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
  link_fc_hold_field[s] = '0;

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
  stuck_check_cpu(what, round, hold[0]);
  stuck_check_host_reads(what, round, hold[0], fields == 6'b001100);
  stuck_check_urs(what);
  check_credits_returned();
  check_error_log(1);
  for (int p = 0; p < NumPorts; p++) ptm_check_counts(p);
endtask

task automatic test_stuck_credits();
  cpu_setup();
  dev_start();
  peer_dev_start();
  mix_cfg_write_device();
  cam_open_all();
  u_apb.apb_write(RegCplTimeout, 32'd200);
  u_apb.apb_write(RegStallLimit, StuckStallLimit);
  for (int p = 0; p < NumPorts; p++) ptm_configure(p, 1, 16'($urandom % 512), 16'($urandom % 512));
  for (int p = 0; p < MaxPorts; p++) begin
    stuck_tag[p] = 0;
    stuck_index[p] = 0;
    stuck_read_index[p] = 0;
    mix_peer_tag[p] = 0;
    mix_hold[p] = 0;
  end
  foreach (stuck_counts[k]) stuck_counts[k] = 0;
  for (int r = 0; r < StuckRounds; r++) begin
    for (int k = 0; k < StuckKinds; k++) begin
      stuck_worst_before[r][k] = 0;
      stuck_worst_all[r][k] = 0;
    end
    stuck_worst_shake[r] = 0;
    stuck_worst_behind[r] = 0;
    stuck_worst_issue[r] = 0;
    stuck_waited_issue[r] = 0;
    stuck_chan_held[r] = 0;
    stuck_worst_chan[r] = 0;
    stuck_worst_chan_ready[r] = 0;
    stuck_cpu_late[r] = 0;
  end
  stuck_cpu_index = 0;
  stuck_ptm_sent = 0;
  for (int r = 0; r < StuckRounds; r++) stuck_round(r, StuckHolds[r]);
  $display("stuck: %0d host, %0d peer between healthy ports, %0d peer to the stuck port, %0d MSIs, %0d PTM Requests, %0d PTM answers checked",
           stuck_counts[0], stuck_counts[1], stuck_counts[2], stuck_counts[3], stuck_ptm_sent,
           cal_scoreboard_pkg::ptm_checked);

  // Worst figures at healthy ports before the containment, for the known issues
  for (int r = 0; r < StuckRounds; r++) begin
    $display("stuck figures, %0d ports, %s withheld: start after ready %0d MMIO write, %0d MMIO read, %0d configuration read, %0d configuration write, %0d host read completion (limit %0d)",
             NumPorts, stuck_hold_name(StuckHolds[r]), stuck_worst_before[r][CpuMmioWrite],
             stuck_worst_before[r][CpuMmioRead], stuck_worst_before[r][CpuCfgRead], stuck_worst_before[r][CpuCfgWrite],
             stuck_worst_before[r][StuckKinds - 1], FaninBound);
    $display("stuck figures, %0d ports, %s withheld: host read last R beat up to %0d cycles after the read's last beat at its port, %0d reads waited for the containment",
             NumPorts, stuck_hold_name(StuckHolds[r]), stuck_worst_issue[r], stuck_waited_issue[r]);
    $display("stuck figures, %0d ports, %s withheld: %0d host read completions behind a read-out of the stuck port, up to %0d cycles after the last R beat, %0d after the containment; %0d CPU reads answered after the containment",
             NumPorts, stuck_hold_name(StuckHolds[r]), stuck_chan_held[r], stuck_worst_chan_ready[r],
             stuck_worst_chan[r], stuck_cpu_late[r]);
  end
endtask
