// Two ports' partners stop granting completion credits while a healthy port's
// device has completions waiting for both, then one of them gets its credits back
localparam int unsigned TwoStuckStallLimit = 3000;
localparam int unsigned TwoStuckPeerReads = 3;       // per stuck port, 8 completions of 64 bytes wait for each
localparam int unsigned TwoStuckRounds = 6;          // with both stuck, and again with one
localparam int unsigned TwoStuckCpuReads = 3;        // a round
localparam int unsigned TwoStuckOtherReads = 2;      // a round, from the third port
localparam int unsigned TwoStuckGap = 60;
localparam int unsigned TwoStuckReturn = 1200;       // cycles from the hold to the credits coming back

task automatic test_cpl_two_stuck();
  string name = "cpl_two_stuck";
  int unsigned q = 0;
  int unsigned a = 1;
  int unsigned r = 2;
  int unsigned o = 3;
  bit [7:0] cpu_ids[$];
  bit [47:0] cpu_addrs[$];
  cal_tlp other_reads[$];
  cal_tlp held_reads[$];       // r's reads made while r was stuck
  cal_tlp late_reads[$];       // r's reads after its credits came back
  longint unsigned hold_at;
  longint unsigned return_at;
  longint unsigned disable_at;
  longint unsigned worst_held = 0;
  longint unsigned worst;
  int unsigned held_count = 0;
  int unsigned held_bytes = 0;
  bit done;

  if (NumPorts < 4) begin
    cal_scoreboard_pkg::fail({name, ": needs two stuck ports, a healthy one and a third one"});
    return;
  end
  cpu_setup();
  dev_start();
  peer_dev_start();
  cam_open_all();
  u_apb.apb_write(RegCplTimeout, 32'd200);
  u_apb.apb_write(RegStallLimit, TwoStuckStallLimit);
  for (int p = 0; p < MaxPorts; p++) mix_peer_tag[p] = 0;

  // Both stuck ports read port a, q first. Each fills its egress completion queue
  // and leaves 8 completions waiting at a.
  link_fc_hold_class[q] = 3'b100;
  link_fc_hold_class[r] = 3'b100;
  wait_cycles(4);
  hold_at = cal_scoreboard_pkg::now;
  for (int i = 0; i < TwoStuckPeerReads; i++) begin
    send(q, make_read(q, 64'(peer_base(a)) + 64'(ManyPassArea) + 64'(512 * i), 512,
                      mix_peer_read_tag(q, port_rid(q), a)));
  end
  wait_cycles(100);
  for (int i = 0; i < TwoStuckPeerReads; i++) begin
    cal_tlp t = make_read(r, 64'(peer_base(a)) + 64'(ManyPassArea) + 64'h4_0000 + 64'(512 * i), 512,
                          mix_peer_read_tag(r, port_rid(r), a));
    send(r, t);
    held_reads.push_back(t);
  end
  wait_cycles(ManyPassSettle);
  cpl_pass_check_waiting(name, a, 2 * ManyPassWaiting, 64);

  // CPU reads of a and peer reads of a by port o while both wait
  for (int round = 0; round < TwoStuckRounds; round++) begin
    for (int k = 0; k < TwoStuckCpuReads; k++) cpl_pass_cpu_read(name, a, 8'(cpu_ids.size()), cpu_ids, cpu_addrs);
    for (int k = 0; k < TwoStuckOtherReads; k++) begin
      cal_tlp t = cpl_pass_peer_read(o, a, other_reads.size());
      send(o, t);
      other_reads.push_back(t);
    end
    wait_cycles(TwoStuckGap);
  end

  // Port r's partner grants credits again, long before r's own stall limit
  while (cal_scoreboard_pkg::now < hold_at + TwoStuckReturn) @(posedge clk);
  if (link_disable[r] || link_disable_rise[r] != 0) begin
    cal_scoreboard_pkg::fail($sformatf("%s: port %0d contained before its credits came back", name, r));
  end
  $display("%s: port %0d gets its completion credits back at %0d, %0d cycles after the hold", name, r,
           cal_scoreboard_pkg::now, cal_scoreboard_pkg::now - hold_at);
  link_fc_hold_class[r] = '0;
  return_at = cal_scoreboard_pkg::now;

  // The same traffic while only q waits, and port r reads a again
  for (int round = 0; round < TwoStuckRounds; round++) begin
    for (int k = 0; k < TwoStuckCpuReads; k++) cpl_pass_cpu_read(name, a, 8'(cpu_ids.size()), cpu_ids, cpu_addrs);
    for (int k = 0; k < TwoStuckOtherReads; k++) begin
      cal_tlp t = cpl_pass_peer_read(o, a, other_reads.size());
      send(o, t);
      other_reads.push_back(t);
    end
    begin
      cal_tlp t = cpl_pass_peer_read(r, a, late_reads.size());
      send(r, t);
      late_reads.push_back(t);
    end
    wait_cycles(TwoStuckGap);
  end

  // Containment of q by the egress stall
  cpl_pass_contain(name, q, TwoStuckStallLimit, disable_at);
  if (disable_at == 0) return;
  $display("%s: port %0d link disable %0d cycles after the hold", name, q, disable_at - hold_at);
  if (link_disable_rise[r] != 0) begin
    cal_scoreboard_pkg::fail($sformatf("%s: port %0d contained at %0d after its credits came back", name, r,
                                       link_disable_rise[r]));
  end

  wait_cpu_r(cpu_ids, 20000, done);
  if (!done) cal_scoreboard_pkg::fail({name, ": a CPU read of the healthy port was never answered"});
  wait_idle(60000);

  // Port r's completions from a that waited: none before its credits came back,
  // then every one within the fan-in bound of the new limit
  foreach (link_tx_rec[r][k]) begin
    cal_tlp t = link_tx_rec[r][k];
    bit mine = 0;
    if (t.cycle < hold_at || ref_class(t.hdr) != ClassCpl || ref_requester_id(t.hdr) != port_rid(r)) continue;
    foreach (held_reads[i]) if (ref_tag(held_reads[i].hdr) == ref_tag(t.hdr)) mine = 1;
    if (!mine) continue;
    held_count++;
    held_bytes += cal_scoreboard_pkg::cpl_bytes(t.hdr, t.data.size());
    if (t.cycle <= return_at) begin
      cal_scoreboard_pkg::fail($sformatf("%s: completion tag 0x%02h left port %0d at %0d, before its credits came back at %0d",
                                         name, ref_tag(t.hdr), r, t.cycle, return_at));
      continue;
    end
    if (t.cycle - return_at > worst_held) worst_held = t.cycle - return_at;
    if (t.cycle - return_at > FaninBound) begin
      cal_scoreboard_pkg::fail($sformatf("%s: completion tag 0x%02h left port %0d at %0d, %0d cycles after its credits came back at %0d, limit %0d",
                                         name, ref_tag(t.hdr), r, t.cycle, t.cycle - return_at, return_at,
                                         FaninBound));
    end
  end
  $display("%s: %0d completions of %0d bytes for port %0d left after its credits came back, the last %0d cycles later (limit %0d)",
           name, held_count, held_bytes, r, worst_held, FaninBound);
  if (held_bytes != 512 * TwoStuckPeerReads) begin
    cal_scoreboard_pkg::fail($sformatf("%s: %0d bytes of completions for port %0d, expected %0d", name, held_bytes, r,
                                       512 * TwoStuckPeerReads));
  end

  worst = cpl_pass_check_cpu(name, a, cpu_ids, cpu_addrs, disable_at);
  $display("%s: %0d CPU reads of port %0d, slowest answer %0d cycles after its handshake (limit %0d)", name,
           cpu_ids.size(), a, worst, 2 * FaninBound);
  worst = cpl_pass_check_peer(name, o, other_reads, disable_at);
  $display("%s: %0d peer reads of port %0d by port %0d, slowest completion %0d cycles after the read (limit %0d)",
           name, other_reads.size(), a, o, worst, 2 * FaninBound);
  worst = cpl_pass_check_peer(name, r, late_reads, disable_at);
  $display("%s: %0d peer reads of port %0d by port %0d after its credits came back, slowest completion %0d cycles after the read (limit %0d)",
           name, late_reads.size(), a, r, worst, 2 * FaninBound);
  cpl_pass_release(name, q);
endtask
