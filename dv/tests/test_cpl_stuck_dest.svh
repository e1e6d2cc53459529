// A port's device answers peer reads of a port whose partner grants no completion
// credits, while it also answers CPU reads and peer reads of a third port, writes
// to that port and sends host reads
localparam int unsigned StuckDestStallLimit = 2000;
localparam int unsigned StuckDestPeerReads = 6;      // 512 bytes each, three times the egress completion queue
localparam int unsigned StuckPassPeerReads = 3;      // leaves 24 completions of room at the healthy port
localparam int unsigned StuckDestRounds = 8;
localparam int unsigned StuckDestCpuReads = 2;       // a round
localparam int unsigned StuckDestHostReads = 2;      // a round, each behind a write to the stuck port
localparam int unsigned StuckDestOtherReads = 1;     // a round, from a third port where there is one
localparam int unsigned StuckDestGap = 80;           // cycles between rounds
localparam bit [47:0] StuckDestArea = 48'h0020_0000;

// test_cpl_stuck_dest: the completions for the stuck port that wait fill the
// healthy port's receive completion queue. test_cpl_stuck_pass: they leave
// room for every completion that the rounds send.
task automatic test_cpl_stuck_dest();
  cpl_stuck_run("cpl_stuck_dest", StuckDestPeerReads);
endtask

task automatic test_cpl_stuck_pass();
  cpl_stuck_run("cpl_stuck_pass", StuckPassPeerReads);
endtask

