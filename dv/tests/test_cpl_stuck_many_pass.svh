// A port's device answers peer reads of a port whose partner grants no completion
// credits, so that a few of its completions wait, and then sends more completions
// for the CPU and a third port than its receive completion queue holds
localparam int unsigned ManyPassStallLimit = 2000;
localparam int unsigned ManyPassPeerReads = 3;       // 512 bytes each, 8 completions of 64 bytes wait
localparam int unsigned ManyPassWaiting = 8;
localparam int unsigned ManyPassRounds = 10;
localparam int unsigned ManyPassPerRound = 6;        // completions of the healthy port a round
localparam int unsigned ManyPassOtherReads = 2;      // of those, peer reads of a third port where there is one
localparam int unsigned ManyPassGap = 60;            // cycles between rounds
localparam int unsigned ManyPassSettle = 300;        // for the completions for the stuck port to settle
localparam bit [47:0] ManyPassArea = 48'h0030_0000;

// COMPLETIONS THAT PASS A STUCK DESTINATION
// Credits of a field that port p's partner has used and not had back
function automatic longint signed cpl_pass_held(int unsigned p, int unsigned f);
  return fc_used[p][f] - (fc_adv[p][f] - fc_init[p][f]);
endfunction

// One-beat CPU read of port p's device, one completion of 32 bytes
task automatic cpl_pass_cpu_read(string name, int unsigned p, bit [7:0] id, ref bit [7:0] ids[$],
                                 ref bit [47:0] addrs[$]);
  bit [47:0] addr = 48'(peer_base(p)) + MixedMmioRead + 48'(128 * id);
  longint unsigned acc;
  bit to;
  u_cpu.cpu_ar(id, addr, 1, 3'd5, acc, to);
  if (to) cal_scoreboard_pkg::fail($sformatf("%s: CPU read ID %0d of port %0d not accepted", name, id, p));
  ids.push_back(id);
  addrs.push_back(addr);
endtask

// 64-byte peer read of port p by port o's device, one completion
function automatic cal_tlp cpl_pass_peer_read(int unsigned o, int unsigned p, int unsigned index);
  return make_read(o, 64'(peer_base(p)) + 64'(ManyPassArea) + 64'h8_0000 + 64'(64 * index), 64,
                   mix_peer_read_tag(o, port_rid(o), p));
endfunction

// Each CPU read is answered once with OKAY and the device's data. One accepted
// before the cut has its last R beat within twice the fan-in bound of its
// handshake, because its request and its completion each meet the bound.
function automatic longint unsigned cpl_pass_check_cpu(string name, int unsigned p, bit [7:0] ids[$],
                                                       bit [47:0] addrs[$], longint unsigned cut);
  longint unsigned worst = 0;
  foreach (ids[i]) begin
    axi_r_t beats[$];
    longint unsigned cycles[$];
    longint unsigned acc = 0;
    bit [255:0] want;
    foreach (u_cpu.rec_ar_id[k]) if (u_cpu.rec_ar_id[k] == ids[i]) acc = u_cpu.rec_ar_cycle[k];
    cpu_r_beats(ids[i], beats, cycles);
    if (beats.size() != 1 || !beats[0].last) begin
      cal_scoreboard_pkg::fail($sformatf("%s: CPU read ID %0d of port %0d answered with %0d R beats, expected one",
                                         name, ids[i], p, beats.size()));
      continue;
    end
    for (int k = 0; k < 32; k++) want[8 * k +: 8] = dev_byte(p, 64'(addrs[i]) + 64'(k));
    if (beats[0].resp != AxiRespOkay || beats[0].data != want) begin
      cal_scoreboard_pkg::fail($sformatf("%s: CPU read ID %0d of port %0d answered resp %0d data %h, expected OKAY and %h",
                                         name, ids[i], p, beats[0].resp, beats[0].data, want));
    end
    if (acc == 0 || cycles[0] < acc) begin
      cal_scoreboard_pkg::fail($sformatf("%s: CPU read ID %0d of port %0d accepted at %0d answered at %0d", name,
                                         ids[i], p, acc, cycles[0]));
      continue;
    end
    if (cycles[0] - acc > worst) worst = cycles[0] - acc;
    if (acc < cut && cycles[0] - acc > 2 * FaninBound) begin
      cal_scoreboard_pkg::fail($sformatf("%s: CPU read ID %0d of port %0d accepted at %0d answered at %0d, limit %0d cycles",
                                         name, ids[i], p, acc, cycles[0], 2 * FaninBound));
    end
  end
  return worst;
endfunction

// First completion of a peer read at its requester's port, zero when none
function automatic longint unsigned cpl_pass_cpl_start(int unsigned requester, cal_tlp r);
  foreach (link_tx_rec[requester][k]) begin
    cal_tlp t = link_tx_rec[requester][k];
    if (t.cycle >= r.cycle && ref_class(t.hdr) == ClassCpl && ref_requester_id(t.hdr) == ref_requester_id(r.hdr)
        && ref_tag(t.hdr) == ref_tag(r.hdr)) begin
      return t.cycle;
    end
  end
  return 0;
endfunction

// Peer reads sent before the cut have their completion start at the requester
// within twice the fan-in bound of the read's last beat
function automatic longint unsigned cpl_pass_check_peer(string name, int unsigned requester, cal_tlp reads[$],
                                                        longint unsigned cut);
  longint unsigned worst = 0;
  foreach (reads[i]) begin
    cal_tlp r = reads[i];
    longint unsigned start = cpl_pass_cpl_start(requester, r);
    if (start == 0 || r.cycle == 0) begin
      cal_scoreboard_pkg::fail($sformatf("%s: peer read tag 0x%02h of port %0d sent at %0d, completion at %0d", name,
                                         ref_tag(r.hdr), requester, r.cycle, start));
      continue;
    end
    if (start - r.cycle > worst) worst = start - r.cycle;
    if (r.cycle < cut && start - r.cycle > 2 * FaninBound) begin
      cal_scoreboard_pkg::fail($sformatf("%s: peer read tag 0x%02h of port %0d sent at %0d, completion at %0d, limit %0d cycles",
                                         name, ref_tag(r.hdr), requester, r.cycle, start, 2 * FaninBound));
    end
  end
  return worst;
endfunction

// The completions for the stuck ports that do not fit their egress queues wait at
// port p and keep their credits, and nothing else does
function automatic void cpl_pass_check_waiting(string name, int unsigned p, int unsigned count, int unsigned bytes);
  longint signed headers = cpl_pass_held(p, FcCplh);
  longint signed data = cpl_pass_held(p, FcCpld);
  $display("%s: port %0d holds %0d completion header and %0d data credits (expected %0d and %0d)", name, p, headers,
           data, count, count * bytes / 16);
  if (headers != longint'(count) || data != longint'(count * bytes / 16)) begin
    cal_scoreboard_pkg::fail($sformatf("%s: port %0d holds %0d completion header and %0d data credits, expected %0d and %0d",
                                       name, p, headers, data, count, count * bytes / 16));
  end
endfunction

// Stuck port contained by the egress stall; its link disable cycle, zero when none
task automatic cpl_pass_contain(string name, int unsigned q, int unsigned limit, output longint unsigned disable_at);
  bit seen;
  disable_at = 0;
  wait_link_disable(q, limit + 4000, seen);
  if (!seen) begin
    cal_scoreboard_pkg::fail($sformatf("%s: port %0d was not contained by the egress stall", name, q));
    return;
  end
  disable_at = link_disable_rise[q];
  cal_scoreboard_pkg::contain_port(q);
  expect_error_nohdr(q, ErrEgressStall);
  drop_unsent(q);
  link_fc_hold_class[q] = '0;
endtask

// Drained, released, normal again, and then every credit is back
task automatic cpl_pass_release(string name, int unsigned q);
  longint unsigned at;
  bit [31:0] state;
  wait_port_state(q, PortDrained, 2 * DrainedBound, at, state);
  if (at == 0) cal_scoreboard_pkg::fail($sformatf("%s: port %0d not drained, PORT_STATE 0x%08h", name, q, state));
  else if (state[12:8] != ErrEgressStall) begin
    cal_scoreboard_pkg::fail($sformatf("%s: containment cause %0d, expected %0d", name, state[12:8], ErrEgressStall));
  end
  release_and_check(q, name);
  wait_port_state(q, PortNormal, 8000, at, state);
  if (at == 0) cal_scoreboard_pkg::fail($sformatf("%s: port %0d not normal again, PORT_STATE 0x%08h", name, q, state));
  cal_scoreboard_pkg::release_port(q);
  wait_idle(20000);
  check_credits_returned();
  check_error_log(1);
endtask

task automatic test_cpl_stuck_many_pass();
  string name = "cpl_stuck_many_pass";
  int unsigned q = 0;
  int unsigned a = 1;
  int unsigned o = 2;
  int unsigned other_count = (NumPorts > 2) ? ManyPassOtherReads : 0;
  bit [7:0] cpu_ids[$];
  bit [47:0] cpu_addrs[$];
  cal_tlp other_reads[$];
  longint unsigned hold_at;
  longint unsigned disable_at;
  longint unsigned worst_cpu;
  longint unsigned worst_other;
  longint signed held_before;
  bit done;

  cpu_setup();
  dev_start();
  peer_dev_start();
  cam_open_all();
  u_apb.apb_write(RegCplTimeout, 32'd200);
  u_apb.apb_write(RegStallLimit, ManyPassStallLimit);
  for (int p = 0; p < MaxPorts; p++) mix_peer_tag[p] = 0;

  // Port q's reads of port a: 16 completions fill q's egress completion queue
  // and 8 wait at a
  link_fc_hold_class[q] = 3'b100;
  wait_cycles(4);
  hold_at = cal_scoreboard_pkg::now;
  for (int i = 0; i < ManyPassPeerReads; i++) begin
    send(q, make_read(q, 64'(peer_base(a)) + 64'(ManyPassArea) + 64'(512 * i), 512,
                      mix_peer_read_tag(q, port_rid(q), a)));
  end
  wait_cycles(ManyPassSettle);
  cpl_pass_check_waiting(name, a, ManyPassWaiting, 64);

  // CPU reads of a and peer reads of a by a third port, more completions than
  // a's receive completion queue holds
  for (int round = 0; round < ManyPassRounds; round++) begin
    for (int k = 0; k < ManyPassPerRound - other_count; k++) begin
      cpl_pass_cpu_read(name, a, 8'(cpu_ids.size()), cpu_ids, cpu_addrs);
    end
    for (int k = 0; k < other_count; k++) begin
      cal_tlp r = cpl_pass_peer_read(o, a, other_reads.size());
      send(o, r);
      other_reads.push_back(r);
    end
    wait_cycles(ManyPassGap);
  end
  wait_cpu_r(cpu_ids, 2 * FaninBound, done);
  held_before = cpl_pass_held(a, FcCplh);

  // Containment by the egress stall
  cpl_pass_contain(name, q, ManyPassStallLimit, disable_at);
  if (disable_at == 0) return;
  $display("%s: link disable %0d cycles after the hold, port %0d held %0d completion header credits before it", name,
           disable_at - hold_at, a, held_before);

  wait_cpu_r(cpu_ids, 20000, done);
  if (!done) cal_scoreboard_pkg::fail({name, ": a CPU read of the healthy port was never answered"});
  wait_idle(60000);
  worst_cpu = cpl_pass_check_cpu(name, a, cpu_ids, cpu_addrs, disable_at);
  worst_other = cpl_pass_check_peer(name, o, other_reads, disable_at);
  $display("%s: %0d CPU reads of port %0d, slowest answer %0d cycles after its handshake (limit %0d)", name,
           cpu_ids.size(), a, worst_cpu, 2 * FaninBound);
  if (other_count != 0) begin
    $display("%s: %0d peer reads of port %0d by port %0d, slowest completion %0d cycles after the read (limit %0d)",
             name, other_reads.size(), a, o, worst_other, 2 * FaninBound);
  end
  cpl_pass_release(name, q);
endtask