task automatic cpl_stuck_run(string name, int unsigned peer_read_count);
  int unsigned s = 0;
  int unsigned a = 1;
  bit [7:0] cpu_ids[$];
  cal_tlp host_reads[$];
  cal_tlp peer_reads[$];
  cal_tlp other_reads[$];
  int unsigned o = 2;
  longint unsigned hold_at;
  longint unsigned disable_at;
  longint unsigned at;
  bit [31:0] state;
  bit seen;
  bit done;
  longint unsigned worst_cpu = 0;
  longint unsigned worst_issue = 0;
  longint unsigned worst_cpl = 0;
  longint unsigned worst_other = 0;

  cpu_setup();
  dev_start();
  peer_dev_start();
  cam_open_all();
  u_apb.apb_write(RegCplTimeout, 32'd200);
  u_apb.apb_write(RegStallLimit, StuckDestStallLimit);
  for (int c = 0; c < NumChannels; c++) mem_r_latency[c] = 16;
  for (int p = 0; p < MaxPorts; p++) mix_peer_tag[p] = 0;

  // The stuck port's own reads of the healthy port's memory fill its egress
  // completion queue, and the rest of their completions wait at the healthy port
  link_fc_hold_class[s] = 3'b100;
  wait_cycles(4);
  hold_at = cal_scoreboard_pkg::now;
  for (int i = 0; i < peer_read_count; i++) begin
    cal_tlp r = make_read(s, 64'(peer_base(a)) + 64'(StuckDestArea) + 64'(512 * i), 512,
                          mix_peer_read_tag(s, port_rid(s), a));
    peer_reads.push_back(r);
    send(s, r);
  end
  wait_cycles(400);

  // Meanwhile the healthy port's device answers CPU reads and sends host reads,
  // each host read behind a posted write to the stuck port
  for (int round = 0; round < StuckDestRounds; round++) begin
    for (int k = 0; k < StuckDestCpuReads; k++) begin
      bit [7:0] id = 8'(StuckDestCpuReads * round + k);
      longint unsigned acc;
      bit to;
      u_cpu.cpu_ar(id, 48'(peer_base(a)) + MixedMmioRead + 48'(128 * id), 1, 3'd5, acc, to);
      if (to) cal_scoreboard_pkg::fail($sformatf("%s: CPU read ID %0d not accepted", name, id));
      cpu_ids.push_back(id);
    end
    for (int k = 0; k < StuckDestHostReads; k++) begin
      int unsigned index = StuckDestHostReads * round + k;
      cal_tlp r = make_read(a, host_page(a, index, index % NumChannels), 64, 8'(index));
      send(a, make_write(a, 64'(peer_base(s)) + 64'(StuckDestArea) + 64'(256 * index), 64));
      send(a, r);
      host_reads.push_back(r);
    end
    // The healthy port's completions for a third port pass the ones for the stuck port
    for (int k = 0; k < StuckDestOtherReads && NumPorts > 2; k++) begin
      int unsigned index = StuckDestOtherReads * round + k;
      cal_tlp r = make_read(o, 64'(peer_base(a)) + 64'(StuckDestArea) + 64'(64 * index), 64,
                            mix_peer_read_tag(o, port_rid(o), a));
      send(o, r);
      other_reads.push_back(r);
    end
    wait_cycles(StuckDestGap);
  end

  // Containment by the egress stall
  wait_link_disable(s, StuckDestStallLimit + 4000, seen);
  if (!seen) begin
    cal_scoreboard_pkg::fail({name, ": the stuck port was not contained by the egress stall"});
    return;
  end
  disable_at = link_disable_rise[s];
  cal_scoreboard_pkg::contain_port(s);
  expect_error_nohdr(s, ErrEgressStall);
  drop_unsent(s);
  link_fc_hold_class[s] = '0;
  $display("%s: link disable %0d cycles after the hold", name, disable_at - hold_at);

  // CPU reads of the healthy port: the request starts within the fan-in bound of
  // its handshake and the completion returns within the same bound, so the last R
  // beat comes within twice the bound
  wait_cpu_r(cpu_ids, 20000, done);
  if (!done) cal_scoreboard_pkg::fail({name, ": a CPU read of the healthy port was never answered"});
  foreach (cpu_ids[i]) begin
    longint unsigned acc = 0;
    longint unsigned last = 0;
    int unsigned lasts = 0;
    foreach (u_cpu.rec_ar_id[k]) if (u_cpu.rec_ar_id[k] == cpu_ids[i]) acc = u_cpu.rec_ar_cycle[k];
    foreach (u_cpu.rec_r_id[k]) begin
      if (u_cpu.rec_r_id[k] == cpu_ids[i] && u_cpu.rec_r[k].last) begin
        last = u_cpu.rec_r_cycle[k];
        lasts++;
      end
    end
    if (lasts != 1) cal_scoreboard_pkg::fail($sformatf("%s: CPU read ID %0d answered %0d times", name, cpu_ids[i], lasts));
    if (acc == 0 || last < acc) continue;
    if (last - acc > worst_cpu) worst_cpu = last - acc;
    if (acc < disable_at && last - acc > 2 * FaninBound) begin
      cal_scoreboard_pkg::fail($sformatf("%s: CPU read ID %0d accepted at %0d answered at %0d, limit %0d cycles", name,
                                         cpu_ids[i], acc, last, 2 * FaninBound));
    end
  end

  // Host reads of the healthy port: the AXI read ends within the fan-in bound of
  // the read's arrival with the memory answering in 16 cycles, and the completion
  // starts within the bound of its last R beat
  wait_idle(60000);
  foreach (host_reads[i]) begin
    cal_tlp r = host_reads[i];
    int unsigned c = i % NumChannels;
    bit [47:0] addr = ref_chan_addr(ref_addr(r.hdr)) & ~48'h1F;
    longint unsigned ready = 0;
    longint unsigned start = 0;
    foreach (mem_r_done_addr[c][k]) begin
      if (mem_r_done_addr[c][k] == addr && mem_r_done_cycle[c][k] >= hold_at) ready = mem_r_done_cycle[c][k] + 1;
    end
    foreach (link_tx_rec[a][k]) begin
      cal_tlp t = link_tx_rec[a][k];
      if (start == 0 && t.cycle >= hold_at && ref_class(t.hdr) == ClassCpl && ref_requester_id(t.hdr) == port_rid(a)
          && ref_tag(t.hdr) == ref_tag(r.hdr)) start = t.cycle;
    end
    if (ready == 0 || start == 0 || r.cycle == 0) begin
      cal_scoreboard_pkg::fail($sformatf("%s: host read tag 0x%02h sent at %0d, last R beat at %0d, completion at %0d", name,
                                         ref_tag(r.hdr), r.cycle, ready, start));
      continue;
    end
    if (ready - r.cycle > worst_issue) worst_issue = ready - r.cycle;
    if (start - ready > worst_cpl) worst_cpl = start - ready;
    if (r.cycle < disable_at && (ready < r.cycle || ready - r.cycle > FaninBound)) begin
      cal_scoreboard_pkg::fail($sformatf("%s: host read tag 0x%02h sent at %0d, last R beat at %0d, limit %0d cycles", name,
                                         ref_tag(r.hdr), r.cycle, ready, FaninBound));
    end
    if (start < ready || start - ready > FaninBound) begin
      cal_scoreboard_pkg::fail($sformatf("%s: host read tag 0x%02h last R beat at %0d, completion at %0d, limit %0d cycles", name,
                                         ref_tag(r.hdr), ready, start, FaninBound));
    end
  end
  // Peer reads of the third port: the request and the completion each meet the
  // fan-in bound, so the completion starts within twice the bound of the read
  foreach (other_reads[i]) begin
    cal_tlp r = other_reads[i];
    longint unsigned start = 0;
    foreach (link_tx_rec[o][k]) begin
      cal_tlp t = link_tx_rec[o][k];
      if (start == 0 && t.cycle >= r.cycle && ref_class(t.hdr) == ClassCpl
          && ref_requester_id(t.hdr) == ref_requester_id(r.hdr) && ref_tag(t.hdr) == ref_tag(r.hdr)) start = t.cycle;
    end
    if (start == 0 || r.cycle == 0) begin
      cal_scoreboard_pkg::fail($sformatf("%s: peer read tag 0x%02h of port %0d sent at %0d, completion at %0d", name,
                                         ref_tag(r.hdr), o, r.cycle, start));
      continue;
    end
    if (start - r.cycle > worst_other) worst_other = start - r.cycle;
    if (r.cycle < disable_at && start - r.cycle > 2 * FaninBound) begin
      cal_scoreboard_pkg::fail($sformatf("%s: peer read tag 0x%02h of port %0d sent at %0d, completion at %0d, limit %0d cycles", name,
                                         ref_tag(r.hdr), o, r.cycle, start, 2 * FaninBound));
    end
  end
  if (NumPorts > 2) begin
    $display("%s: %0d peer reads of port %0d, slowest completion %0d cycles after the read (limit %0d)", name,
             other_reads.size(), o, worst_other, 2 * FaninBound);
  end
  $display("%s: %0d CPU reads, slowest answer %0d cycles after its handshake (limit %0d)", name, cpu_ids.size(),
           worst_cpu, 2 * FaninBound);
  $display("%s: %0d host reads, slowest last R beat %0d cycles after the read, slowest completion %0d cycles after it (limit %0d)", name,
           host_reads.size(), worst_issue, worst_cpl, FaninBound);

  // Drained and released, then every credit is back
  wait_port_state(s, PortDrained, 2 * DrainedBound, at, state);
  if (at == 0) cal_scoreboard_pkg::fail($sformatf("%s: not drained, PORT_STATE 0x%08h", name, state));
  release_and_check(s, name);
  wait_port_state(s, PortNormal, 8000, at, state);
  if (at == 0) cal_scoreboard_pkg::fail($sformatf("%s: not normal again, PORT_STATE 0x%08h", name, state));
  cal_scoreboard_pkg::release_port(s);
  wait_idle(20000);
  check_credits_returned();
  check_error_log(1);
endtask
